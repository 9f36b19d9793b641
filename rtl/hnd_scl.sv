// Successive-cancellation list engine, list size 8
//
// Two channel buffers take loads from rate recovery while the controller decodes the
// older one. The walk reads PE operands through the pointer tables, 64 f/g PEs write
// each path's own LLR blocks, and every decision runs one pass of the list (sort,
// placement, normalization). With fast nodes built in, a sequencer classifies the
// nodes from the info mask, a node datapath turns each node's LLRs into costs, and
// until the first fork the one live path borrows the PEs of the idle slots. In a list
// of 2 the two live paths then take the PEs of four slots each.
// hnd_crc follows the decisions through an ordered event stream and delivers the
// final check, which the result stage turns into beats. With early termination built
// in, each decode starts by copying its job's metric-stop table through the shared
// read port of the register file. With the adaptive list built in, a job can take a
// short first pass with two live paths and, when the gate lets it through, a full second
// pass on the same channel buffer while the other buffer goes on loading.
module hnd_scl
  import hnd_pkg::*;
#(
    parameter bit FastNodes = DefaultFastNodes,
    parameter bit EarlyTerm = DefaultEarlyTerm,
    parameter bit AdaptiveList = DefaultAdaptiveList
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           abort_i,
    input  logic           et_enable_i,
    input  logic           al_enable_i,
    input  logic [PmW-1:0] margin_thresh_i,
    output logic           busy_o,

    // Metric-stop table read port
    output logic        mstop_req_valid_o,
    output mstop_req_t  mstop_req_o,
    input  logic        mstop_gnt_i,
    input  logic        mstop_rsp_valid_i,
    input  mstop_copy_t mstop_rsp_i,

    // Channel-buffer loads
    output logic      [1:0] free_bufs_o,
    output logic            load_buf_o,
    input  logic            chbuf_wr_valid_i,
    input  chbuf_wr_t       chbuf_wr_i,
    input  logic            load_done_i,
    input  logic            load_buf_i,
    input  code_job_t       load_job_i,

    // Result beats
    output logic     res_valid_o,
    input  logic     res_ready_i,
    output eng_res_t res_o
);

  `include "hnd_assert.svh"

  localparam int unsigned PeLanes = ListSize;
  localparam int unsigned StageW = $clog2(NMaxLog + 2);
  localparam int unsigned WordW = $clog2(NMax / (2 * PeLanes));
  localparam int unsigned ChWordW8 = $clog2(NMax / PeLanes);
  localparam int unsigned SumW = $clog2(NMax * LlrMax + 1);
  localparam int unsigned ThreshW = MstopThreshW;
  localparam int unsigned CostW = $clog2(NMax / 2 * LlrMax + 1);
  localparam int unsigned ForkW = $clog2(ListSize + 1);
  localparam int unsigned InfoCountW = $clog2(FastNodeMax + 1);
  localparam int unsigned MeanW = LlrW - 1;

  // The adaptive list needs the fast build; the plain build is single-bit only
  localparam bit Adaptive = AdaptiveList && FastNodes;
  localparam int unsigned ShareSlots = ListSize / ShortListSize;

  // Buffer ownership: loads and decodes both go round the two buffers in order
  logic      [ChBufs-1:0] full_q;
  logic                   load_ptr_q;
  logic                   dec_ptr_q;
  logic                   decoding_q;
  code_job_t [ChBufs-1:0] job_q;
  code_job_t              dec_job;
  logic                   dec_start;
  logic                   dec_end;
  logic      [ChBufs-1:0] buf_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q     <= '0;
      load_ptr_q <= 1'b0;
      dec_ptr_q  <= 1'b0;
      decoding_q <= 1'b0;
    end else if (abort_i) begin
      full_q     <= '0;
      load_ptr_q <= 1'b0;
      dec_ptr_q  <= 1'b0;
      decoding_q <= 1'b0;
    end else begin
      if (load_done_i) begin
        full_q[load_buf_i] <= 1'b1;
        load_ptr_q         <= !load_buf_i;
      end
      if (dec_start) begin
        decoding_q <= 1'b1;
      end
      if (dec_end) begin
        full_q[dec_ptr_q] <= 1'b0;
        dec_ptr_q         <= !dec_ptr_q;
        decoding_q        <= 1'b0;
      end
    end
  end

  // Job records are data; the full bits say which are live
  always_ff @(posedge clk_i) begin
    if (load_done_i) begin
      job_q[load_buf_i] <= load_job_i;
    end
  end

  assign dec_job     = job_q[dec_ptr_q];
  assign free_bufs_o = 2'(!full_q[0]) + 2'(!full_q[1]);
  assign busy_o      = |full_q;
  assign load_buf_o  = load_ptr_q;

  for (genvar b = 0; b < ChBufs; b++) begin : gen_clear
    assign buf_clear[b] = abort_i || (dec_end && (dec_ptr_q == 1'(b)));
  end

  // Channel buffers
  logic [  ChWordW8-1:0]                        ch_word_a;
  logic [  ChWordW8-1:0]                        ch_word_b;
  logic [   PeLanes-1:0][   LlrW-1:0]           ch_a;
  logic [   PeLanes-1:0][   LlrW-1:0]           ch_b;
  logic [   PeLanes-1:0][PeLanes-1:0][LlrW-1:0] ch_wide_a;
  logic [   PeLanes-1:0][PeLanes-1:0][LlrW-1:0] ch_wide_b;
  logic [ShareSlots-1:0][PeLanes-1:0][LlrW-1:0] ch_quad_a;
  logic [ShareSlots-1:0][PeLanes-1:0][LlrW-1:0] ch_quad_b;
  logic [    ChBufs-1:0][   SumW-1:0]           ch_sum;

  hnd_scl_chbuf u_chbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_valid_i (chbuf_wr_valid_i),
      .wr_i       (chbuf_wr_i),
      .clear_i    (buf_clear),
      .rd_buf_i   (dec_ptr_q),
      .rd_word_a_i(ch_word_a),
      .rd_word_b_i(ch_word_b),
      .rd_a_o     (ch_a),
      .rd_b_o     (ch_b),
      .rd_wide_a_o(ch_wide_a),
      .rd_wide_b_o(ch_wide_b),
      .rd_quad_a_o(ch_quad_a),
      .rd_quad_b_o(ch_quad_b),
      .sum_o      (ch_sum)
  );

  // Controller
  logic                                                           list_busy;
  logic                                                           list_stop;
  logic        [   ListSize-1:0]                                  list_active;
  logic        [   ListSize-1:0][        PmW-1:0]                 list_metric;
  logic        [   NormSumW-1:0]                                  list_normsum;
  logic                                                           list_place_valid;
  logic        [   ListSize-1:0][      SlotW-1:0]                 list_place_src;
  logic        [   ListSize-1:0]                                  list_place_bit;
  logic                                                           list_init;
  logic                                                           list_launch;
  logic                                                           list_info;
  logic                                                           list_node_cost;
  logic                                                           list_prev_cost;
  logic                                                           node_forking;
  logic                                                           node_detach;
  logic                                                           node_cap;
  logic        [   ListSize-1:0]                                  list_place_now_active;
  logic                                                           rd_lend;
  logic                                                           wr_lend;
  logic                                                           rd_share;
  logic                                                           wr_share;
  logic        [   ListSize-1:0][      CostW-1:0]                 node_prev_cost0;
  logic                                                           list_place_now;
  logic        [   ListSize-1:0][      SlotW-1:0]                 list_place_now_src;
  logic        [   ListSize-1:0]                                  list_place_now_bit;
  logic                                                           seq_valid;
  logic        [     StageW-1:0]                                  seq_stage;
  node_class_e                                                    seq_class;
  logic                                                           seq_pop;
  logic                                                           node_begin;
  logic        [     StageW-1:0]                                  node_stage;
  node_class_e                                                    node_class;
  logic                                                           node_cap_root;
  logic                                                           node_ready;
  logic        [      ForkW-1:0]                                  node_forks;
  logic        [   ListSize-1:0][FastNodeMax-1:0]                 node_beta;
  logic        [   ListSize-1:0][FastNodeMax-1:0]                 node_info;
  logic        [ InfoCountW-1:0]                                  node_info_count;
  logic        [   ListSize-1:0][      CostW-1:0]                 node_cost0;
  logic        [   ListSize-1:0][      CostW-1:0]                 node_cost1;
  logic        [   ListSize-1:0][            1:0][1:0][CostW-1:0] node_next_cost;
  logic                                                           list_chain;
  logic                                                           list_chained;
  logic                                                           stop_en;
  logic        [    ThreshW-1:0]                                  stop_thresh;
  logic                                                           rd;
  logic                                                           rd_root;
  logic                                                           rd_fwd;
  logic                                                           rd_fwd_b;
  logic        [     StageW-1:0]                                  rd_stage;
  logic        [      WordW-1:0]                                  rd_word;
  logic                                                           pe_g;
  logic                                                           wr;
  logic        [     StageW-1:0]                                  wr_stage;
  logic        [      WordW-1:0]                                  wr_word;
  logic                                                           path_fork;
  logic                                                           upd;
  logic                                                           upd_xor;
  logic        [    NMaxLog-1:0]                                  upd_pos;
  logic        [     StageW-1:0]                                  upd_stage;
  logic        [   ListSize-1:0][      SlotW-1:0]                 upd_src;
  logic        [   ListSize-1:0][FastNodeMax-1:0]                 upd_beta;
  logic                                                           crc_flush;
  logic                                                           crc_et_enable;
  logic                                                           crc_evt_valid;
  logic                                                           crc_evt_ready;
  crc_evt_t                                                       crc_evt;
  logic                                                           crc_all_failed;
  logic        [   ListSize-1:0]                                  crc_failed;
  logic                                                           crc_final_valid;
  logic                                                           crc_final_ready;
  crc_final_t                                                     crc_final;
  logic        [    NumHyps-1:0]                                  final_accept;
  logic                                                           crc_idle;
  logic                                                           res_free;
  logic                                                           res_load;
  logic                                                           res_early;
  logic        [     CycleW-1:0]                                  res_cycles;
  logic                                                           res_al;
  logic                                                           res_escalated;
  list_e                                                          pass_list;
  logic                                                           gate_start;
  logic        [        PmW-1:0]                                  margin_thresh;
  logic                                                           gate_valid;
  logic                                                           gate_accept;
  logic                                                           gate_escalate;
  logic        [MstopEntryW-1:0]                                  gate_entry;
  logic        [      MeanW-1:0]                                  ch_mean;

  hnd_scl_ctrl #(
      .EarlyTerm   (EarlyTerm),
      .FastNodes   (FastNodes),
      .AdaptiveList(Adaptive)
  ) u_ctrl (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .abort_i                (abort_i),
      .job_valid_i            (full_q[dec_ptr_q] && !decoding_q),
      .job_i                  (dec_job),
      .et_enable_i            (et_enable_i),
      .al_enable_i            (al_enable_i),
      .margin_thresh_i        (margin_thresh_i),
      .start_o                (dec_start),
      .end_o                  (dec_end),
      .list_o                 (pass_list),
      .list_busy_i            (list_busy),
      .list_stop_i            (list_stop),
      .list_active_i          (list_active),
      .list_metric_i          (list_metric),
      .list_place_valid_i     (list_place_valid),
      .list_place_src_i       (list_place_src),
      .list_place_bit_i       (list_place_bit),
      .list_init_o            (list_init),
      .list_launch_o          (list_launch),
      .list_info_o            (list_info),
      .list_node_cost_o       (list_node_cost),
      .list_prev_cost_o       (list_prev_cost),
      .node_forking_o         (node_forking),
      .node_detach_o          (node_detach),
      .node_cap_o             (node_cap),
      .list_place_now_i       (list_place_now),
      .list_place_now_src_i   (list_place_now_src),
      .list_place_now_bit_i   (list_place_now_bit),
      .list_place_now_active_i(list_place_now_active),
      .rd_lend_o              (rd_lend),
      .wr_lend_o              (wr_lend),
      .rd_share_o             (rd_share),
      .wr_share_o             (wr_share),
      .list_chain_o           (list_chain),
      .list_chained_i         (list_chained),
      .seq_valid_i            (seq_valid),
      .seq_stage_i            (seq_stage),
      .seq_class_i            (seq_class),
      .seq_pop_o              (seq_pop),
      .node_begin_o           (node_begin),
      .node_stage_o           (node_stage),
      .node_class_o           (node_class),
      .node_cap_root_o        (node_cap_root),
      .node_ready_i           (node_ready),
      .node_forks_i           (node_forks),
      .node_beta_i            (node_beta),
      .node_info_i            (node_info),
      .node_info_count_i      (node_info_count),
      .stop_en_o              (stop_en),
      .rd_o                   (rd),
      .rd_root_o              (rd_root),
      .rd_fwd_o               (rd_fwd),
      .rd_fwd_b_o             (rd_fwd_b),
      .rd_stage_o             (rd_stage),
      .rd_word_o              (rd_word),
      .ch_word_a_o            (ch_word_a),
      .ch_word_b_o            (ch_word_b),
      .pe_g_o                 (pe_g),
      .wr_o                   (wr),
      .wr_stage_o             (wr_stage),
      .wr_word_o              (wr_word),
      .fork_o                 (path_fork),
      .upd_o                  (upd),
      .upd_xor_o              (upd_xor),
      .upd_pos_o              (upd_pos),
      .upd_stage_o            (upd_stage),
      .upd_src_o              (upd_src),
      .upd_beta_o             (upd_beta),
      .flush_o                (crc_flush),
      .et_enable_o            (crc_et_enable),
      .evt_valid_o            (crc_evt_valid),
      .evt_ready_i            (crc_evt_ready),
      .evt_o                  (crc_evt),
      .all_failed_i           (crc_all_failed),
      .final_valid_i          (crc_final_valid),
      .final_ready_o          (crc_final_ready),
      .crc_idle_i             (crc_idle),
      .gate_start_o           (gate_start),
      .margin_thresh_o        (margin_thresh),
      .gate_valid_i           (gate_valid),
      .gate_accept_i          (gate_accept),
      .gate_escalate_i        (gate_escalate),
      .res_free_i             (res_free),
      .res_load_o             (res_load),
      .res_early_o            (res_early),
      .res_cycles_o           (res_cycles),
      .res_al_o               (res_al),
      .res_escalated_o        (res_escalated)
  );

  // Table copy, metric-stop threshold and gate entry
  if (EarlyTerm || Adaptive) begin : gen_mstop
    logic       req_pend_q;
    mstop_req_t req_q;
    mstop_req_t req_start;

    assign req_start.al = dec_job.job.al;
    assign req_start.k  = dec_job.job.k;

    // The request goes out with the decode start and is held until granted
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_pend_q <= 1'b0;
        req_q      <= '0;
      end else begin
        req_pend_q <= mstop_req_valid_o && !mstop_gnt_i;
        if (dec_start) begin
          req_q <= req_start;
        end
      end
    end

    assign mstop_req_valid_o = dec_start || req_pend_q;
    assign mstop_req_o       = req_pend_q ? req_q : req_start;

    hnd_scl_mstop u_mstop (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .start_i     (dec_start),
        .load_i      (mstop_rsp_valid_i),
        .table_i     (mstop_rsp_i),
        .n_log_i     (dec_job.n_log),
        .ch_sum_i    (ch_sum[dec_ptr_q]),
        .node_pos_i  (upd_pos),
        .node_stage_i(upd_stage),
        .detach_i    (node_detach),
        .launch_i    (list_launch),
        .deferred_i  (list_prev_cost),
        .thresh_o    (stop_thresh),
        .gate_entry_o(gate_entry),
        .mean_o      (ch_mean)
    );

    `HND_ASSERT(a_no_start_waiting, dec_start |-> !req_pend_q)
  end else begin : gen_no_mstop
    assign mstop_req_valid_o = 1'b0;
    assign mstop_req_o       = '0;
    assign stop_thresh       = '0;
    assign gate_entry        = '0;
    assign ch_mean           = '0;

    logic unused_mstop;
    assign unused_mstop = ^{mstop_gnt_i, mstop_rsp_valid_i, mstop_rsp_i, ch_sum, node_detach,
                            upd_stage};
  end

  // Pointer tables
  logic [ListSize-1:0][SlotW-1:0] rd_block;

  hnd_pathmem u_pathmem (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .init_i    (list_init),
      .live_i    (list_active),
      .fork_i    (path_fork),
      .parent_i  (upd_src),
      .wr_i      (wr),
      .wr_stage_i(wr_stage),
      .wr_mask_i (list_active),
      .rd_i      (rd && !rd_root && !rd_fwd),
      .rd_stage_i(rd_root ? '0 : rd_stage),
      .rd_block_o(rd_block)
  );

  // LLR memory, partial sums and PEs
  logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] pe_a;
  logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] pe_b;
  logic [ListSize-1:0][PeLanes-1:0]           pe_beta;
  logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] pe_llr;
  logic [ListSize-1:0][   LlrW-1:0]           leaf_llr;

  hnd_scl_llrmem #(
      .AdaptiveList(Adaptive)
  ) u_llrmem (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_i       (rd),
      .rd_root_i  (rd_root),
      .rd_fwd_i   (rd_fwd),
      .rd_stage_i (rd_stage),
      .rd_word_i  (rd_word),
      .rd_block_i (rd_block),
      .ch_a_i     (ch_a),
      .ch_b_i     (ch_b),
      .rd_lend_i  (rd_lend),
      .ch_wide_a_i(ch_wide_a),
      .ch_wide_b_i(ch_wide_b),
      .wr_lend_i  (wr_lend),
      .rd_share_i (rd_share),
      .rd_fwd_b_i (rd_fwd_b),
      .ch_quad_a_i(ch_quad_a),
      .ch_quad_b_i(ch_quad_b),
      .wr_share_i (wr_share),
      .a_o        (pe_a),
      .b_o        (pe_b),
      .wr_i       (wr),
      .wr_stage_i (wr_stage),
      .wr_word_i  (wr_word),
      .wr_mask_i  (list_active),
      .wr_llr_i   (pe_llr),
      .leaf_o     (leaf_llr)
  );

  hnd_scl_psum #(
      .AdaptiveList(Adaptive)
  ) u_psum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_i       (rd),
      .rd_share_i (rd_share),
      .rd_stage_i (rd_stage),
      .rd_word_i  (rd_word),
      .beta_o     (pe_beta),
      .upd_i      (upd),
      .upd_xor_i  (upd_xor),
      .upd_pos_i  (upd_pos),
      .upd_stage_i(upd_stage),
      .upd_src_i  (upd_src),
      .upd_beta_i (upd_beta)
  );

  hnd_scl_pe u_pe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .g_i   (pe_g),
      .a_i   (pe_a),
      .b_i   (pe_b),
      .beta_i(wr_lend ? '0 : pe_beta),
      .llr_o (pe_llr)
  );

  // Decision costs: a single bit's from its LLR, a fast node's from the node datapath
  logic [ListSize-1:0][CostW-1:0] cost0;
  logic [ListSize-1:0][CostW-1:0] cost1;

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      logic [LlrW-1:0] mag;
      mag = leaf_llr[s][LlrW-1] ? -leaf_llr[s] : leaf_llr[s];
      cost0[s] = leaf_llr[s][LlrW-1] ? CostW'(mag) : '0;
      cost1[s] = leaf_llr[s][LlrW-1] ? '0 : CostW'(mag);
      if (list_node_cost) begin
        cost0[s] = node_cost0[s];
        cost1[s] = node_cost1[s];
      end
      if (list_prev_cost) begin
        cost0[s] = node_prev_cost0[s];
      end
    end
  end

  // Fast nodes
  if (FastNodes) begin : gen_fast
    hnd_scl_nodeseq u_nodeseq (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .start_i(list_init),
        .clear_i(abort_i || dec_end),
        .mask_i (dec_job.info_mask),
        .n_log_i(dec_job.n_log),
        .pop_i  (seq_pop),
        .valid_o(seq_valid),
        .stage_o(seq_stage),
        .class_o(seq_class)
    );

    hnd_scl_node #(
        .AdaptiveList(Adaptive)
    ) u_node (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (abort_i || list_init),
        .list_i         (pass_list),
        .begin_i        (node_begin),
        .stage_i        (node_stage),
        .class_i        (node_class),
        .cap_i          (wr || node_cap_root),
        .cap_root_i     (node_cap_root),
        .cap_lend_i     (wr_lend),
        .cap_share_i    (wr_share),
        .cap_node_i     (node_cap),
        .cap_word_i     (wr_word),
        .cap_llr_i      (pe_llr),
        .cap_a_i        (pe_a),
        .cap_b_i        (pe_b),
        .ready_o        (node_ready),
        .forks_o        (node_forks),
        .cost0_o        (node_cost0),
        .cost1_o        (node_cost1),
        .next_cost_o    (node_next_cost),
        .detach_i       (node_detach),
        .prev_cost0_o   (node_prev_cost0),
        .place_now_i    (list_place_now && node_forking),
        .place_now_src_i(list_place_now_src),
        .place_now_bit_i(list_place_now_bit),
        .place_i        (list_place_valid && node_forking),
        .place_src_i    (list_place_src),
        .place_bit_i    (list_place_bit),
        .beta_o         (node_beta),
        .info_o         (node_info),
        .info_count_o   (node_info_count)
    );
  end else begin : gen_plain
    assign seq_valid       = 1'b0;
    assign seq_stage       = '0;
    assign seq_class       = ClsFrozen;
    assign node_ready      = 1'b0;
    assign node_forks      = '0;
    assign node_cost0      = '0;
    assign node_cost1      = '0;
    assign node_next_cost  = '0;
    assign node_prev_cost0 = '0;
    assign node_beta       = '0;
    assign node_info       = '0;
    assign node_info_count = '0;

    logic unused_node;
    assign unused_node = ^{seq_pop, list_chain, list_prev_cost, node_forking, node_detach,
                           node_cap, list_chained, node_begin, node_stage, node_class, node_cap_root, wr_share,
                           list_place_now_src, list_place_now_bit};
  end

  // Path list
  hnd_scl_list u_list (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_i            (list_init),
      .abort_i           (abort_i),
      .list_i            (pass_list),
      .launch_i          (list_launch),
      .info_i            (list_info),
      .cost0_i           (cost0),
      .cost1_i           (cost1),
      .chain_i           (list_chain),
      .next_cost_i       (node_next_cost),
      .chained_o         (list_chained),
      .stop_en_i         (stop_en),
      .stop_thresh_i     (stop_thresh),
      .busy_o            (list_busy),
      .stop_o            (list_stop),
      .active_o          (list_active),
      .metric_o          (list_metric),
      .normsum_o         (list_normsum),
      .place_now_o       (list_place_now),
      .place_now_src_o   (list_place_now_src),
      .place_now_bit_o   (list_place_now_bit),
      .place_now_active_o(list_place_now_active),
      .place_valid_o     (list_place_valid),
      .place_src_o       (list_place_src),
      .place_bit_o       (list_place_bit)
  );

  // CRC checks
  hnd_crc #(
      .EarlyTerm(EarlyTerm)
  ) u_crc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (crc_flush),
      .et_enable_i  (crc_et_enable),
      .evt_valid_i  (crc_evt_valid),
      .evt_ready_o  (crc_evt_ready),
      .evt_i        (crc_evt),
      .all_failed_o (crc_all_failed),
      .failed_o     (crc_failed),
      .final_valid_o(crc_final_valid),
      .final_ready_i(crc_final_ready),
      .final_o      (crc_final),
      .idle_o       (crc_idle)
  );

  // Margin check of every hypothesis, for the gate and the result stage alike
  always_comb begin
    for (int h = 0; h < NumHyps; h++) begin
      final_accept[h] = crc_final.margin[h] >= margin_thresh;
    end
  end

  // Escalation gate
  if (Adaptive) begin : gen_gate
    hnd_scl_gate u_gate (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (gate_start),
        .final_valid_i(crc_final_valid),
        .match_i      (crc_final.match),
        .accept_i     (final_accept),
        .normsum_i    (list_normsum),
        .entry_i      (gate_entry),
        .mean_i       (ch_mean),
        .valid_o      (gate_valid),
        .accept_o     (gate_accept),
        .escalate_o   (gate_escalate)
    );

    // The gate takes the normalization sum alone as the unnormalized best metric
    logic [ListSize-1:0] best_slot;
    for (genvar s = 0; s < ListSize; s++) begin : gen_best_slot
      assign best_slot[s] = list_active[s] && (list_metric[s] == '0);
    end
    `HND_ASSERT(a_best_normalized, gate_start |-> (best_slot != '0))
  end else begin : gen_no_gate
    assign gate_valid    = 1'b0;
    assign gate_accept   = 1'b0;
    assign gate_escalate = 1'b0;

    logic unused_gate;
    assign unused_gate = ^{gate_start, gate_entry, ch_mean, list_normsum};
  end

  // Result beats
  hnd_scl_result u_result (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .free_o     (res_free),
      .load_i     (res_load),
      .early_i    (res_early),
      .cycles_i   (res_cycles),
      .et_enable_i(crc_et_enable),
      .al_i       (res_al),
      .escalated_i(res_escalated),
      .list_i     (pass_list),
      .accept_i   (final_accept),
      .job_i      (dec_job.job),
      .final_i    (crc_final),
      .res_valid_o(res_valid_o),
      .res_ready_i(res_ready_i),
      .res_o      (res_o)
  );

  logic unused_failed;
  assign unused_failed = ^crc_failed;

  // Buffer ownership
  `HND_ASSERT(a_load_to_free, load_done_i |-> (!full_q[load_buf_i] && (load_buf_i == load_buf_o)))
  `HND_ASSERT(a_write_to_free, chbuf_wr_valid_i |-> !full_q[chbuf_wr_i.buffer])
  `HND_ASSERT(a_decode_full, decoding_q |-> full_q[dec_ptr_q])
  `HND_ASSERT(a_end_when_decoding, dec_end |-> decoding_q)
  `HND_ASSERT(a_known, !$isunknown({abort_i, load_done_i, chbuf_wr_valid_i, res_ready_i}))
  `HND_ASSERT_KNOWN(a_free_known, free_bufs_o)
  `HND_COVER(c_both_full, full_q == '1)
  `HND_COVER(c_abort_offer, abort_i && res_valid_o)
  if (Adaptive) begin : gen_al_cover
    `HND_COVER(c_second_pass_loading, res_escalated && decoding_q && chbuf_wr_valid_i)
  end

endmodule
