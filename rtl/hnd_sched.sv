// Slot scheduler
//
// We run the slot turn, keep the decoding slot and a small FIFO of waiting slots, and
// walk the newest committed table into distinct jobs that are dispatched by priority
// and aggregation level. A screen behind the walk marks jobs whose CCEs carry too
// little energy, and the bucket pass retires them instead of queueing them. Retires
// from the result writer, screened retires and our own drops after an abort share one
// retire register, which feeds the job table and the status reorder buffer. A strobe
// puts the decoding slot into drop mode and closes every waiting slot, so each slot
// that is not lost still gets one record per entry and its end token.

`include "hnd_assert.svh"

module hnd_sched
  import hnd_pkg::*;
#(
    parameter int unsigned NumEngines = DefaultNumEngines
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    slot_strobe_i,
    input  logic                    enable_i,
    input  bank_t                   bank_i,
    output logic                    turn_start_o,
    output logic                    swap_o,
    output logic                    abort_o,
    input  logic  [CcesPerHalf-1:0] dec_valid_i,
    input  logic                    rcv_idle_i,

    input  logic                                                screen_enable_i,
    input  screen_file_t                                        screen_thresh_i,
    input  mstop_bounds_t                                       mstop_bounds_i,
    output logic          [EnergyReadPorts-1:0][EnergyRowW-1:0] energy_row_o,
    input  energy_row_t   [EnergyReadPorts-1:0]                 energy_i,
    input  logic                                                energy_pending_i,

    output logic job_valid_o,
    input  logic job_ready_i,
    output job_t job_o,

    input logic    [NumEngines-1:0]           res_valid_i,
    input logic    [NumEngines-1:0][JobW-1:0] res_job_i,
    input logic                               retire_valid_i,
    input retire_t                            retire_i,

    output logic      stat_valid_o,
    input  logic      stat_ready_i,
    output stat_req_t stat_o,

    output logic        [SlotNumW-1:0] slot_count_o,
    output logic                       turn_active_o,
    output logic                       walking_o,
    output logic                       in_flight_o,
    output logic                       idle_o,
    output logic                       slot_stats_valid_o,
    output slot_stats_t                slot_stats_o,
    output logic                       evt_strobe_err_o,
    output logic                       evt_slot_lost_o,
    output logic                       evt_overrun_o
);

  localparam int unsigned InFlightW = $clog2(MaxInFlight + 1);
  localparam int unsigned FifoW = $clog2(ClosedSlotDepth);
  localparam int unsigned FifoCountW = $clog2(ClosedSlotDepth + 1);
  localparam int unsigned AgeW = 3;
  localparam int unsigned StatW = 16;

  typedef struct packed {
    logic [SlotNumW-1:0]    num;
    logic [TableCountW-1:0] count;
    logic                   open;
    logic                   screen;
  } slot_t;

  // Slot turn
  logic                 turn_active_q;
  logic                 turn_q;
  logic [     AgeW-1:0] turn_age_q;
  logic                 abort_arm_q;
  logic                 withdrawn_q;
  logic [ SlotNumW-1:0] slot_count_q;
  logic [InFlightW-1:0] in_flight;
  logic                 dec_active_q;
  logic                 drop_q;
  logic                 turn_screen_q;

  assign turn_start_o = slot_strobe_i && enable_i && !turn_active_q;
  assign evt_strobe_err_o = slot_strobe_i && enable_i && turn_active_q;
  assign abort_o = turn_q && abort_arm_q && (in_flight != '0 || withdrawn_q);

  // The swap comes no earlier than T+3, which is two cycles after the abort. It also waits
  // for the last energy write of the ending slot, which can land a few cycles after TLAST.
  assign swap_o = turn_active_q && rcv_idle_i && !energy_pending_i && (turn_age_q >= AgeW'(3));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_active_q <= 1'b0;
      turn_q        <= 1'b0;
      turn_age_q    <= '0;
      abort_arm_q   <= 1'b0;
      withdrawn_q   <= 1'b0;
      slot_count_q  <= '0;
      turn_screen_q <= 1'b0;
    end else begin
      turn_q <= turn_start_o;
      if (turn_start_o) begin
        turn_screen_q <= screen_enable_i;
        turn_active_q <= 1'b1;
        turn_age_q    <= AgeW'(1);
        abort_arm_q   <= dec_active_q && !drop_q;
        withdrawn_q   <= job_valid_o && !job_ready_i;
        slot_count_q  <= slot_count_q + 1'b1;
      end else begin
        if (swap_o) begin
          turn_active_q <= 1'b0;
        end
        if (turn_age_q != '1) begin
          turn_age_q <= turn_age_q + 1'b1;
        end
      end
    end
  end

  assign slot_count_o  = slot_count_q;
  assign turn_active_o = turn_active_q || turn_start_o;

  // Waiting slots
  slot_t [ClosedSlotDepth-1:0] fifo_q;
  logic  [          FifoW-1:0] fifo_rd_q;
  logic  [          FifoW-1:0] fifo_wr_q;
  logic  [     FifoCountW-1:0] fifo_count_q;
  logic                        pop;
  logic                        push;
  logic                        end_done;
  slot_t                       head_slot;
  slot_t                       new_slot;

  assign head_slot = fifo_q[fifo_rd_q];
  assign pop = (fifo_count_q != '0) && (!dec_active_q || end_done);
  assign push = turn_q && ((fifo_count_q != FifoCountW'(ClosedSlotDepth)) || pop);

  assign new_slot.num = slot_count_q;
  assign new_slot.count = (bank_i.count > TableCountW'(TableDepth)) ? TableCountW'(TableDepth)
                                                                     : bank_i.count;
  assign new_slot.open = 1'b1;
  assign new_slot.screen = turn_screen_q;

  assign evt_slot_lost_o = turn_q && !push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_q       <= '0;
      fifo_rd_q    <= '0;
      fifo_wr_q    <= '0;
      fifo_count_q <= '0;
    end else begin
      // A strobe closes every waiting slot
      if (turn_start_o) begin
        for (int i = 0; i < ClosedSlotDepth; i++) begin
          fifo_q[i].open <= 1'b0;
        end
      end
      if (push) begin
        fifo_q[fifo_wr_q] <= new_slot;
        fifo_wr_q         <= fifo_wr_q + 1'b1;
      end
      if (pop) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + FifoCountW'(push) - FifoCountW'(pop);
    end
  end

  // Decoding slot
  logic [   SlotNumW-1:0] dec_num_q;
  logic [TableCountW-1:0] dec_count_q;
  logic                   dec_screen_q;
  logic                   walk_started_q;
  logic                   walk_start;
  logic                   walk_busy;
  logic                   jobs_busy;
  logic                   screen_busy;
  logic                   pipe_idle;
  logic                   order;
  logic                   dispatch;
  logic                   scan;
  logic [TableCountW-1:0] fetch_idx;
  logic [TableCountW-1:0] boundary;

  assign walk_start = dec_active_q && !drop_q && !walk_started_q && !turn_active_q;
  assign pipe_idle  = !walk_busy && !jobs_busy && !screen_busy;
  assign order      = dec_active_q && walk_started_q && !drop_q && pipe_idle;
  assign dispatch   = order && !turn_start_o;
  assign scan       = dec_active_q && drop_q && pipe_idle;
  assign boundary   = walk_started_q ? fetch_idx : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_active_q   <= 1'b0;
      dec_num_q      <= '0;
      dec_count_q    <= '0;
      dec_screen_q   <= 1'b0;
      walk_started_q <= 1'b0;
      drop_q         <= 1'b0;
    end else if (pop) begin
      dec_active_q   <= 1'b1;
      dec_num_q      <= head_slot.num;
      dec_count_q    <= head_slot.count;
      dec_screen_q   <= head_slot.screen;
      walk_started_q <= 1'b0;
      drop_q         <= !head_slot.open || turn_start_o;
    end else if (end_done) begin
      dec_active_q <= 1'b0;
    end else begin
      if (turn_start_o && dec_active_q) begin
        drop_q <= 1'b1;
      end
      if (walk_start) begin
        walk_started_q <= 1'b1;
      end
    end
  end

  // Walk
  carrier_t [NumCarriers-1:0] carrier;
  logic                       info_valid;
  logic     [     EntryW-1:0] info_entry;
  entry_t                     info;
  invalid_t                   info_reason;
  logic                       info_missing;
  logic                       req_valid;
  logic                       req_job;
  logic                       req_last;
  logic     [     EntryW-1:0] req_entry;
  logic     [            1:0] req_pos;
  logic     [   CarrierW-1:0] req_carrier;
  logic     [       CceW-1:0] req_first_cce;
  logic     [            2:0] req_al;
  logic     [      SizeW-1:0] req_a;
  kind_e                      req_kind;
  logic     [            1:0] req_prio;
  logic     [       CceW-1:0] req_store_cce;

  hnd_sched_walk u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (walk_start),
      .stop_i         (drop_q),
      .count_i        (dec_count_q),
      .bank_i         (bank_i),
      .dec_valid_i    (dec_valid_i),
      .carrier_o      (carrier),
      .busy_o         (walk_busy),
      .fetch_idx_o    (fetch_idx),
      .info_valid_o   (info_valid),
      .info_entry_o   (info_entry),
      .info_o         (info),
      .info_reason_o  (info_reason),
      .info_missing_o (info_missing),
      .req_valid_o    (req_valid),
      .req_job_o      (req_job),
      .req_last_o     (req_last),
      .req_entry_o    (req_entry),
      .req_pos_o      (req_pos),
      .req_carrier_o  (req_carrier),
      .req_first_cce_o(req_first_cce),
      .req_al_o       (req_al),
      .req_a_o        (req_a),
      .req_kind_o     (req_kind),
      .req_prio_o     (req_prio),
      .req_store_cce_o(req_store_cce)
  );

  // Retire register, shared by the result writer, the screen and our own drops. The
  // screen retires only in the bucket pass, before any dispatch and never in drop mode,
  // so it meets neither of the others. Its second lane carries the second screened job
  // of a pass step.
  logic                              ret_valid_q;
  logic                              ret_ext_q;
  retire_t                           ret_q;
  logic                              ret_second_valid_q;
  logic    [     JobW-1:0]           ret_second_job_q;
  logic                              drop_valid;
  logic    [     JobW-1:0]           drop_job;
  logic                              drop_taken;
  logic    [PassLanes-1:0]           screen_ret_valid;
  logic    [PassLanes-1:0][JobW-1:0] screen_ret_job;

  assign drop_taken = drop_valid && !retire_valid_i && !screen_ret_valid[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q        <= 1'b0;
      ret_ext_q          <= 1'b0;
      ret_second_valid_q <= 1'b0;
    end else begin
      ret_valid_q        <= retire_valid_i || screen_ret_valid[0] || drop_valid;
      ret_ext_q          <= retire_valid_i;
      ret_second_valid_q <= screen_ret_valid[1] && !retire_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_valid_i) begin
      ret_q <= retire_i;
    end else if (screen_ret_valid[0]) begin
      ret_q <= '{
          job: screen_ret_job[0],
          outcome: {NumKinds{OutNotDetected}},
          lost_desc: '0,
          escalated: 1'b0,
          screened: 1'b1
      };
    end else if (drop_valid) begin
      ret_q <= '{
          job: drop_job,
          outcome: {NumKinds{OutDropped}},
          lost_desc: '0,
          escalated: 1'b0,
          screened: 1'b0
      };
    end
    ret_second_job_q <= screen_ret_job[1];
  end

  // Job table and dispatch
  logic               merged;
  logic               link_valid;
  logic               link_last;
  logic               link_job;
  logic               link_full;
  logic [ EntryW-1:0] link_entry;
  logic [        1:0] link_pos;
  logic [   JobW-1:0] link_idx;
  logic               all_retired;
  logic               table_full;
  logic               alloc;
  logic [   JobW-1:0] alloc_job;
  logic [   CceW-1:0] alloc_store_cce;
  logic [        2:0] alloc_al;
  logic [  SizeW-1:0] alloc_a;
  logic               verdict_valid;
  logic [   JobW-1:0] verdict_job;
  logic               verdict;
  logic [NumJobs-1:0] screened_jobs;
  logic               pass_started;

  hnd_sched_jobs #(
      .NumEngines(NumEngines)
  ) u_jobs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (pop),
      .slot_i            (dec_num_q),
      .carrier_i         (carrier),
      .req_valid_i       (req_valid),
      .req_job_i         (req_job),
      .req_last_i        (req_last),
      .req_entry_i       (req_entry),
      .req_pos_i         (req_pos),
      .req_carrier_i     (req_carrier),
      .req_first_cce_i   (req_first_cce),
      .req_al_i          (req_al),
      .req_a_i           (req_a),
      .req_kind_i        (req_kind),
      .req_prio_i        (req_prio),
      .req_store_cce_i   (req_store_cce),
      .busy_o            (jobs_busy),
      .merged_o          (merged),
      .overrun_o         (table_full),
      .alloc_o           (alloc),
      .alloc_job_o       (alloc_job),
      .alloc_store_cce_o (alloc_store_cce),
      .alloc_al_o        (alloc_al),
      .alloc_a_o         (alloc_a),
      .verdict_valid_i   (verdict_valid),
      .verdict_job_i     (verdict_job),
      .verdict_i         (verdict),
      .link_valid_o      (link_valid),
      .link_last_o       (link_last),
      .link_job_o        (link_job),
      .link_full_o       (link_full),
      .link_entry_o      (link_entry),
      .link_pos_o        (link_pos),
      .link_idx_o        (link_idx),
      .order_i           (order),
      .dispatch_i        (dispatch),
      .flush_i           (turn_start_o),
      .job_valid_o       (job_valid_o),
      .job_ready_i       (job_ready_i),
      .job_o             (job_o),
      .res_valid_i       (res_valid_i),
      .res_job_i         (res_job_i),
      .ret_valid_i       (ret_valid_q),
      .ret_ext_i         (ret_ext_q),
      .ret_job_i         (ret_q.job),
      .ret_second_valid_i(ret_second_valid_q),
      .ret_second_job_i  (ret_second_job_q),
      .scan_i            (scan),
      .drop_valid_o      (drop_valid),
      .drop_job_o        (drop_job),
      .drop_taken_i      (drop_taken),
      .screen_ret_valid_o(screen_ret_valid),
      .screen_ret_job_o  (screen_ret_job),
      .in_flight_o       (in_flight),
      .screened_o        (screened_jobs),
      .pass_started_o    (pass_started),
      .all_retired_o     (all_retired)
  );

  // Energy screen
  //
  // The store returns each row a cycle after its address, from the decode half of the
  // address cycle. The screen takes only rows read in a walk with no turn in progress,
  // and a strobe empties every stage before the next swap can come, so no read that it
  // uses spans a swap.
  logic screen_take;

  assign screen_take = alloc && dec_screen_q && !drop_q;

  hnd_sched_screen u_screen (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (turn_start_o),
      .read_i         (req_valid),
      .read_cce_i     (req_store_cce),
      .take_i         (screen_take),
      .job_i          (alloc_job),
      .store_cce_i    (alloc_store_cce),
      .al_i           (alloc_al),
      .a_i            (alloc_a),
      .screen_thresh_i(screen_thresh_i),
      .mstop_bounds_i (mstop_bounds_i),
      .energy_row_o   (energy_row_o),
      .energy_i       (energy_i),
      .busy_o         (screen_busy),
      .verdict_valid_o(verdict_valid),
      .verdict_job_o  (verdict_job),
      .verdict_o      (verdict)
  );

  // Status reorder buffer
  hnd_sched_rob u_rob (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (pop),
      .active_i          (dec_active_q),
      .slot_i            (dec_num_q),
      .count_i           (dec_count_q),
      .boundary_i        (boundary),
      .drop_i            (drop_q),
      .info_valid_i      (info_valid),
      .info_entry_i      (info_entry),
      .info_i            (info),
      .info_reason_i     (info_reason),
      .info_missing_i    (info_missing),
      .link_valid_i      (link_valid),
      .link_last_i       (link_last),
      .link_job_i        (link_job),
      .link_full_i       (link_full),
      .link_entry_i      (link_entry),
      .link_pos_i        (link_pos),
      .link_idx_i        (link_idx),
      .ret_valid_i       (ret_valid_q),
      .ret_i             (ret_q),
      .ret_second_valid_i(ret_second_valid_q),
      .ret_second_job_i  (ret_second_job_q),
      .stat_valid_o      (stat_valid_o),
      .stat_ready_i      (stat_ready_i),
      .stat_o            (stat_o),
      .end_done_o        (end_done)
  );

  // Per-slot statistics
  logic             rec_done;
  logic [StatW-1:0] jobs_q;
  logic [StatW-1:0] merged_q;
  logic [StatW-1:0] detected_q;
  logic [StatW-1:0] early_q;
  logic [StatW-1:0] dropped_q;
  logic [StatW-1:0] invalid_q;
  logic [StatW-1:0] missing_q;
  logic [StatW-1:0] escalated_q;
  logic [StatW-1:0] screened_q;

  assign rec_done = stat_valid_o && stat_ready_i && (stat_o.kind == StatRecord);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q      <= '0;
      merged_q    <= '0;
      detected_q  <= '0;
      early_q     <= '0;
      dropped_q   <= '0;
      invalid_q   <= '0;
      missing_q   <= '0;
      escalated_q <= '0;
      screened_q  <= '0;
    end else if (pop) begin
      jobs_q      <= '0;
      merged_q    <= '0;
      detected_q  <= '0;
      early_q     <= '0;
      dropped_q   <= '0;
      invalid_q   <= '0;
      missing_q   <= '0;
      escalated_q <= '0;
      screened_q  <= '0;
    end else begin
      if (ret_valid_q && !ret_q.screened && ret_q.outcome[KindPdcch] != OutDropped) begin
        jobs_q <= jobs_q + 1'b1;
      end
      if (ret_valid_q && ret_q.screened) begin
        screened_q <= screened_q + StatW'(1) + StatW'(ret_second_valid_q);
      end
      if (ret_valid_q && ret_q.escalated) begin
        escalated_q <= escalated_q + 1'b1;
      end
      if (merged) begin
        merged_q <= merged_q + 1'b1;
      end
      if (rec_done) begin
        detected_q <= detected_q + StatW'(stat_o.rec.outcome == OutDetected);
        early_q    <= early_q + StatW'(stat_o.rec.outcome == OutEarlyTerm);
        dropped_q  <= dropped_q + StatW'(stat_o.rec.outcome == OutDropped);
        invalid_q  <= invalid_q + StatW'(stat_o.rec.invalid);
        missing_q  <= missing_q + StatW'(stat_o.rec.missing_cce);
      end
    end
  end

  assign slot_stats_valid_o          = end_done;
  assign slot_stats_o.slot           = dec_num_q;
  assign slot_stats_o.jobs_decoded   = jobs_q;
  assign slot_stats_o.entries_merged = merged_q;
  assign slot_stats_o.detected       = detected_q;
  assign slot_stats_o.early_term     = early_q;
  assign slot_stats_o.dropped        = dropped_q;
  assign slot_stats_o.invalid        = invalid_q;
  assign slot_stats_o.missing_cce    = missing_q;
  assign slot_stats_o.escalated      = escalated_q;
  assign slot_stats_o.screened       = screened_q;

  // A full job table, a drop at a strobe and a not-walked record all count as overrun
  logic evt_overrun_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_overrun_q <= 1'b0;
    end else begin
      evt_overrun_q <= table_full || drop_taken || (rec_done && stat_o.rec.not_walked);
    end
  end

  assign evt_overrun_o = evt_overrun_q;

  // Status
  assign walking_o     = !pipe_idle;
  assign in_flight_o   = in_flight != '0;

  // No turn, no waiting or decoding slot, and so no job anywhere in the pipeline
  assign idle_o        = !turn_active_o && (fifo_count_q == '0) && !dec_active_q;

  // Record order checker
  logic [TableCountW-1:0] rec_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_count_q <= '0;
    end else if (pop) begin
      rec_count_q <= '0;
    end else if (rec_done) begin
      rec_count_q <= rec_count_q + 1'b1;
    end
  end

  // Assertions
  `HND_ASSERT_HANDSHAKE(sched_stat, stat_valid_o, stat_ready_i, stat_o)
  `HND_ASSERT(sched_job_hold, (job_valid_o && !job_ready_i && !turn_start_o) |=> job_valid_o)
  `HND_ASSERT(sched_job_stable, (job_valid_o && !job_ready_i && !turn_start_o) |=> $stable(job_o))
  `HND_ASSERT(sched_job_withdraw, (job_valid_o && !job_ready_i && turn_start_o) |=> abort_o)
  `HND_ASSERT(sched_job_slot, job_valid_o |-> dec_active_q && job_o.slot == dec_num_q)
  `HND_ASSERT(sched_in_flight_max, in_flight <= InFlightW'(MaxInFlight))
  `HND_ASSERT(sched_abort_after_turn, abort_o |-> turn_q)
  `HND_ASSERT(sched_swap_in_turn, swap_o |-> turn_active_q)
  `HND_ASSERT(sched_retire_busy, retire_valid_i |-> dec_active_q && in_flight != '0)
  `HND_ASSERT(
      sched_rec_order,
      rec_done |-> stat_o.rec.entry == rec_count_q[EntryW-1:0] && stat_o.rec.slot == dec_num_q && rec_count_q < dec_count_q)
  `HND_ASSERT(sched_rec_count,
              end_done |-> rec_count_q == dec_count_q && stat_o.rec.slot == dec_num_q)
  `HND_ASSERT(sched_end_all_retired, end_done |-> all_retired && in_flight == '0)
  `HND_ASSERT(sched_fifo_bound, fifo_count_q <= FifoCountW'(ClosedSlotDepth))
  `HND_ASSERT(sched_dispatch_normal, job_valid_o |-> !drop_q)
  `HND_ASSERT(sched_idle_empty, idle_o |-> (in_flight == '0) && !job_valid_o && !walking_o)
  `HND_ASSERT(sched_retire_not_screened, retire_valid_i |-> !retire_i.screened)
  `HND_ASSERT(sched_screen_retire_alone,
              screen_ret_valid[0] |-> !retire_valid_i && !drop_valid && !turn_start_o)
  `HND_ASSERT(
      sched_screen_retire_walked,
      screen_ret_valid[0] |-> dec_active_q && walk_started_q && !drop_q && pipe_idle && in_flight == '0)
  `HND_ASSERT(sched_screened_not_offered, job_valid_o |-> !screened_jobs[job_o.job])
  `HND_ASSERT(sched_screen_in_walk,
              screen_busy |-> dec_active_q && walk_started_q && !drop_q && !pass_started)
  `HND_ASSERT(sched_energy_read, screen_take |-> dec_active_q && walk_started_q && !turn_active_q)
  `HND_ASSERT(sched_energy_half_held, (screen_take || screen_busy) |-> !swap_o && !$past(swap_o))
  `HND_ASSERT(sched_screen_enabled, screen_take |-> dec_screen_q)
  `HND_ASSERT_KNOWN(sched_known_ctrl, {turn_start_o, swap_o, abort_o, job_valid_o, stat_valid_o,
                                       slot_stats_valid_o, evt_strobe_err_o, evt_slot_lost_o,
                                       evt_overrun_o, walking_o, in_flight_o})
  `HND_ASSERT_KNOWN(sched_known_energy_row, req_valid ? energy_row_o : '0)

`ifdef HND_FORMAL
  // Invariants over registered state, one expression each, for the proof
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (in_flight <= InFlightW'(MaxInFlight));
      assert (fifo_count_q <= FifoCountW'(ClosedSlotDepth));
      assert (!dec_active_q || rec_count_q <= dec_count_q);
      assert (!(turn_q && !turn_active_q));
      assert (dec_active_q || in_flight == '0);
      assert (!screen_busy || (dec_active_q && walk_started_q && !drop_q && !pass_started));
      assert (!ret_second_valid_q || (ret_valid_q && ret_q.screened));
      assert (!ret_valid_q || !ret_q.screened || (dec_active_q && in_flight == '0));
      assert (!job_valid_o || !screened_jobs[job_o.job]);
      assert (!(dec_active_q && walk_started_q && !drop_q && turn_active_q));
      assert (!screen_take || (dec_active_q && walk_started_q && !turn_active_q));
    end
  end
`endif

endmodule
