// Decode controller of one list engine
//
// We walk the code tree node by node (single bits, or classified nodes in the fast build),
// running one g and then f down to each node at a PE word a cycle, with a drain cycle
// wherever a read would meet the last write. A frozen node launches its normalization and
// is passed at once, while a fork waits for its placement before the partial sums are
// updated and its event is queued for hnd_crc. Rate-0 passes and the bits of Rate-1 and
// SPC nodes finish behind the walk, so the walk waits on hnd_crc only when the two-entry
// event queue is full or at the end of the job. With the adaptive list a job may take two
// passes: a short first pass, the gate decision, and a full second pass that restarts the
// walk, the list and hnd_crc on the same channel buffer.
module hnd_scl_ctrl
  import hnd_pkg::*;
#(
    parameter bit EarlyTerm = 1'b1,
    parameter bit FastNodes = 1'b0,
    parameter bit AdaptiveList = 1'b0,
    localparam int unsigned PeLanes = ListSize,
    localparam int unsigned StageW = $clog2(NMaxLog + 2),
    localparam int unsigned WordW = $clog2(NMax / (2 * PeLanes)),
    localparam int unsigned ChWordW8 = $clog2(NMax / PeLanes),
    localparam int unsigned ForkW = $clog2(ListSize + 1),
    localparam int unsigned InfoCountW = $clog2(FastNodeMax + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Job of the decode buffer
    input  logic                job_valid_i,
    input  code_job_t           job_i,
    input  logic                et_enable_i,
    input  logic                al_enable_i,
    input  logic      [PmW-1:0] margin_thresh_i,
    output logic                start_o,
    output logic                end_o,
    output list_e               list_o,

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
    output logic                rd_share_o,
    output logic                wr_share_o,
    output logic                rd_o,
    output logic                rd_root_o,
    output logic                rd_fwd_o,
    output logic                rd_fwd_b_o,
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
    input  logic     crc_idle_i,

    // Escalation gate
    output logic           gate_start_o,
    output logic [PmW-1:0] margin_thresh_o,
    input  logic           gate_valid_i,
    input  logic           gate_accept_i,
    input  logic           gate_escalate_i,

    // Result stage
    input  logic              res_free_i,
    output logic              res_load_o,
    output logic              res_early_o,
    output logic [CycleW-1:0] res_cycles_o,
    output logic              res_al_o,
    output logic              res_escalated_o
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
    StEarly,
    StGate,
    StRestart
  } state_e;

  state_e                   state_q;
  state_e                   state_d;
  logic                     et_q;
  logic                     et_d;
  logic        [CycleW-1:0] cycles_q;
  logic        [CycleW-1:0] cycles_d;
  logic                     flush_q;
  logic                     flush_d;

  // Pass of the job and what it latched at its start
  list_e                    list_q;
  list_e                    list_d;
  logic                     al_q;
  logic                     al_d;
  logic        [   PmW-1:0] thresh_q;
  logic        [   PmW-1:0] thresh_d;
  logic                     escalated_q;
  logic                     escalated_d;
  logic                     early_q;
  logic                     early_d;
  logic                     gate_start_q;
  logic                     gate_seen_q;
  logic                     short_exact;
  logic                     settled;
  logic                     r0_ok;
  logic                     job_start;
  logic                     root_start;

  // Current node
  logic        [StageW-1:0] node_stage_q;
  logic        [StageW-1:0] node_stage_d;
  node_class_e              node_class_q;
  node_class_e              node_class_d;
  logic        [ ForkW-1:0] launched_q;
  logic        [ ForkW-1:0] launched_d;
  logic        [ ForkW-1:0] placed_q;
  logic        [ ForkW-1:0] placed_d;

  // Walk position
  logic        [       3:0] n_log;
  logic                     walk_load;
  logic                     info;
  logic                     last_word;
  logic                     node_below;
  logic                     last_node;
  logic                     op_drain;
  logic                     bottom;
  logic                     root_cap;

  // CRC events
  logic                     evt_push;
  crc_evt_t                 evt_new;
  logic        [       1:0] evt_count;
  logic                     evt_idle;
  logic                     bits_load;
  logic                     bits_pend;

  // Walk helpers
  logic                     leaf_info;
  logic                     et_on;
  logic                     failed_now;
  logic                     stopped;
  logic                     walk_on;
  logic                     r0_pend_q;
  logic                     r0_pend_d;
  logic        [       1:0] r0_wait_q;
  logic        [       1:0] r0_wait_d;
  logic                     r0_launch;

  assign leaf_info = FastNodes ? (node_class_q == ClsInfo) : info;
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
  assign stopped = !list_busy_i && list_stop_i;

  // A short pass with early termination ends exactly where the model ends it, because the
  // gate reads the list there. Every launch waits until hnd_crc has applied every event
  // before it, so an all-failed list is seen before the next normalization.
  assign short_exact = AdaptiveList && (list_q == ListShort) && et_on;
  assign settled = !short_exact || (evt_idle && crc_idle_i && !bits_pend);
  assign r0_ok = !short_exact || (settled && !failed_now);

  // Event fields common to every kind
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic crc_evt_t job_event(job_t job, crc_evt_e kind);
    crc_evt_t evt;
    evt            = '0;
    evt.kind       = kind;
    evt.k          = job.k;
    evt.a          = job.a;
    evt.rnti       = job.rnti;
    evt.rnti_valid = job.rnti_valid;
    evt.dci        = job.dci;
    evt.pbch       = job.pbch;
    return evt;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Root start of a job, and of its second pass. Each waits until the flush of the job or
  // pass before it is through, so the flush never meets the start event. The list init is
  // decoded here and not in the state logic, because the placement that the state logic
  // reads depends on it in the same cycle.
  assign job_start   = (state_q == StIdle) && job_valid_i && !flush_q;
  assign root_start  = job_start || ((state_q == StRestart) && !flush_q);
  assign start_o     = job_start && !abort_i;
  assign list_init_o = root_start && !abort_i;
  assign walk_load   = root_start;

  always_comb begin
    state_d = state_q;
    et_d = et_q;
    list_d = list_q;
    al_d = al_q;
    thresh_d = thresh_q;
    escalated_d = escalated_q;
    early_d = early_q;
    flush_d = 1'b0;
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
    evt_new = job_event(job_i.job, EvtFork);
    end_o = 1'b0;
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
      // A new job and the second pass both start at the root
      StIdle, StRestart: begin
        if (job_start) begin
          et_d = et_enable_i;
          al_d = al_enable_i;
          list_d = (AdaptiveList && al_enable_i) ? ListShort : ListFull;
          thresh_d = margin_thresh_i;
          escalated_d = 1'b0;
          early_d = 1'b0;
        end
        if (root_start) begin
          evt_push = 1'b1;
          evt_new = job_event(job_i.job, EvtStart);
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
          state_d      = (seq_stage_i == StageW'(n_log)) ? StRoot : StOp;
        end
      end

      // A fast node at the root takes its LLRs from the channel buffer
      StRoot: begin
        rd_o     = 1'b1;
        root_cap = 1'b1;
        if (last_word) begin
          state_d = StNode;
        end
      end

      StOp: begin
        rd_o = 1'b1;
        if (last_word && node_below && node_stage_q != '0 &&
            node_class_q == ClsRate0 && !r0_pend_q && !failed_now && !stopped) begin
          // A Rate-0 node is left with the last read of its LLRs, which still reach its sums
          upd_o     = 1'b1;
          walk_on   = 1'b1;
          r0_pend_d = 1'b1;
          r0_wait_d = rd_lend_o ? 2'd3 : 2'd2;
        end else if (last_word && node_below && node_stage_q != '0) begin
          // The PE writes of this op are the node's LLRs
          state_d = StNode;
        end else if (op_drain) begin
          state_d = StDrain;
        end
      end

      StDrain: begin
        state_d = bottom ? StLeaf : StOp;
      end

      StLeaf: begin
        if (failed_now || stopped) begin
          state_d = StEarly;
        end else if (!list_busy_i && !r0_pend_q && !bits_pend && settled &&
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
            r0_wait_d = wr_lend_o ? 2'd2 : 2'd1;
          end
        end else if (node_ready_i && !list_busy_i && !r0_pend_q && !bits_pend && settled) begin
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
          end else if (!list_busy_i && !r0_pend_q && launched_q != node_forks_i && settled &&
                       (evt_count + 2'(evt_push)) <= 2'd1) begin
            list_launch_o = 1'b1;
            launched_d = launched_q + ForkW'(1);
          end
        end
      end

      StEnd: begin
        if (stopped || (short_exact && failed_now)) begin
          state_d = StEarly;
        end else if (!list_busy_i && !r0_pend_q && !bits_pend && evt_count <= 2'd1) begin
          evt_push = 1'b1;
          evt_new = job_event(job_i.job, EvtEnd);
          evt_new.active = list_active_i;
          evt_new.metric = list_metric_i;
          state_d = StFinal;
        end
      end

      StFinal: begin
        if (final_valid_i && list_q == ListShort) begin
          early_d = failed_now;
          state_d = StGate;
        end else if (final_valid_i && res_free_i) begin
          final_ready_o = 1'b1;
          res_load_o    = 1'b1;
          res_early_o   = failed_now;
          end_o         = 1'b1;
          flush_d       = 1'b1;
          state_d       = StIdle;
        end
      end

      StEarly: begin
        if (list_q == ListShort) begin
          early_d = 1'b1;
          state_d = StGate;
        end else if (res_free_i) begin
          res_load_o  = 1'b1;
          res_early_o = 1'b1;
          end_o       = 1'b1;
          flush_d     = 1'b1;
          state_d     = StIdle;
        end
      end

      // First pass over: its result stands, or the job goes on with the full list
      StGate: begin
        if ((gate_valid_i || gate_seen_q) && !gate_accept_i && gate_escalate_i) begin
          final_ready_o = final_valid_i;
          flush_d       = 1'b1;
          list_d        = ListFull;
          escalated_d   = 1'b1;
          state_d       = StRestart;
        end else if ((gate_valid_i || gate_seen_q) && res_free_i) begin
          final_ready_o = final_valid_i;
          res_load_o    = 1'b1;
          res_early_o   = early_q;
          end_o         = 1'b1;
          flush_d       = 1'b1;
          state_d       = StIdle;
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase

    // Deferred Rate-0 pass, ahead of every later launch
    if (r0_pend_q && (r0_wait_q == '0) && !list_busy_i && !list_stop_i && r0_ok && state_q != StEarly &&
        state_q != StIdle && state_q != StFinal && state_q != StGate && state_q != StRestart) begin
      list_launch_o = 1'b1;
      r0_launch     = 1'b1;
      r0_pend_d     = 1'b0;
    end

    // Walk on to the next node once this one is decided
    if (walk_on) begin
      if (last_node) begin
        state_d = StEnd;
      end else begin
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
      end_o         = 1'b0;
      res_load_o    = 1'b0;
      final_ready_o = 1'b0;
      list_launch_o = 1'b0;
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
      list_d        = ListFull;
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
      .drop_i(state_q == StEarly || state_q == StGate),
      .flush_i(flush_o),
      .count_o(evt_count),
      .idle_o(evt_idle),
      .bits_load_i(bits_load),
      .bits_i(node_info_i),
      .bits_count_i(node_info_count_i),
      .bits_active_i(list_place_now_active_i),
      .bits_en_i(state_q != StEarly && state_q != StIdle && state_q != StGate),
      .bits_evt_i(job_event(job_i.job, EvtBits)),
      .bits_pend_o(bits_pend),
      .evt_valid_o(evt_valid_o),
      .evt_ready_i(evt_ready_i),
      .evt_o(evt_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      et_q         <= 1'b0;
      list_q       <= ListFull;
      al_q         <= 1'b0;
      thresh_q     <= '0;
      escalated_q  <= 1'b0;
      early_q      <= 1'b0;
      gate_start_q <= 1'b0;
      gate_seen_q  <= 1'b0;
      cycles_q     <= '0;
      flush_q      <= 1'b0;
      node_stage_q <= '0;
      node_class_q <= ClsFrozen;
      launched_q   <= '0;
      placed_q     <= '0;
      r0_pend_q    <= 1'b0;
      r0_wait_q    <= '0;
    end else begin
      state_q      <= state_d;
      et_q         <= et_d;
      list_q       <= AdaptiveList ? list_d : ListFull;
      al_q         <= al_d;
      thresh_q     <= thresh_d;
      escalated_q  <= AdaptiveList && escalated_d;
      early_q      <= early_d;
      gate_start_q <= AdaptiveList && (state_d == StGate) && (state_q != StGate) && !abort_i;
      gate_seen_q  <= (state_q == StGate) && (state_d == StGate) && (gate_seen_q || gate_valid_i);
      cycles_q     <= cycles_d;
      flush_q      <= flush_d;
      node_stage_q <= FastNodes ? node_stage_d : '0;
      node_class_q <= FastNodes ? node_class_d : ClsFrozen;
      launched_q   <= launched_d;
      placed_q     <= placed_d;
      r0_pend_q    <= FastNodes && r0_pend_d;
      r0_wait_q    <= r0_wait_d;
    end
  end

  // Walk position, operand reads and PE writes
  hnd_scl_walk #(
      .FastNodes(FastNodes),
      .AdaptiveList(AdaptiveList)
  ) u_walk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .abort_i(abort_i),
      .load_i(walk_load),
      .n_log_i(job_i.n_log),
      .info_mask_i(job_i.info_mask),
      .root_i(state_q == StRoot),
      .op_i(state_q == StOp),
      .drain_i(state_q == StDrain),
      .next_i(walk_on),
      .node_stage_i(node_stage_q),
      .list_i(list_q),
      .list_active_i(list_active_i),
      .n_log_o(n_log),
      .leaf_o(upd_pos_o),
      .info_o(info),
      .last_word_o(last_word),
      .node_below_o(node_below),
      .last_node_o(last_node),
      .op_drain_o(op_drain),
      .bottom_o(bottom),
      .rd_i(rd_o),
      .rd_root_cap_i(root_cap),
      .rd_lend_o(rd_lend_o),
      .rd_share_o(rd_share_o),
      .rd_root_o(rd_root_o),
      .rd_fwd_o(rd_fwd_o),
      .rd_fwd_b_o(rd_fwd_b_o),
      .rd_stage_o(rd_stage_o),
      .rd_word_o(rd_word_o),
      .ch_word_a_o(ch_word_a_o),
      .ch_word_b_o(ch_word_b_o),
      .wr_o(wr_o),
      .wr_lend_o(wr_lend_o),
      .wr_share_o(wr_share_o),
      .wr_stage_o(wr_stage_o),
      .wr_word_o(wr_word_o),
      .pe_g_o(pe_g_o),
      .node_cap_o(node_cap_o),
      .node_cap_root_o(node_cap_root_o)
  );

  assign upd_stage_o = node_stage_q;
  assign node_stage_o = node_stage_d;
  assign node_class_o = node_class_d;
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
  assign res_al_o = al_q;
  assign res_escalated_o = escalated_q;
  assign list_o = list_q;
  assign gate_start_o = gate_start_q;
  assign margin_thresh_o = thresh_q;

  `HND_ASSERT_HANDSHAKE(evt, evt_valid_o && !flush_o, evt_ready_i, evt_o)
  `HND_ASSERT(a_start_clean, start_o |-> evt_idle)
  `HND_ASSERT(a_idle_no_bits, (state_q == StIdle) |-> !bits_pend)
  `HND_ASSERT(a_r0_alone, r0_launch |-> (state_q != StNodeFork && !list_chain_o))
  `HND_ASSERT(a_final_in_final,
              final_valid_i |-> (state_q == StFinal || state_q == StIdle || state_q == StGate))
  `HND_ASSERT(a_full_second, escalated_q |-> (list_q == ListFull))
  `HND_ASSERT(a_gate_list_still, (state_q == StGate) |-> !list_launch_o)
  if (!AdaptiveList) begin : gen_full_checks
    `HND_ASSERT(a_full_only, list_q == ListFull && !escalated_q)
    `HND_ASSERT(a_no_gate, state_q != StGate && state_q != StRestart)
  end
  `HND_COVER(c_escalate, (state_q == StGate) && (state_d == StRestart))
  `HND_COVER(c_first_pass_stands, (state_q == StGate) && res_load_o)
  `HND_ASSERT(a_stage_range,
              (state_q == StOp) |-> (rd_stage_o >= StageW'(1) && rd_stage_o <= StageW'(n_log)))
  `HND_ASSERT(a_n_range, (state_q != StIdle) |-> (n_log >= 4'(NMinLog) && n_log <= 4'(NMaxLog)))
  if (!FastNodes) begin : gen_plain_checks
    `HND_ASSERT(a_info_current, (state_q == StLeaf) |-> (info == job_i.info_mask[upd_pos_o]))
    `HND_ASSERT(a_plain_leaves, node_stage_q == '0)
    `HND_ASSERT(a_no_seek, state_q != StSeek)
  end
  `HND_COVER(c_metric_stop, (state_q == StLeaf) && !list_busy_i && list_stop_i)
  `HND_COVER(c_crc_stop, (state_q == StLeaf) && failed_now)
  `HND_COVER(c_abort_decoding, abort_i && (state_q != StIdle))
  `HND_COVER(MetricStop_C, (state_q != StEarly) && (state_d == StEarly) && stopped && !failed_now)
  `HND_COVER(AllFailedStop_C, (state_q != StEarly) && (state_d == StEarly) && failed_now)
  `HND_ASSERT(a_fwd_in_op, rd_fwd_o |-> (state_q == StOp))
  `HND_ASSERT(a_known, !$isunknown({state_q, evt_valid_o, abort_i, job_valid_i}))

endmodule
