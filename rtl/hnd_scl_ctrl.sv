// Decode controller: tree walk, list passes, CRC events and the end of a job
//
// The walk goes node by node (single bits in the plain build, the classified nodes in
// the fast build). Before the node at position i it runs one g at the stage above the
// trailing zeros of i and then f down to the node, one PE word a cycle, with a drain
// cycle wherever the next read would meet the last write. A frozen node launches its
// normalization and walks on at once, while a fork waits for its placement, which
// updates the partial sums and pointers and queues the fork event for hnd_crc.
// Rate-1 and SPC nodes fork back to back, and their bits go out behind the walk. A
// Rate-0 node is left at once and its pass runs when its sums are in. We wait for
// hnd_crc only when its two-entry event queue is full or at the end.
module hnd_scl_ctrl
  import hnd_pkg::*;
#(
    parameter bit EarlyTerm = 1'b1,
    parameter bit FastNodes = 1'b0,
    localparam int unsigned PeLanes = ListSize,
    localparam int unsigned StageW = $clog2(NMaxLog + 2),
    localparam int unsigned WordW = $clog2(NMax / (2 * PeLanes)),
    localparam int unsigned ChWordW8 = $clog2(NMax / PeLanes),
    localparam int unsigned ChainStage = $clog2(2 * PeLanes),
    localparam int unsigned LendStage = $clog2(2 * PeLanes * PeLanes),
    localparam int unsigned ForkW = $clog2(ListSize + 1),
    localparam int unsigned InfoCountW = $clog2(FastNodeMax + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Job of the decode buffer
    input  logic      job_valid_i,
    input  code_job_t job_i,
    input  logic      et_enable_i,
    output logic      start_o,
    output logic      end_o,

    // Path list
    input  logic                           list_busy_i,
    input  logic                           list_stop_i,
    input  logic [ListSize-1:0]            list_active_i,
    input  logic [ListSize-1:0][  PmW-1:0] list_metric_i,
    input  logic                           list_place_valid_i,
    input  logic [ListSize-1:0][SlotW-1:0] list_place_src_i,
    input  logic [ListSize-1:0]            list_place_bit_i,
    output logic                           list_init_o,
    output logic                           list_launch_o,
    output logic                           list_info_o,
    output logic                           list_node_cost_o,
    output logic                           list_prev_cost_o,
    output logic                           node_forking_o,
    output logic                           node_detach_o,
    output logic                           node_detach_lend_o,
    output logic                           node_cap_o,

    // Placement in the list's own cycle, taken by the fast build to save a cycle a fork
    input  logic                           list_place_now_i,
    input  logic [ListSize-1:0][SlotW-1:0] list_place_now_src_i,
    input  logic [ListSize-1:0]            list_place_now_bit_i,
    input  logic [ListSize-1:0]            list_place_now_active_i,
    output logic                           list_chain_o,
    input  logic                           list_chained_i,
    output logic                           stop_en_o,

    // Node sequence and fast-node datapath
    input  logic                                          seq_valid_i,
    input  logic        [    StageW-1:0]                  seq_stage_i,
    input  node_class_e                                   seq_class_i,
    output logic                                          seq_pop_o,
    output logic                                          node_begin_o,
    output logic        [    StageW-1:0]                  node_stage_o,
    output node_class_e                                   node_class_o,
    output logic                                          node_cap_root_o,
    input  logic                                          node_ready_i,
    input  logic        [     ForkW-1:0]                  node_forks_i,
    input  logic        [  ListSize-1:0][FastNodeMax-1:0] node_beta_i,
    input  logic        [  ListSize-1:0][FastNodeMax-1:0] node_info_i,
    input  logic        [InfoCountW-1:0]                  node_info_count_i,

    // Operand reads; before the first fork the path borrows every slot's PEs
    output logic                rd_lend_o,
    output logic                wr_lend_o,
    output logic                rd_o,
    output logic                rd_root_o,
    output logic                rd_fwd_o,
    output logic [  StageW-1:0] rd_stage_o,
    output logic [   WordW-1:0] rd_word_o,
    output logic [ChWordW8-1:0] ch_word_a_o,
    output logic [ChWordW8-1:0] ch_word_b_o,

    // PE results
    output logic              pe_g_o,
    output logic              wr_o,
    output logic [StageW-1:0] wr_stage_o,
    output logic [ WordW-1:0] wr_word_o,

    // Path fork and partial sums
    output logic                                 fork_o,
    output logic                                 upd_o,
    output logic                                 upd_xor_o,
    output logic [ NMaxLog-1:0]                  upd_pos_o,
    output logic [  StageW-1:0]                  upd_stage_o,
    output logic [ListSize-1:0][      SlotW-1:0] upd_src_o,
    output logic [ListSize-1:0][FastNodeMax-1:0] upd_beta_o,

    // CRC unit
    output logic     flush_o,
    output logic     et_enable_o,
    output logic     evt_valid_o,
    input  logic     evt_ready_i,
    output crc_evt_t evt_o,
    input  logic     all_failed_i,
    input  logic     final_valid_i,
    output logic     final_ready_o,

    // Result stage
    input  logic              res_free_i,
    output logic              res_load_o,
    output logic              res_early_o,
    output logic [CycleW-1:0] res_cycles_o
);

  `include "hnd_assert.svh"

  typedef enum logic [3:0] {
    StIdle,
    StSeek,
    StRoot,
    StOp,
    StDrain,
    StLeaf,
    StFork,
    StNode,
    StNodeFork,
    StEnd,
    StFinal,
    StEarly
  } state_e;

  state_e                    state_q;
  state_e                    state_d;
  logic        [        3:0] n_log_q;
  logic        [        3:0] n_log_d;
  logic        [NMaxLog-1:0] leaf_q;
  logic        [NMaxLog-1:0] leaf_d;
  logic        [ StageW-1:0] stage_q;
  logic        [ StageW-1:0] stage_d;
  logic                      g_q;
  logic                      g_d;
  logic        [  WordW-1:0] word_q;
  logic        [  WordW-1:0] word_d;
  logic                      et_q;
  logic                      et_d;
  logic        [ CycleW-1:0] cycles_q;
  logic        [ CycleW-1:0] cycles_d;
  logic                      flush_q;
  logic                      flush_d;
  logic                      info_q;
  logic                      fwd_q;
  logic                      fwd_d;

  // Current node
  logic        [ StageW-1:0] node_stage_q;
  logic        [ StageW-1:0] node_stage_d;
  node_class_e               node_class_q;
  node_class_e               node_class_d;
  logic        [  ForkW-1:0] launched_q;
  logic        [  ForkW-1:0] launched_d;
  logic        [  ForkW-1:0] placed_q;
  logic        [  ForkW-1:0] placed_d;

  // Read pipeline
  logic                      pipe_valid_q;
  logic                      pipe_root_q;
  logic        [ StageW-1:0] pipe_stage_q;
  logic        [  WordW-1:0] pipe_word_q;
  logic                      pipe_g_q;
  logic                      root_cap;
  logic                      pipe_lend_q;
  logic                      pipe_node_q;
  logic                      lend;

  // CRC events
  logic                      evt_push;
  crc_evt_t                  evt_new;
  logic        [        1:0] evt_count;
  logic                      evt_idle;
  logic                      bits_load;
  logic                      bits_pend;

  // Walk helpers
  logic        [  NMaxLog:0] next_pos;
  logic                      last_node;
  logic        [NMaxLog-1:0] next_leaf;
  logic        [ StageW-1:0] next_g_stage;
  logic        [  WordW-1:0] last_word;
  logic                      leaf_info;
  logic                      et_on;
  logic                      failed_now;
  logic                      node_below;
  logic                      stopped;
  logic                      walk_on;
  logic                      r0_pend_q;
  logic                      r0_pend_d;
  logic        [        1:0] r0_wait_q;
  logic        [        1:0] r0_wait_d;
  logic                      r0_launch;

  assign next_pos = {1'b0, leaf_q} + ((NMaxLog + 1)'(1) << node_stage_q);
  assign last_node = (next_pos == ((NMaxLog + 1)'(1) << n_log_q));
  assign next_leaf = next_pos[NMaxLog-1:0];
  assign lend = FastNodes && (stage_q >= StageW'(LendStage)) && (list_active_i == ListSize'(1));
  assign last_word = lend ? WordW'((1 << (stage_q - StageW'(LendStage))) - 1) :
      (stage_q >= StageW'(ChainStage)) ? WordW'((1 << (stage_q - StageW'(ChainStage))) - 1) : '0;
  assign leaf_info = FastNodes ? (node_class_q == ClsInfo) : info_q;
  assign list_info_o = !r0_launch && (leaf_info || (node_class_q == ClsRep) || (node_class_q == ClsRate1) ||
      (node_class_q == ClsSpc));

  // The fast build takes the placement that ends a node in the list's own cycle. This
  // puts the placement logic and the partial-sum update in one cycle, which we accept
  // because it saves a cycle on every such node and the N = 512 budget needs it.
  logic                           fork_valid;
  logic [ListSize-1:0][SlotW-1:0] fork_src;
  logic [ListSize-1:0]            fork_bit;
  logic [ListSize-1:0]            fork_active;

  assign fork_valid  = FastNodes ? list_place_now_i : list_place_valid_i;
  assign fork_src    = FastNodes ? list_place_now_src_i : list_place_src_i;
  assign fork_bit    = FastNodes ? list_place_now_bit_i : list_place_bit_i;
  assign fork_active = FastNodes ? list_place_now_active_i : list_active_i;

  // The decoder does not depend on the rate-matching mode
  logic unused_mode;
  assign unused_mode = ^job_i.mode;
  assign et_on = EarlyTerm && et_q;
  assign failed_now = et_on && all_failed_i;
  assign node_below = (stage_q - StageW'(1) == node_stage_q);
  assign stopped = !list_busy_i && list_stop_i;

  // Stage of the g that leads to the next node
  always_comb begin
    next_g_stage = StageW'(1);
    for (int b = NMaxLog - 1; b >= 0; b--) begin
      if (next_leaf[b]) begin
        next_g_stage = StageW'(b + 1);
      end
    end
  end

  // Event fields common to every kind
  function automatic crc_evt_t job_event(logic [KW-1:0] k, logic [SizeW-1:0] a,
                                         logic [NumRntis-1:0][RntiW-1:0] rnti,
                                         logic [NumRntis-1:0] rnti_valid, crc_evt_e kind);
    crc_evt_t evt;
    evt            = '0;
    evt.kind       = kind;
    evt.k          = k;
    evt.a          = a;
    evt.rnti       = rnti;
    evt.rnti_valid = rnti_valid;
    return evt;
  endfunction

  always_comb begin
    state_d = state_q;
    n_log_d = n_log_q;
    leaf_d = leaf_q;
    stage_d = stage_q;
    g_d = g_q;
    word_d = word_q;
    et_d = et_q;
    flush_d = 1'b0;
    fwd_d = 1'b0;
    node_stage_d = node_stage_q;
    node_class_d = node_class_q;
    launched_d = launched_q;
    placed_d = placed_q;
    walk_on = 1'b0;
    r0_pend_d = r0_pend_q;
    r0_wait_d = r0_wait_q - 2'(r0_wait_q != '0);
    r0_launch = 1'b0;
    bits_load = 1'b0;
    evt_push = 1'b0;
    evt_new = job_event(job_i.job.k, job_i.job.a, job_i.job.rnti, job_i.job.rnti_valid, EvtFork);
    start_o = 1'b0;
    end_o = 1'b0;
    list_init_o = 1'b0;
    list_launch_o = 1'b0;
    rd_o = 1'b0;
    root_cap = 1'b0;
    fork_o = 1'b0;
    upd_o = 1'b0;
    upd_xor_o = 1'b1;
    upd_src_o = '0;
    upd_beta_o = '0;
    seq_pop_o = 1'b0;
    node_begin_o = 1'b0;
    final_ready_o = 1'b0;
    res_load_o = 1'b0;
    res_early_o = 1'b0;
    for (int s = 0; s < ListSize; s++) begin
      upd_src_o[s] = SlotW'(s);
    end

    // Saturating decode cycle count
    cycles_d = (state_q == StIdle) ? '0 : cycles_q + CycleW'(cycles_q != '1);

    unique case (state_q)
      StIdle: begin
        // The flush after a job must not meet the next start event
        if (job_valid_i && !flush_q) begin
          start_o = 1'b1;
          list_init_o = 1'b1;
          n_log_d = job_i.n_log;
          leaf_d = '0;
          stage_d = StageW'(job_i.n_log);
          g_d = 1'b0;
          word_d = '0;
          et_d = et_enable_i;
          evt_push = 1'b1;
          evt_new =
              job_event(job_i.job.k, job_i.job.a, job_i.job.rnti, job_i.job.rnti_valid, EvtStart);
          evt_new.active = ListSize'(1);
          node_stage_d = '0;
          node_class_d = ClsFrozen;
          r0_pend_d = 1'b0;
          state_d = FastNodes ? StSeek : StOp;
        end
      end

      // Fast build: the first node of the decode
      StSeek: begin
        if (seq_valid_i) begin
          seq_pop_o    = 1'b1;
          node_begin_o = 1'b1;
          node_stage_d = seq_stage_i;
          node_class_d = seq_class_i;
          state_d      = (seq_stage_i == StageW'(n_log_q)) ? StRoot : StOp;
        end
      end

      // A fast node at the root takes its LLRs from the channel buffer
      StRoot: begin
        rd_o     = 1'b1;
        root_cap = 1'b1;
        if (word_q == last_word) begin
          state_d = StNode;
        end else begin
          word_d = word_q + WordW'(1);
        end
      end

      StOp: begin
        rd_o = 1'b1;
        if (word_q == last_word && node_below && node_stage_q != '0 &&
            node_class_q == ClsRate0 && !r0_pend_q && !failed_now && !stopped) begin
          // A Rate-0 node is left with the last read of its LLRs, which still reach its sums
          upd_o     = 1'b1;
          walk_on   = 1'b1;
          r0_pend_d = 1'b1;
          r0_wait_d = lend ? 2'd3 : 2'd2;
        end else if (word_q == last_word && node_below && node_stage_q != '0) begin
          // The PE writes of this op are the node's LLRs
          state_d = StNode;
        end else if (word_q == last_word && stage_q >= StageW'(2) &&
                     stage_q <= StageW'(ChainStage) && !node_below) begin
          // A one-word node feeds the next f straight from the PEs, so no drain
          stage_d = stage_q - StageW'(1);
          g_d     = 1'b0;
          word_d  = '0;
          fwd_d   = 1'b1;
        end else if (word_q == last_word && stage_q >= StageW'(ChainStage + 2) && !node_below &&
                     !lend) begin
          // With four or more words the next f reads only words written at least a
          // cycle ago, so it follows without a drain
          stage_d = stage_q - StageW'(1);
          g_d     = 1'b0;
          word_d  = '0;
        end else if (word_q == last_word) begin
          state_d = StDrain;
        end else begin
          word_d = word_q + WordW'(1);
        end
      end

      StDrain: begin
        if (stage_q == StageW'(1)) begin
          state_d = StLeaf;
        end else begin
          stage_d = stage_q - StageW'(1);
          g_d     = 1'b0;
          word_d  = '0;
          state_d = StOp;
        end
      end

      StLeaf: begin
        if (failed_now || stopped) begin
          state_d = StEarly;
        end else if (!list_busy_i && !r0_pend_q && !bits_pend &&
                     (!leaf_info || evt_count <= 2'd1)) begin
          list_launch_o = 1'b1;
          if (leaf_info) begin
            state_d = StFork;
          end else begin
            // Frozen bits are zero, so the sums update now and the walk goes on
            upd_o   = 1'b1;
            walk_on = 1'b1;
          end
        end
      end

      // Fast build: Rate-0 and REP wait for their sums, Rate-1 and SPC for the order
      StNode: begin
        if (failed_now || stopped) begin
          state_d = StEarly;
        end else if (node_class_q == ClsRate0) begin
          // The walk leaves a Rate-0 node at once, and its pass follows when the sums are in
          if (!r0_pend_q) begin
            upd_o     = 1'b1;
            walk_on   = 1'b1;
            r0_pend_d = 1'b1;
            r0_wait_d = pipe_lend_q ? 2'd2 : 2'd1;
          end
        end else if (node_ready_i && !list_busy_i && !r0_pend_q && !bits_pend) begin
          if (node_class_q == ClsRep) begin
            if (evt_count <= 2'd1) begin
              list_launch_o = 1'b1;
              state_d = StFork;
            end
          end else if (evt_count <= 2'd1) begin
            list_launch_o = 1'b1;
            launched_d = ForkW'(1);
            placed_d = '0;
            state_d = StNodeFork;
          end
        end
      end

      StFork: begin
        if (fork_valid) begin
          upd_o = 1'b1;
          upd_src_o = fork_src;
          for (int s = 0; s < ListSize; s++) begin
            upd_beta_o[s] = {FastNodeMax{fork_bit[s]}};
          end
          fork_o = 1'b1;
          evt_push = 1'b1;
          evt_new.count = 4'd1;
          evt_new.active = fork_active;
          evt_new.parent = fork_src;
          for (int s = 0; s < ListSize; s++) begin
            evt_new.bits[s][0] = fork_bit[s];
          end
          walk_on = 1'b1;
        end
      end

      // Rate-1 and SPC forks: the next launch meets the previous placement
      StNodeFork: begin
        if (list_place_now_i && (placed_q == node_forks_i - ForkW'(1))) begin
          // The last placement also folds the node into the sums, and its bits follow
          // in the background
          upd_o = 1'b1;
          upd_src_o = list_place_now_src_i;
          upd_beta_o = node_beta_i;
          fork_o = 1'b1;
          evt_push = 1'b1;
          evt_new.count = 4'd0;
          evt_new.active = list_place_now_active_i;
          evt_new.parent = list_place_now_src_i;
          placed_d = placed_q + ForkW'(1);
          bits_load = 1'b1;
          walk_on = 1'b1;
        end else begin
          if (list_place_valid_i) begin
            upd_o = 1'b1;
            upd_xor_o = 1'b0;
            upd_src_o = list_place_src_i;
            fork_o = 1'b1;
            evt_push = 1'b1;
            evt_new.count = 4'd0;
            evt_new.active = list_active_i;
            evt_new.parent = list_place_src_i;
            placed_d = placed_q + ForkW'(1);
          end
          if (list_chained_i) begin
            launched_d = launched_q + ForkW'(1);
          end
          if (failed_now || stopped) begin
            state_d = StEarly;
          end else if (!list_busy_i && !r0_pend_q && launched_q != node_forks_i &&
                       (evt_count + 2'(evt_push)) <= 2'd1) begin
            list_launch_o = 1'b1;
            launched_d = launched_q + ForkW'(1);
          end
        end
      end

      StEnd: begin
        if (stopped) begin
          state_d = StEarly;
        end else if (!list_busy_i && !r0_pend_q && !bits_pend && evt_count <= 2'd1) begin
          evt_push = 1'b1;
          evt_new =
              job_event(job_i.job.k, job_i.job.a, job_i.job.rnti, job_i.job.rnti_valid, EvtEnd);
          evt_new.active = list_active_i;
          evt_new.metric = list_metric_i;
          state_d = StFinal;
        end
      end

      StFinal: begin
        if (final_valid_i && res_free_i) begin
          final_ready_o = 1'b1;
          res_load_o    = 1'b1;
          res_early_o   = failed_now;
          end_o         = 1'b1;
          flush_d       = 1'b1;
          state_d       = StIdle;
        end
      end

      StEarly: begin
        if (res_free_i) begin
          res_load_o  = 1'b1;
          res_early_o = 1'b1;
          end_o       = 1'b1;
          flush_d     = 1'b1;
          state_d     = StIdle;
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase

    // Deferred Rate-0 pass, ahead of every later launch
    if (r0_pend_q && (r0_wait_q == '0) && !list_busy_i && !list_stop_i && state_q != StEarly && state_q != StIdle &&
        state_q != StFinal) begin
      list_launch_o = 1'b1;
      r0_launch     = 1'b1;
      r0_pend_d     = 1'b0;
    end

    // Walk on to the next node once this one is decided
    if (walk_on) begin
      if (last_node) begin
        state_d = StEnd;
      end else begin
        leaf_d  = next_leaf;
        stage_d = next_g_stage;
        g_d     = 1'b1;
        word_d  = '0;
        state_d = StOp;
        if (FastNodes) begin
          state_d = StSeek;
          if (seq_valid_i) begin
            seq_pop_o    = 1'b1;
            node_begin_o = 1'b1;
            node_stage_d = seq_stage_i;
            node_class_d = seq_class_i;
            state_d      = StOp;
          end
        end
      end
    end

    // Abort drops the job in any state; an offered result lives in the result stage
    if (abort_i) begin
      state_d       = StIdle;
      start_o       = 1'b0;
      end_o         = 1'b0;
      res_load_o    = 1'b0;
      final_ready_o = 1'b0;
      list_launch_o = 1'b0;
      list_init_o   = 1'b0;
      fork_o        = 1'b0;
      upd_o         = 1'b0;
      rd_o          = 1'b0;
      root_cap      = 1'b0;
      seq_pop_o     = 1'b0;
      node_begin_o  = 1'b0;
      evt_push      = 1'b0;
      bits_load     = 1'b0;
      r0_pend_d     = 1'b0;
      r0_launch     = 1'b0;
    end
  end

  // Event queue and background bits
  hnd_scl_evtq #(
      .FastNodes(FastNodes)
  ) u_evtq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(evt_push),
      .push_evt_i(evt_new),
      .clear_i(abort_i),
      .drop_i(state_q == StEarly),
      .flush_i(flush_o),
      .count_o(evt_count),
      .idle_o(evt_idle),
      .bits_load_i(bits_load),
      .bits_i(node_info_i),
      .bits_count_i(node_info_count_i),
      .bits_active_i(list_place_now_active_i),
      .bits_en_i(state_q != StEarly && state_q != StIdle),
      .bits_evt_i(job_event(
          job_i.job.k, job_i.job.a, job_i.job.rnti, job_i.job.rnti_valid, EvtBits
      )),
      .bits_pend_o(bits_pend),
      .evt_valid_o(evt_valid_o),
      .evt_ready_i(evt_ready_i),
      .evt_o(evt_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      n_log_q      <= 4'(NMinLog);
      leaf_q       <= '0;
      stage_q      <= '0;
      g_q          <= 1'b0;
      word_q       <= '0;
      et_q         <= 1'b0;
      cycles_q     <= '0;
      flush_q      <= 1'b0;
      fwd_q        <= 1'b0;
      node_stage_q <= '0;
      node_class_q <= ClsFrozen;
      launched_q   <= '0;
      placed_q     <= '0;
      r0_pend_q    <= 1'b0;
      r0_wait_q    <= '0;
      pipe_valid_q <= 1'b0;
      pipe_root_q  <= 1'b0;
      pipe_lend_q  <= 1'b0;
      pipe_node_q  <= 1'b0;
      pipe_stage_q <= '0;
      pipe_word_q  <= '0;
      pipe_g_q     <= 1'b0;
    end else begin
      state_q      <= state_d;
      n_log_q      <= n_log_d;
      leaf_q       <= leaf_d;
      stage_q      <= stage_d;
      g_q          <= g_d;
      word_q       <= word_d;
      et_q         <= et_d;
      cycles_q     <= cycles_d;
      flush_q      <= flush_d;
      fwd_q        <= fwd_d && !abort_i;
      node_stage_q <= FastNodes ? node_stage_d : '0;
      node_class_q <= FastNodes ? node_class_d : ClsFrozen;
      launched_q   <= launched_d;
      placed_q     <= placed_d;
      r0_pend_q    <= FastNodes && r0_pend_d;
      r0_wait_q    <= r0_wait_d;
      pipe_valid_q <= rd_o;
      pipe_root_q  <= root_cap;
      pipe_lend_q  <= lend && rd_o;
      pipe_node_q  <= rd_o && (root_cap || node_below);
      pipe_stage_q <= stage_q;
      pipe_word_q  <= word_q;
      pipe_g_q     <= g_q;
    end
  end

  // The mask lookup is registered; a leaf is reached at least two cycles after its index
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q <= 1'b0;
    end else begin
      info_q <= job_i.info_mask[leaf_q];
    end
  end

  // Operand reads and PE writes
  assign rd_root_o = (stage_q == StageW'(n_log_q));
  assign rd_fwd_o = fwd_q;
  assign rd_stage_o = stage_q;
  assign rd_word_o = word_q;
  assign ch_word_a_o = lend ? ChWordW8'({word_q, 3'b000}) : ChWordW8'(word_q);
  assign ch_word_b_o = ChWordW8'(1 << (n_log_q - 4'd4)) +
      (lend ? ChWordW8'({word_q, 3'b000}) : ChWordW8'(word_q));
  assign rd_lend_o = lend;
  assign wr_lend_o = pipe_lend_q;
  assign node_detach_lend_o = (state_q == StOp) ? lend : pipe_lend_q;
  assign node_cap_o = pipe_node_q;
  assign wr_o = pipe_valid_q && !pipe_root_q && !abort_i;
  assign wr_stage_o = pipe_stage_q - StageW'(1);
  assign wr_word_o = pipe_word_q;
  assign pe_g_o = pipe_g_q;
  assign upd_pos_o = leaf_q;
  assign upd_stage_o = node_stage_q;
  assign node_stage_o = node_stage_d;
  assign node_class_o = node_class_d;
  assign node_cap_root_o = pipe_root_q;
  assign list_node_cost_o = (node_stage_q != '0);
  assign list_prev_cost_o = r0_launch;
  assign node_forking_o = (state_q == StNodeFork);
  assign node_detach_o = r0_pend_d && !r0_pend_q && !abort_i && (state_q == StNode || state_q == StOp);
  assign list_chain_o     = FastNodes && (state_q == StNodeFork) && (launched_q != node_forks_i) &&
      (evt_count == '0) && !failed_now && !abort_i;

  assign stop_en_o = et_on;

  // CRC unit
  assign flush_o = abort_i || flush_q || (state_q == StEarly && res_free_i);
  assign et_enable_o = et_q;
  assign res_cycles_o = cycles_q;

  `HND_ASSERT_HANDSHAKE(evt, evt_valid_o && !flush_o, evt_ready_i, evt_o)
  `HND_ASSERT(a_start_clean, start_o |-> evt_idle)
  `HND_ASSERT(a_idle_no_bits, (state_q == StIdle) |-> !bits_pend)
  `HND_ASSERT(a_abort_no_write, abort_i |=> !(pipe_valid_q || pipe_root_q || pipe_node_q))
  `HND_ASSERT(a_r0_alone, r0_launch |-> (state_q != StNodeFork && !list_chain_o))
  `HND_ASSERT(a_final_in_final, final_valid_i |-> (state_q == StFinal || state_q == StIdle))
  `HND_ASSERT(a_stage_range,
              (state_q == StOp) |-> (stage_q >= StageW'(1) && stage_q <= StageW'(n_log_q)))
  `HND_ASSERT(a_n_range, (state_q != StIdle) |-> (n_log_q >= 4'(NMinLog) && n_log_q <= 4'(NMaxLog)))
  if (!FastNodes) begin : gen_plain_checks
    `HND_ASSERT(a_info_current, (state_q == StLeaf) |-> (info_q == job_i.info_mask[leaf_q]))
    `HND_ASSERT(a_plain_leaves, node_stage_q == '0)
    `HND_ASSERT(a_no_seek, state_q != StSeek)
  end
  `HND_COVER(c_metric_stop, (state_q == StLeaf) && !list_busy_i && list_stop_i)
  `HND_COVER(c_crc_stop, (state_q == StLeaf) && failed_now)
  `HND_COVER(c_abort_decoding, abort_i && (state_q != StIdle))
  `HND_COVER(MetricStop_C, (state_q != StEarly) && (state_d == StEarly) && stopped && !failed_now)
  `HND_COVER(AllFailedStop_C, (state_q != StEarly) && (state_d == StEarly) && failed_now)
  `HND_ASSERT(
      a_fwd_one_word,
      fwd_q |-> ((state_q == StOp) && (stage_q < StageW'(ChainStage)) && (word_q == '0) && !g_q))
  `HND_ASSERT(a_known, !$isunknown({state_q, evt_valid_o, abort_i, job_valid_i}))

endmodule
