// Successive-cancellation list engine, list size 8
//
// Two channel buffers take loads from rate recovery while the controller decodes the
// older one. The walk reads PE operands through the pointer tables, 64 f/g PEs write
// each path's own LLR blocks, and every leaf runs one pass of the list (sort,
// placement, normalization). hnd_crc follows the decisions through an ordered event
// stream and delivers the final check, which the result stage turns into beats.
module hnd_scl
  import hnd_pkg::*;
#(
    parameter bit FastNodes = DefaultFastNodes,
    parameter bit EarlyTerm = DefaultEarlyTerm
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        abort_i,
    input logic        et_enable_i,
    input logic [15:0] mstop_thresh_i,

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

  // The assertion macros use the reset in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned PeLanes = ListSize;
  localparam int unsigned StageW = $clog2(NMaxLog + 2);
  localparam int unsigned WordW = $clog2(NMax / (2 * PeLanes));
  localparam int unsigned ChWordW8 = $clog2(NMax / PeLanes);
  localparam int unsigned SumW = $clog2(NMax * LlrMax + 1);
  localparam int unsigned ThreshW = NormSumW + LlrW - 1 - 4;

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
  assign load_buf_o  = load_ptr_q;

  for (genvar b = 0; b < ChBufs; b++) begin : gen_clear
    assign buf_clear[b] = abort_i || (dec_end && (dec_ptr_q == 1'(b)));
  end

  // Channel buffers
  logic [ChWordW8-1:0]           ch_word_a;
  logic [ChWordW8-1:0]           ch_word_b;
  logic [ PeLanes-1:0][LlrW-1:0] ch_a;
  logic [ PeLanes-1:0][LlrW-1:0] ch_b;
  logic [  ChBufs-1:0][SumW-1:0] ch_sum;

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
      .sum_o      (ch_sum)
  );

  // Controller
  logic                                 list_busy;
  logic                                 list_stop;
  logic       [ListSize-1:0]            list_active;
  logic       [ListSize-1:0][  PmW-1:0] list_metric;
  logic       [NormSumW-1:0]            list_normsum;
  logic                                 list_place_valid;
  logic       [ListSize-1:0][SlotW-1:0] list_place_src;
  logic       [ListSize-1:0]            list_place_bit;
  logic                                 list_init;
  logic                                 list_launch;
  logic                                 list_info;
  logic                                 stop_en;
  logic       [ ThreshW-1:0]            stop_thresh;
  logic                                 rd;
  logic                                 rd_root;
  logic                                 rd_fwd;
  logic       [  StageW-1:0]            rd_stage;
  logic       [   WordW-1:0]            rd_word;
  logic                                 pe_g;
  logic                                 wr;
  logic       [  StageW-1:0]            wr_stage;
  logic       [   WordW-1:0]            wr_word;
  logic                                 path_fork;
  logic                                 upd;
  logic       [ NMaxLog-1:0]            upd_leaf;
  logic       [ListSize-1:0][SlotW-1:0] upd_src;
  logic       [ListSize-1:0]            upd_bit;
  logic                                 crc_flush;
  logic                                 crc_et_enable;
  logic                                 crc_evt_valid;
  logic                                 crc_evt_ready;
  crc_evt_t                             crc_evt;
  logic                                 crc_all_failed;
  logic       [ListSize-1:0]            crc_failed;
  logic                                 crc_final_valid;
  logic                                 crc_final_ready;
  crc_final_t                           crc_final;
  logic                                 crc_idle;
  logic                                 res_free;
  logic                                 res_load;
  logic                                 res_early;
  logic       [  CycleW-1:0]            res_cycles;

  hnd_scl_ctrl #(
      .EarlyTerm(EarlyTerm)
  ) u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .abort_i           (abort_i),
      .job_valid_i       (full_q[dec_ptr_q] && !decoding_q),
      .job_i             (dec_job),
      .ch_sum_i          (ch_sum[dec_ptr_q]),
      .et_enable_i       (et_enable_i),
      .mstop_thresh_i    (mstop_thresh_i),
      .start_o           (dec_start),
      .end_o             (dec_end),
      .list_busy_i       (list_busy),
      .list_stop_i       (list_stop),
      .list_active_i     (list_active),
      .list_metric_i     (list_metric),
      .list_place_valid_i(list_place_valid),
      .list_place_src_i  (list_place_src),
      .list_place_bit_i  (list_place_bit),
      .list_init_o       (list_init),
      .list_launch_o     (list_launch),
      .list_info_o       (list_info),
      .stop_en_o         (stop_en),
      .stop_thresh_o     (stop_thresh),
      .rd_o              (rd),
      .rd_root_o         (rd_root),
      .rd_fwd_o          (rd_fwd),
      .rd_stage_o        (rd_stage),
      .rd_word_o         (rd_word),
      .ch_word_a_o       (ch_word_a),
      .ch_word_b_o       (ch_word_b),
      .pe_g_o            (pe_g),
      .wr_o              (wr),
      .wr_stage_o        (wr_stage),
      .wr_word_o         (wr_word),
      .fork_o            (path_fork),
      .upd_o             (upd),
      .upd_leaf_o        (upd_leaf),
      .upd_src_o         (upd_src),
      .upd_bit_o         (upd_bit),
      .flush_o           (crc_flush),
      .et_enable_o       (crc_et_enable),
      .evt_valid_o       (crc_evt_valid),
      .evt_ready_i       (crc_evt_ready),
      .evt_o             (crc_evt),
      .all_failed_i      (crc_all_failed),
      .final_valid_i     (crc_final_valid),
      .final_ready_o     (crc_final_ready),
      .res_free_i        (res_free),
      .res_load_o        (res_load),
      .res_early_o       (res_early),
      .res_cycles_o      (res_cycles)
  );

  // Pointer tables
  logic [ListSize-1:0][SlotW-1:0] rd_block;

  hnd_pathmem u_pathmem (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .init_i    (list_init),
      .live_i    (list_active),
      .fork_i    (path_fork),
      .parent_i  (list_place_src),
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

  hnd_scl_llrmem u_llrmem (
      .clk_i     (clk_i),
      .rd_i      (rd),
      .rd_root_i (rd_root),
      .rd_fwd_i  (rd_fwd),
      .rd_stage_i(rd_stage),
      .rd_word_i (rd_word),
      .rd_block_i(rd_block),
      .ch_a_i    (ch_a),
      .ch_b_i    (ch_b),
      .a_o       (pe_a),
      .b_o       (pe_b),
      .wr_i      (wr),
      .wr_stage_i(wr_stage),
      .wr_word_i (wr_word),
      .wr_mask_i (list_active),
      .wr_llr_i  (pe_llr),
      .leaf_o    (leaf_llr)
  );

  hnd_scl_psum u_psum (
      .clk_i     (clk_i),
      .rd_i      (rd),
      .rd_stage_i(rd_stage),
      .rd_word_i (rd_word),
      .beta_o    (pe_beta),
      .upd_i     (upd),
      .upd_leaf_i(upd_leaf),
      .upd_src_i (upd_src),
      .upd_bit_i (upd_bit)
  );

  hnd_scl_pe u_pe (
      .g_i   (pe_g),
      .a_i   (pe_a),
      .b_i   (pe_b),
      .beta_i(pe_beta),
      .llr_o (pe_llr)
  );

  // Path list
  hnd_scl_list u_list (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (list_init),
      .abort_i      (abort_i),
      .launch_i     (list_launch),
      .info_i       (list_info),
      .leaf_llr_i   (leaf_llr),
      .stop_en_i    (stop_en),
      .stop_thresh_i(stop_thresh),
      .busy_o       (list_busy),
      .stop_o       (list_stop),
      .active_o     (list_active),
      .metric_o     (list_metric),
      .normsum_o    (list_normsum),
      .place_valid_o(list_place_valid),
      .place_src_o  (list_place_src),
      .place_bit_o  (list_place_bit)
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

  // Result beats
  hnd_scl_result u_result (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .free_o     (res_free),
      .load_i     (res_load),
      .early_i    (res_early),
      .cycles_i   (res_cycles),
      .job_i      (dec_job.job),
      .final_i    (crc_final),
      .res_valid_o(res_valid_o),
      .res_ready_i(res_ready_i),
      .res_o      (res_o)
  );

  // The fast-node datapath is not built yet, so both builds decode bit by bit
  logic unused_state;
  assign unused_state = ^{FastNodes, list_normsum, crc_failed, crc_idle};

  // Buffer ownership
  `HND_ASSERT(a_load_to_free, load_done_i |-> (!full_q[load_buf_i] && (load_buf_i == load_buf_o)))
  `HND_ASSERT(a_write_to_free, chbuf_wr_valid_i |-> !full_q[chbuf_wr_i.buffer])
  `HND_ASSERT(a_decode_full, decoding_q |-> full_q[dec_ptr_q])
  `HND_ASSERT(a_end_when_decoding, dec_end |-> decoding_q)
  `HND_ASSERT(a_known, !$isunknown({abort_i, load_done_i, chbuf_wr_valid_i, res_ready_i}))
  `HND_ASSERT_KNOWN(a_free_known, free_bufs_o)
  `HND_COVER(c_both_full, full_q == '1)
  `HND_COVER(c_abort_offer, abort_i && res_valid_o)

endmodule
