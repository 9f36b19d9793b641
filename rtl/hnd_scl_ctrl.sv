// Decode controller: tree walk, leaf passes, CRC events and the end of a job
//
// The walk goes leaf by leaf. Between leaf i - 1 and leaf i it runs one g at the stage
// above the trailing zeros of i and then f down to stage 1, one PE word a cycle with a
// drain cycle after each node so the next read sees the last write. A frozen leaf
// launches its normalization and walks on at once, while an information leaf waits
// for its placement, which updates the partial sums and pointers and queues the fork
// event for hnd_crc. We wait for hnd_crc only when its queue is full or at the end.
module hnd_scl_ctrl
  import hnd_pkg::*;
#(
    parameter bit EarlyTerm = 1'b1,
    localparam int unsigned PeLanes = ListSize,
    localparam int unsigned StageW = $clog2(NMaxLog + 2),
    localparam int unsigned WordW = $clog2(NMax / (2 * PeLanes)),
    localparam int unsigned ChWordW8 = $clog2(NMax / PeLanes),
    localparam int unsigned SumW = $clog2(NMax * LlrMax + 1),
    localparam int unsigned ThreshW = NormSumW + LlrW - 1 - 4,
    localparam int unsigned ChainStage = $clog2(2 * PeLanes)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Job of the decode buffer
    input  logic                 job_valid_i,
    input  code_job_t            job_i,
    input  logic      [SumW-1:0] ch_sum_i,
    input  logic                 et_enable_i,
    input  logic      [    15:0] mstop_thresh_i,
    output logic                 start_o,
    output logic                 end_o,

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
    output logic                           stop_en_o,
    output logic [ ThreshW-1:0]            stop_thresh_o,

    // Operand reads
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
    output logic                           fork_o,
    output logic                           upd_o,
    output logic [ NMaxLog-1:0]            upd_leaf_o,
    output logic [ListSize-1:0][SlotW-1:0] upd_src_o,
    output logic [ListSize-1:0]            upd_bit_o,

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

  // The assertion macros use the reset in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  typedef enum logic [2:0] {
    StIdle,
    StOp,
    StDrain,
    StLeaf,
    StFork,
    StEnd,
    StFinal,
    StEarly
  } state_e;

  state_e                 state_q;
  state_e                 state_d;
  logic     [        3:0] n_log_q;
  logic     [        3:0] n_log_d;
  logic     [NMaxLog-1:0] leaf_q;
  logic     [NMaxLog-1:0] leaf_d;
  logic     [ StageW-1:0] stage_q;
  logic     [ StageW-1:0] stage_d;
  logic                   g_q;
  logic                   g_d;
  logic     [  WordW-1:0] word_q;
  logic     [  WordW-1:0] word_d;
  logic                   et_q;
  logic                   et_d;
  logic     [       15:0] mstop_q;
  logic     [       15:0] mstop_d;
  logic     [ CycleW-1:0] cycles_q;
  logic     [ CycleW-1:0] cycles_d;
  logic                   flush_q;
  logic                   flush_d;
  logic                   info_q;
  logic                   fwd_q;
  logic                   fwd_d;

  // Read pipeline
  logic                   pipe_valid_q;
  logic     [ StageW-1:0] pipe_stage_q;
  logic     [  WordW-1:0] pipe_word_q;
  logic                   pipe_g_q;

  // CRC event register
  logic                   evt_valid_q;
  logic                   evt_valid_d;
  crc_evt_t               evt_q;
  crc_evt_t               evt_d;

  // Walk helpers
  logic     [NMaxLog-1:0] last_leaf;
  logic     [NMaxLog-1:0] next_leaf;
  logic     [ StageW-1:0] next_g_stage;
  logic     [  WordW-1:0] last_word;
  logic                   leaf_info;
  logic                   et_on;
  logic                   failed_now;
  logic                   evt_free;

  assign last_leaf   = NMaxLog'((1 << n_log_q) - 1);
  assign next_leaf   = leaf_q + NMaxLog'(1);
  assign last_word   = (stage_q >= StageW'(4)) ? WordW'((1 << (stage_q - StageW'(4))) - 1) : '0;
  assign leaf_info   = info_q;
  assign list_info_o = leaf_info;

  // The decoder does not depend on the rate-matching mode
  logic unused_mode;
  assign unused_mode = ^job_i.mode;
  assign et_on = EarlyTerm && et_q;
  assign failed_now = et_on && all_failed_i;
  assign evt_free = !evt_valid_q || evt_ready_i;

  // Stage of the g that leads to the next leaf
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
    state_d       = state_q;
    n_log_d       = n_log_q;
    leaf_d        = leaf_q;
    stage_d       = stage_q;
    g_d           = g_q;
    word_d        = word_q;
    et_d          = et_q;
    mstop_d       = mstop_q;
    flush_d       = 1'b0;
    fwd_d         = 1'b0;
    evt_valid_d   = evt_valid_q && !evt_ready_i;
    evt_d         = evt_q;
    start_o       = 1'b0;
    end_o         = 1'b0;
    list_init_o   = 1'b0;
    list_launch_o = 1'b0;
    rd_o          = 1'b0;
    fork_o        = 1'b0;
    upd_o         = 1'b0;
    upd_src_o     = '0;
    upd_bit_o     = '0;
    final_ready_o = 1'b0;
    res_load_o    = 1'b0;
    res_early_o   = 1'b0;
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
          mstop_d = mstop_thresh_i;
          evt_valid_d = 1'b1;
          evt_d =
              job_event(job_i.job.k, job_i.job.a, job_i.job.rnti, job_i.job.rnti_valid, EvtStart);
          evt_d.active = ListSize'(1);
          state_d = StOp;
        end
      end

      StOp: begin
        rd_o = 1'b1;
        if (word_q == last_word && stage_q >= StageW'(2) && stage_q <= StageW'(ChainStage)) begin
          // A one-word node feeds the next f straight from the PEs, so no drain
          stage_d = stage_q - StageW'(1);
          g_d     = 1'b0;
          word_d  = '0;
          fwd_d   = 1'b1;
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
        if (failed_now || (!list_busy_i && list_stop_i)) begin
          state_d = StEarly;
        end else if (!list_busy_i && (!leaf_info || !evt_valid_q)) begin
          list_launch_o = 1'b1;
          if (leaf_info) begin
            state_d = StFork;
          end else begin
            // Frozen bits are zero, so the sums update now and the walk goes on
            upd_o = 1'b1;
            if (leaf_q == last_leaf) begin
              state_d = StEnd;
            end else begin
              leaf_d  = next_leaf;
              stage_d = next_g_stage;
              g_d     = 1'b1;
              word_d  = '0;
              state_d = StOp;
            end
          end
        end
      end

      StFork: begin
        if (list_place_valid_i) begin
          upd_o = 1'b1;
          upd_src_o = list_place_src_i;
          upd_bit_o = list_place_bit_i;
          fork_o = 1'b1;
          evt_valid_d = 1'b1;
          evt_d =
              job_event(job_i.job.k, job_i.job.a, job_i.job.rnti, job_i.job.rnti_valid, EvtFork);
          evt_d.count = 4'd1;
          evt_d.active = list_active_i;
          evt_d.parent = list_place_src_i;
          for (int s = 0; s < ListSize; s++) begin
            evt_d.bits[s][0] = list_place_bit_i[s];
          end
          if (leaf_q == last_leaf) begin
            state_d = StEnd;
          end else begin
            leaf_d  = next_leaf;
            stage_d = next_g_stage;
            g_d     = 1'b1;
            word_d  = '0;
            state_d = StOp;
          end
        end
      end

      StEnd: begin
        if (!list_busy_i && list_stop_i) begin
          state_d = StEarly;
        end else if (!list_busy_i && evt_free) begin
          evt_valid_d = 1'b1;
          evt_d = job_event(job_i.job.k, job_i.job.a, job_i.job.rnti, job_i.job.rnti_valid, EvtEnd);
          evt_d.active = list_active_i;
          evt_d.metric = list_metric_i;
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
          evt_valid_d = 1'b0;
          state_d     = StIdle;
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase

    // Abort drops the job in any state; an offered result lives in the result stage
    if (abort_i) begin
      state_d       = StIdle;
      evt_valid_d   = 1'b0;
      start_o       = 1'b0;
      end_o         = 1'b0;
      res_load_o    = 1'b0;
      final_ready_o = 1'b0;
      list_launch_o = 1'b0;
      list_init_o   = 1'b0;
      fork_o        = 1'b0;
      upd_o         = 1'b0;
      rd_o          = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      n_log_q      <= 4'(NMinLog);
      leaf_q       <= '0;
      stage_q      <= '0;
      g_q          <= 1'b0;
      word_q       <= '0;
      et_q         <= 1'b0;
      mstop_q      <= '0;
      cycles_q     <= '0;
      flush_q      <= 1'b0;
      fwd_q        <= 1'b0;
      evt_valid_q  <= 1'b0;
      evt_q        <= '0;
      pipe_valid_q <= 1'b0;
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
      mstop_q      <= mstop_d;
      cycles_q     <= cycles_d;
      flush_q      <= flush_d;
      fwd_q        <= fwd_d && !abort_i;
      evt_valid_q  <= evt_valid_d && !flush_o;
      evt_q        <= evt_d;
      pipe_valid_q <= rd_o;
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
  assign rd_root_o   = (stage_q == StageW'(n_log_q));
  assign rd_fwd_o    = fwd_q;
  assign rd_stage_o  = stage_q;
  assign rd_word_o   = word_q;
  assign ch_word_a_o = ChWordW8'(word_q);
  assign ch_word_b_o = ChWordW8'(1 << (n_log_q - 4'd4)) + ChWordW8'(word_q);
  assign wr_o        = pipe_valid_q && !abort_i;
  assign wr_stage_o  = pipe_stage_q - StageW'(1);
  assign wr_word_o   = pipe_word_q;
  assign pe_g_o      = pipe_g_q;
  assign upd_leaf_o  = leaf_q;

  // Metric stop threshold from the mean channel magnitude
  logic [LlrW-2:0]    mean_q;
  logic [ThreshW-1:0] thresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_q   <= '0;
      thresh_q <= '0;
    end else begin
      mean_q   <= (LlrW - 1)'(ch_sum_i >> n_log_q);
      thresh_q <= ThreshW'(({7'b0, mstop_q} * {16'b0, mean_q}) >> 4);
    end
  end

  assign stop_en_o     = et_on;
  assign stop_thresh_o = thresh_q;

  // CRC unit
  assign flush_o       = abort_i || flush_q || (state_q == StEarly && res_free_i);
  assign et_enable_o   = et_q;
  assign evt_valid_o   = evt_valid_q;
  assign evt_o         = evt_q;
  assign res_cycles_o  = cycles_q;

  `HND_ASSERT_HANDSHAKE(evt, evt_valid_o && !flush_o, evt_ready_i, evt_o)
  `HND_ASSERT(a_start_clean, start_o |-> !evt_valid_q)
  `HND_ASSERT(a_fork_with_event_room, (state_q == StFork && list_place_valid_i) |-> !evt_valid_q)
  `HND_ASSERT(a_final_in_final, final_valid_i |-> (state_q == StFinal || state_q == StIdle))
  `HND_ASSERT(a_stage_range,
              (state_q == StOp) |-> (stage_q >= StageW'(1) && stage_q <= StageW'(n_log_q)))
  `HND_ASSERT(a_n_range, (state_q != StIdle) |-> (n_log_q >= 4'(NMinLog) && n_log_q <= 4'(NMaxLog)))
  `HND_ASSERT(a_info_current, (state_q == StLeaf) |-> (info_q == job_i.info_mask[leaf_q]))
  `HND_COVER(c_evt_stall, evt_valid_o && !evt_ready_i && !flush_o)
  `HND_COVER(c_metric_stop, (state_q == StLeaf) && !list_busy_i && list_stop_i)
  `HND_COVER(c_crc_stop, (state_q == StLeaf) && failed_now)
  `HND_COVER(c_abort_decoding, abort_i && (state_q != StIdle))
  `HND_ASSERT(
      a_fwd_one_word,
      fwd_q |-> ((state_q == StOp) && (stage_q < StageW'(ChainStage)) && (word_q == '0) && !g_q))
  `HND_ASSERT(a_known, !$isunknown({state_q, evt_valid_q, abort_i, job_valid_i}))

endmodule
