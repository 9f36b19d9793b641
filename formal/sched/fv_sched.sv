// Scheduler proof harness: job conservation, record order and count, screened retires,
// bounded completion
module fv_sched
  import hnd_pkg::*;
#(
    parameter  int unsigned NumEngines = 2,
    // Largest table count and number of sizes per entry the environment writes
    parameter  int unsigned MaxCount   = TableDepth,
    parameter  int unsigned MaxSizes   = NumSizes,
    // Fair environment: job retire, status ready, job ready and rate recovery drain
    parameter  int unsigned RetireWait = 4,
    parameter  int unsigned StatWait   = 2,
    parameter  int unsigned JobWait    = 2,
    parameter  int unsigned IdleWait   = 2,
    // Cycles from a slot reaching the head of the queue to its end token
    parameter  int unsigned SlotBound  = 64,
    localparam int unsigned QueueDepth = 8,
    localparam int unsigned QueueW     = $clog2(QueueDepth),
    localparam int unsigned FifoW      = $clog2(ClosedSlotDepth),
    localparam int unsigned WaitW      = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    slot_strobe_i,
    input logic                    enable_i,
    input bank_t                   bank_i,
    input logic  [CcesPerHalf-1:0] dec_valid_i,
    input logic                    rcv_idle_i,

    input logic                                screen_enable_i,
    input screen_file_t                        screen_thresh_i,
    input mstop_bounds_t                       mstop_bounds_i,
    input energy_row_t   [EnergyReadPorts-1:0] energy_i,
    input logic                                energy_pending_i,

    input logic job_ready_i,

    input logic    [NumEngines-1:0]           res_valid_i,
    input logic    [NumEngines-1:0][JobW-1:0] res_job_i,
    input logic                               retire_valid_i,
    input retire_t                            retire_i,

    input logic stat_ready_i
);

  logic                                              turn_start_o;
  logic                                              swap_o;
  logic                                              abort_o;
  logic                                              job_valid_o;
  job_t                                              job_o;
  logic                                              stat_valid_o;
  stat_req_t                                         stat_o;
  logic        [       SlotNumW-1:0]                 slot_count_o;
  logic                                              turn_active_o;
  logic                                              walking_o;
  logic                                              in_flight_o;
  logic                                              slot_stats_valid_o;
  slot_stats_t                                       slot_stats_o;
  logic                                              evt_strobe_err_o;
  logic                                              evt_slot_lost_o;
  logic                                              evt_overrun_o;
  logic        [EnergyReadPorts-1:0][EnergyRowW-1:0] energy_row_o;

  // The RNTIs only travel with a job, so the proof holds them at zero
  bank_t                                             bank;

  always_comb begin
    bank = bank_i;
`ifdef FORMAL
    for (int c = 0; c < NumCarriers; c++) begin
      bank.carrier[c].rnti       = '0;
      bank.carrier[c].rnti_valid = '0;
    end
`endif
  end

  hnd_sched #(
      .NumEngines(NumEngines)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slot_strobe_i     (slot_strobe_i),
      .enable_i          (enable_i),
      .bank_i            (bank),
      .turn_start_o      (turn_start_o),
      .swap_o            (swap_o),
      .abort_o           (abort_o),
      .dec_valid_i       (dec_valid_i),
      .rcv_idle_i        (rcv_idle_i),
      .screen_enable_i   (screen_enable_i),
      .screen_thresh_i   (screen_thresh_i),
      .mstop_bounds_i    (mstop_bounds_i),
      .energy_row_o      (energy_row_o),
      .energy_i          (energy_i),
      .energy_pending_i  (energy_pending_i),
      .job_valid_o       (job_valid_o),
      .job_ready_i       (job_ready_i),
      .job_o             (job_o),
      .res_valid_i       (res_valid_i),
      .res_job_i         (res_job_i),
      .retire_valid_i    (retire_valid_i),
      .retire_i          (retire_i),
      .stat_valid_o      (stat_valid_o),
      .stat_ready_i      (stat_ready_i),
      .stat_o            (stat_o),
      .slot_count_o      (slot_count_o),
      .turn_active_o     (turn_active_o),
      .walking_o         (walking_o),
      .in_flight_o       (in_flight_o),
      .slot_stats_valid_o(slot_stats_valid_o),
      .slot_stats_o      (slot_stats_o),
      .evt_strobe_err_o  (evt_strobe_err_o),
      .evt_slot_lost_o   (evt_slot_lost_o),
      .evt_overrun_o     (evt_overrun_o)
  );

  // Events at the ports, and the scheduler's own drops and screened retires as they enter
  // the retire register
  logic                           dispatch;
  logic                           drop;
  logic [     JobW-1:0]           drop_job;
  logic [PassLanes-1:0]           screen_ret;
  logic [PassLanes-1:0][JobW-1:0] screen_job;
  logic [  NumJobs-1:0]           screen_onehot;
  logic [  NumJobs-1:0]           verdicts;
  logic                           record;
  logic                           end_token;
  logic [       JobW:0]           allocated;

  assign dispatch = job_valid_o && job_ready_i;
  assign drop = u_dut.drop_taken;
  assign drop_job = u_dut.drop_job;
  assign screen_ret = u_dut.screen_ret_valid;
  assign screen_job = u_dut.screen_ret_job;
  assign verdicts = u_dut.u_jobs.screened_q;
  assign screen_onehot = (screen_ret[0] ? NumJobs'(1) << screen_job[0] : '0)
                         | (screen_ret[1] ? NumJobs'(1) << screen_job[1] : '0);
  assign record = stat_valid_o && stat_ready_i && stat_o.kind == StatRecord;
  assign end_token = stat_valid_o && stat_ready_i && stat_o.kind == StatSlotEnd;
  assign allocated = u_dut.u_jobs.alloc_q;

  // Job states of the decoding slot, cleared at its end token
  logic [NumJobs-1:0] dispatched_q;
  logic [NumJobs-1:0] retired_q;
  logic [NumJobs-1:0] offered_q;
  logic [NumJobs-1:0] dead_q;
  logic [NumJobs-1:0] offered_now;
  logic [NumJobs-1:0] engine_owned;

  always_comb begin
    offered_now = '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (res_valid_i[e]) begin
        offered_now[res_job_i[e]] = 1'b1;
      end
    end
  end

  assign engine_owned = dispatched_q & ~retired_q & ~dead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatched_q <= '0;
      retired_q    <= '0;
      offered_q    <= '0;
      dead_q       <= '0;
    end else if (end_token) begin
      dispatched_q <= '0;
      retired_q    <= '0;
      offered_q    <= '0;
      dead_q       <= '0;
    end else begin
      if (dispatch) begin
        dispatched_q[job_o.job] <= 1'b1;
      end
      retired_q <= retired_q | screen_onehot
          | (retire_valid_i ? NumJobs'(1) << retire_i.job : '0)
          | (drop ? NumJobs'(1) << drop_job : '0);
      offered_q <= offered_q | offered_now;
      // The engines drop at the abort every job that has offered no result
      if (abort_o) begin
        dead_q <= dead_q | (engine_owned & ~offered_q & ~offered_now);
      end
    end
  end

  // Swap of the previous cycle. An energy row comes back a cycle after its address, from
  // the half that was decoding then, so a screen take right after a swap would get a row
  // of the slot before.
  logic swap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_q <= 1'b0;
    end else begin
      swap_q <= swap_o;
    end
  end

  // Waiting slots as the ports report them: pushed one cycle after a turn unless lost
  logic [ QueueDepth-1:0][   SlotNumW-1:0] queue_num_q;
  logic [ QueueDepth-1:0][TableCountW-1:0] queue_count_q;
  logic [     QueueW-1:0]                  queue_rd_q;
  logic [     QueueW-1:0]                  queue_wr_q;
  logic [       QueueW:0]                  queue_fill_q;
  logic                                    turn_q;
  logic                                    push;
  logic [TableCountW-1:0]                  bank_count;
  logic [   SlotNumW-1:0]                  head_num;
  logic [TableCountW-1:0]                  head_count;
  logic [TableCountW-1:0]                  entry_q;
  logic [      WaitW-1:0]                  head_age_q;

  assign push = turn_q && !evt_slot_lost_o;
  assign bank_count = (bank_i.count > TableCountW'(TableDepth)) ? TableCountW'(TableDepth)
                                                                : bank_i.count;
  assign head_num = queue_num_q[queue_rd_q];
  assign head_count = queue_count_q[queue_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q       <= 1'b0;
      queue_rd_q   <= '0;
      queue_wr_q   <= '0;
      queue_fill_q <= '0;
      entry_q      <= '0;
      head_age_q   <= '0;
    end else begin
      turn_q <= turn_start_o;
      if (push) begin
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (end_token) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      queue_fill_q <= queue_fill_q + (QueueW + 1)'(push) - (QueueW + 1)'(end_token);
      if (end_token) begin
        entry_q <= '0;
      end else if (record) begin
        entry_q <= entry_q + 1'b1;
      end
      if (end_token || queue_fill_q == '0) begin
        head_age_q <= '0;
      end else if (head_age_q != '1) begin
        head_age_q <= head_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_num_q[queue_wr_q]   <= slot_count_o;
      queue_count_q[queue_wr_q] <= bank_count;
    end
  end

  // Properties
  function automatic logic in_flight_bound();
    return $countones(dispatched_q & ~retired_q) <= MaxInFlight;
  endfunction

  function automatic logic record_ok();
    return !record || (queue_fill_q != '0 && stat_o.rec.slot == head_num
        && TableCountW'(stat_o.rec.entry) == entry_q && entry_q < head_count);
  endfunction

  function automatic logic end_ok();
    return !end_token || (queue_fill_q != '0 && stat_o.rec.slot == head_num
        && entry_q == head_count);
  endfunction

  function automatic logic all_retired();
    logic ok;
    ok = (dispatched_q & ~retired_q) == '0;
    for (int j = 0; j < NumJobs; j++) begin
      ok = ok && (JobW'(j) >= allocated || retired_q[j]);
    end
    return ok;
  endfunction

  // Environment: results and retires only of jobs the engines still hold, and the result
  // writer never retires a job as screened
  function automatic logic engine_contract();
    logic ok;
    ok = !retire_valid_i
        || (engine_owned[retire_i.job] && offered_q[retire_i.job] && !retire_i.screened);
    for (int e = 0; e < NumEngines; e++) begin
      ok = ok && (!res_valid_i[e] || engine_owned[res_job_i[e]]);
    end
    return ok;
  endfunction

  // A screened retire takes a job the screen marked, that was never dispatched nor retired,
  // only once the walk has linked every entry of the slot, and never in a strobe cycle
  function automatic logic screen_retire_ok();
    logic ok;
    ok = screen_ret[0] || !screen_ret[1];
    for (int l = 0; l < PassLanes; l++) begin
      ok = ok && (!screen_ret[l] || (!retired_q[screen_job[l]] && !dispatched_q[screen_job[l]]
                                     && verdicts[screen_job[l]]
                                     && (JobW + 1)'(screen_job[l]) < allocated
                                     && u_dut.u_rob.walked_q == u_dut.dec_count_q
                                     && !retire_valid_i && !drop && !turn_start_o));
    end
    return ok && (!(screen_ret[0] && screen_ret[1]) || screen_job[0] != screen_job[1]);
  endfunction

  // Fair environment. The swap waits for the rate recovery drain and the last energy write,
  // and IdleWait bounds both together.
  logic                          swap_ready;
  logic [NumJobs-1:0][WaitW-1:0] job_age_q;
  logic [  WaitW-1:0]            stat_wait_q;
  logic [  WaitW-1:0]            job_wait_q;
  logic [  WaitW-1:0]            idle_wait_q;

  assign swap_ready = rcv_idle_i && !energy_pending_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_age_q   <= '0;
      stat_wait_q <= '0;
      job_wait_q  <= '0;
      idle_wait_q <= '0;
    end else begin
      for (int j = 0; j < NumJobs; j++) begin
        if (!engine_owned[j]) begin
          job_age_q[j] <= '0;
        end else if (job_age_q[j] != '1) begin
          job_age_q[j] <= job_age_q[j] + 1'b1;
        end
      end
      stat_wait_q <= (stat_valid_o && !stat_ready_i) ? stat_wait_q + 1'b1 : '0;
      job_wait_q  <= (job_valid_o && !job_ready_i) ? job_wait_q + 1'b1 : '0;
      idle_wait_q <= (turn_active_o && !swap_ready) ? idle_wait_q + 1'b1 : '0;
    end
  end

  function automatic logic fair();
    logic ok;
    ok = (stat_wait_q < StatWait || stat_ready_i) && (job_wait_q < JobWait || job_ready_i)
        && (idle_wait_q < IdleWait || swap_ready) && bank_i.count <= TableCountW'(MaxCount);
    for (int j = 0; j < NumJobs; j++) begin
      ok = ok && job_age_q[j] <= RetireWait;
    end
    for (int e = 0; e < MaxCount; e++) begin
      ok = ok && $countones(bank_i.entry[e].size_mask) <= MaxSizes;
    end
    return ok;
  endfunction

  // Under the fair environment every slot, and every entry on its way through the walk, is
  // within the sizes that the environment writes
  function automatic logic fair_state();
    logic ok;
    ok = u_dut.dec_count_q <= TableCountW'(MaxCount) &&
        (!u_dut.u_walk.s1_valid_q || $countones(u_dut.u_walk.s1_entry_q.size_mask) <= MaxSizes) &&
        (!u_dut.u_walk.s2_valid_q || $countones(u_dut.u_walk.s2_entry_q.size_mask) <= MaxSizes) &&
        (!u_dut.u_walk.s3_valid_q || $countones(u_dut.u_walk.s3_entry_q.size_mask) <= MaxSizes) &&
        (!u_dut.u_walk.r_valid_q || $countones(u_dut.u_walk.r_rem_q) <= MaxSizes);
    for (int i = 0; i < ClosedSlotDepth; i++) begin
      if (i < int'(u_dut.fifo_count_q)) begin
        ok = ok && u_dut.fifo_q[FifoW'(u_dut.fifo_rd_q+i)].count <= TableCountW'(MaxCount);
      end
    end
    return ok;
  endfunction

  // The invariants take long to elaborate at full size, so a proof reads them only when it uses
  // them
`ifndef FORMAL
  `define FV_SCHED_INVARIANTS
`elsif FV_INVARIANTS
  `define FV_SCHED_INVARIANTS
`elsif FV_ASSUME_INVARIANTS
  `define FV_SCHED_INVARIANTS
`endif

`ifdef FV_SCHED_INVARIANTS
  // Strengthening invariants that tie the harness to the scheduler state, so that
  // k-induction closes. They are written for any table size.
  logic                   dec_active;
  logic                   drop_mode;
  logic                   walk_idle;
  logic                   walk_done;
  logic [    NumJobs-1:0] ret_onehot;
  logic [    NumJobs-1:0] retired_now;
  logic [    NumJobs-1:0] used_jobs;
  logic [    NumJobs-1:0] listed;
  logic                   lists_ok;
  logic [    NumJobs-1:0] sel_onehot;
  logic [    NumJobs-1:0] out_onehot;
  logic [    NumJobs-1:0] covered;
  logic [TableCountW-1:0] stages_ahead;
  logic [TableCountW-1:0] fetch_idx;
  logic [TableCountW-1:0] walked;
  logic [TableCountW-1:0] rob_head;
  logic [TableCountW-1:0] boundary;
  logic [TableCountW-1:0] rec_pending;
  logic [         JobW:0] pass_idx;
  logic [         JobW:0] passed;

  assign dec_active = u_dut.dec_active_q;
  assign drop_mode = u_dut.drop_q;
  assign walk_idle = u_dut.pipe_idle;
  assign walk_done = u_dut.walk_started_q && walk_idle;
  assign ret_onehot = (u_dut.ret_valid_q ? NumJobs'(1) << u_dut.ret_q.job : '0)
                      | (u_dut.ret_second_valid_q ? NumJobs'(1) << u_dut.ret_second_job_q : '0);
  assign retired_now = u_dut.u_jobs.retired_q | ret_onehot;
  assign sel_onehot = u_dut.u_jobs.sel_valid_q ? NumJobs'(1) << u_dut.u_jobs.sel_job_q : '0;
  assign out_onehot = u_dut.u_jobs.out_valid_q ? NumJobs'(1) << u_dut.u_jobs.job_q.job : '0;
  assign fetch_idx = u_dut.u_walk.fetch_idx_q;
  assign walked = u_dut.u_rob.walked_q;
  assign rob_head = u_dut.u_rob.head_q;
  assign boundary = u_dut.boundary;
  assign rec_pending = TableCountW'(u_dut.u_rob.stat_valid_q
                                    && u_dut.u_rob.stat_q.kind == StatRecord);
  assign pass_idx = u_dut.u_jobs.pass_idx_q;
  assign passed      = pass_idx - (JobW + 1)'(u_dut.u_jobs.b_valid_q[0])
                       - (JobW + 1)'(u_dut.u_jobs.b_valid_q[1]);
  assign stages_ahead = TableCountW'(u_dut.u_walk.s1_valid_q)
                        + TableCountW'(u_dut.u_walk.s2_valid_q)
                        + TableCountW'(u_dut.u_walk.s3_valid_q)
                        + TableCountW'(u_dut.u_walk.r_valid_q)
                        + TableCountW'(u_dut.u_jobs.j_valid_q && u_dut.u_jobs.j_last_q)
                        + TableCountW'(u_dut.u_jobs.l_valid_q && u_dut.u_jobs.l_last_q);

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      used_jobs[j] = (JobW + 1)'(j) < u_dut.u_jobs.alloc_q;
    end
  end

  // Bucket lists followed from their heads
  always_comb begin
    logic [JobW-1:0] job;
    logic            done;
    listed   = '0;
    lists_ok = 1'b1;
    for (int b = 0; b < NumPrios * NumAls; b++) begin
      if (u_dut.u_jobs.nonempty_q[b]) begin
        job  = u_dut.u_jobs.head_q[b];
        done = 1'b0;
        for (int s = 0; s < NumJobs; s++) begin
          if (!done) begin
            if (listed[job]) begin
              lists_ok = 1'b0;
            end
            listed[job] = 1'b1;
            if (job == u_dut.u_jobs.tail_q[b]) begin
              done = 1'b1;
            end else begin
              job = u_dut.u_jobs.next_q[job];
            end
          end
        end
        if (!done) begin
          lists_ok = 1'b0;
        end
      end
    end
  end

  // Jobs that still have a pending table position or a link on its way
  always_comb begin
    covered = '0;
    for (int e = 0; e < TableDepth; e++) begin
      for (int p = 0; p < NumSizes; p++) begin
        if (u_dut.u_rob.pending_q[e][p]) begin
          covered[u_dut.u_rob.job_q[e][p]] = 1'b1;
        end
      end
    end
    if (u_dut.u_jobs.l_valid_q && u_dut.u_jobs.l_job_q) begin
      covered[u_dut.u_jobs.link_idx_o] = 1'b1;
    end
  end

  function automatic logic idle_clear();
    return dec_active || (!u_dut.u_rob.stat_valid_q && !u_dut.ret_valid_q
        && u_dut.u_rob.pending_q == '0 && !u_dut.u_jobs.sel_valid_q && !u_dut.u_jobs.out_valid_q
        && walk_idle
        && dispatched_q == '0 && retired_q == '0 && offered_q == '0 && dead_q == '0
        && entry_q == '0);
  endfunction

  // A slot that has just reached the head is either waiting in the queue or freshly popped
  function automatic logic head_fresh();
    return head_age_q != '0 || queue_fill_q == '0 || (!dec_active && u_dut.fifo_count_q != '0)
        || (!u_dut.walk_started_q && walk_idle && u_dut.u_jobs.alloc_q == '0 && rob_head == '0
            && walked == '0 && !u_dut.u_rob.stat_valid_q && !u_dut.u_rob.end_loaded_q
            && pass_idx == '0 && !u_dut.u_jobs.pass_done_q && u_dut.u_jobs.nonempty_q == '0
            && u_dut.u_jobs.scan_idx_q == '0);
  endfunction


  function automatic logic queue_matches();
    logic ok;
    ok = queue_fill_q == (QueueW + 1)'(u_dut.fifo_count_q) + (QueueW + 1)'(dec_active)
        && queue_wr_q == QueueW'(queue_rd_q + queue_fill_q)
        && u_dut.fifo_wr_q == FifoW'(u_dut.fifo_rd_q + u_dut.fifo_count_q)
        && u_dut.dec_count_q <= TableCountW'(TableDepth)
        && (!dec_active || (head_num == u_dut.dec_num_q && head_count == u_dut.dec_count_q));
    for (int i = 0; i < ClosedSlotDepth; i++) begin
      if (i < int'(u_dut.fifo_count_q)) begin
        ok = ok && u_dut.fifo_q[FifoW'(u_dut.fifo_rd_q + i)].num
                       == queue_num_q[QueueW'(queue_rd_q + QueueW'(dec_active) + QueueW'(i))]
            && u_dut.fifo_q[FifoW'(u_dut.fifo_rd_q + i)].count <= TableCountW'(TableDepth)
            && u_dut.fifo_q[FifoW'(u_dut.fifo_rd_q + i)].count
                       == queue_count_q[QueueW'(queue_rd_q + QueueW'(dec_active) + QueueW'(i))];
      end
    end
    return ok;
  endfunction

  function automatic logic jobs_match();
    return !dec_active || (dispatched_q == u_dut.u_jobs.dispatched_q && retired_q == retired_now
        && offered_q == u_dut.u_jobs.committed_q && (dead_q & ~dispatched_q) == '0
        && (drop_mode || (retired_q & ~dispatched_q & ~verdicts) == '0));
  endfunction

  function automatic logic abort_covers();
    return !dec_active || !drop_mode || abort_o
        || (dispatched_q & ~retired_q & ~offered_q & ~dead_q) == '0;
  endfunction

  function automatic logic table_consistent();
    logic ok;
    ok = u_dut.u_jobs.alloc_q <= (JobW + 1)'(NumJobs) && u_dut.u_jobs.used_q == used_jobs
        && (!u_dut.ret_valid_q || (used_jobs[u_dut.ret_q.job]
                                   && !u_dut.u_jobs.retired_q[u_dut.ret_q.job]))
        && u_dut.u_jobs.scan_idx_q <= u_dut.u_jobs.alloc_q
        && (!u_dut.ret_second_valid_q
            || (u_dut.ret_valid_q && u_dut.ret_q.screened && used_jobs[u_dut.ret_second_job_q]
                && !u_dut.u_jobs.retired_q[u_dut.ret_second_job_q]
                && u_dut.ret_second_job_q != u_dut.ret_q.job))
        && (verdicts & ~used_jobs) == '0;
    for (int j = 0; j < NumJobs; j++) begin
      for (int k = j + 1; k < NumJobs; k++) begin
        ok = ok && (!used_jobs[k] || u_dut.u_jobs.key_q[j] != u_dut.u_jobs.key_q[k]);
      end
    end
    return ok;
  endfunction

  function automatic logic dispatch_consistent();
    logic [NumJobs-1:0] taken;
    taken = u_dut.u_jobs.dispatched_q;
    return lists_ok && (listed & (taken | sel_onehot | out_onehot)) == '0
        && ((listed | taken | sel_onehot | out_onehot) & verdicts) == '0
        && (!u_dut.u_jobs.out_valid_q || 32'(u_dut.u_jobs.in_flight_q) < MaxInFlight)
        && (sel_onehot & (taken | out_onehot)) == '0 && (out_onehot & taken) == '0
        && ((listed | taken | sel_onehot | out_onehot) & ~used_jobs) == '0
        && pass_idx <= u_dut.u_jobs.alloc_q
        && (!u_dut.u_jobs.b_valid_q[0]
            || u_dut.u_jobs.b_job_q[0] == JobW'(passed))
        && (!u_dut.u_jobs.b_valid_q[1]
            || (u_dut.u_jobs.b_valid_q[0] && u_dut.u_jobs.b_job_q[1] == JobW'(pass_idx - 1'b1)))
        && (!u_dut.u_jobs.pass_done_q
            || (u_dut.u_jobs.b_valid_q == '0 && pass_idx == u_dut.u_jobs.alloc_q));
  endfunction

  function automatic logic passed_in_order();
    logic ok;
    ok = 1'b1;
    for (int j = 0; j < NumJobs; j++) begin
      ok = ok && (!(listed[j] || u_dut.u_jobs.dispatched_q[j] || sel_onehot[j] || out_onehot[j])
                  || (JobW + 1)'(j) < passed);
    end
    return ok;
  endfunction

  // Jobs in the screen pipeline were allocated in this walk, the newest last
  function automatic logic screen_consistent();
    return (!u_dut.u_screen.s1_valid_q
            || ((JobW + 1)'(u_dut.u_screen.s1_job_q) < u_dut.u_jobs.alloc_q && !drop_mode))
        && (!u_dut.u_screen.s2_valid_q
            || ((JobW + 1)'(u_dut.u_screen.s2_job_q) < u_dut.u_jobs.alloc_q && !drop_mode))
        && (!u_dut.u_screen.s1_valid_q || !u_dut.u_screen.s2_valid_q
            || u_dut.u_screen.s2_job_q != u_dut.u_screen.s1_job_q)
        && pass_consistent();
  endfunction

  // The bucket pass runs after a complete walk and before any dispatch. Only jobs it has
  // passed can be retired without a dispatch, and its lanes carry the verdicts of their jobs.
  function automatic logic pass_consistent();
    logic ok;
    ok = !dec_active || drop_mode || !walk_done
        || (walked == u_dut.dec_count_q && fetch_idx == u_dut.dec_count_q);
    ok = ok && (!dec_active || drop_mode || !u_dut.walk_started_q || u_dut.u_walk.fetching_q
                || fetch_idx == u_dut.dec_count_q);
    ok = ok && (u_dut.u_jobs.pass_done_q
                || (u_dut.u_jobs.dispatched_q == '0 && !u_dut.u_jobs.sel_valid_q
                    && !u_dut.u_jobs.out_valid_q && u_dut.u_jobs.in_flight_q == '0));
    ok = ok && (u_dut.u_jobs.b_valid_q == '0 || (!drop_mode && walk_done));
    for (int l = 0; l < PassLanes; l++) begin
      ok = ok && (!u_dut.u_jobs.b_valid_q[l]
                  || u_dut.u_jobs.b_screened_q[l] == verdicts[u_dut.u_jobs.b_job_q[l]]);
    end
    for (int j = 0; j < NumJobs; j++) begin
      ok = ok && (drop_mode || !retired_q[j] || dispatched_q[j] || (JobW + 1)'(j) < passed);
    end
    return ok;
  endfunction

  function automatic logic walk_before_dispatch();
    return (pass_idx == '0 && !u_dut.u_jobs.pass_done_q && u_dut.u_jobs.b_valid_q == '0
            && u_dut.u_jobs.nonempty_q == '0 && !u_dut.u_jobs.sel_valid_q
            && !u_dut.u_jobs.out_valid_q && u_dut.u_jobs.dispatched_q == '0
            && u_dut.u_jobs.retired_q == '0 && !u_dut.ret_valid_q)
        || walk_done || !dec_active;
  endfunction

  function automatic logic walk_consistent();
    return (u_dut.walk_started_q || walk_idle) && (!dec_active || walk_idle || u_dut.walk_started_q)
        && (!drop_mode || !dec_active || (!u_dut.u_jobs.sel_valid_q && !u_dut.u_jobs.out_valid_q))
        && (!u_dut.u_walk.fetching_q || fetch_idx < u_dut.dec_count_q)
        && (!dec_active || !u_dut.walk_started_q || fetch_idx <= u_dut.dec_count_q)
        && (!dec_active || !u_dut.walk_started_q || walk_idle
            || walked + stages_ahead == fetch_idx)
        && (!u_dut.u_walk.s1_valid_q || TableCountW'(u_dut.u_walk.s1_idx_q) == fetch_idx - 1'b1)
        && (!u_dut.u_walk.s2_valid_q || TableCountW'(u_dut.u_walk.s2_idx_q)
            == fetch_idx - 1'b1 - TableCountW'(u_dut.u_walk.s1_valid_q))
        && (!u_dut.u_walk.s3_valid_q || TableCountW'(u_dut.u_walk.s3_idx_q)
            == fetch_idx - 1'b1 - TableCountW'(u_dut.u_walk.s1_valid_q)
               - TableCountW'(u_dut.u_walk.s2_valid_q))
        && (!u_dut.u_walk.r_valid_q || TableCountW'(u_dut.u_walk.r_idx_q)
            == fetch_idx - 1'b1 - TableCountW'(u_dut.u_walk.s1_valid_q)
               - TableCountW'(u_dut.u_walk.s2_valid_q) - TableCountW'(u_dut.u_walk.s3_valid_q))
        && (!u_dut.u_walk.r_valid_q || !u_dut.u_walk.r_job || u_dut.u_walk.r_rem_q != '0)
        && (!u_dut.u_walk.s2_valid_q || u_dut.u_walk.s2_reason_q != '0
            || u_dut.u_walk.s2_entry_q.size_mask != '0 || u_dut.u_walk.s2_entry_q.kind == KindPbch)
        && (!u_dut.u_walk.s3_valid_q || u_dut.u_walk.s3_reason_q != '0
            || u_dut.u_walk.s3_entry_q.size_mask != '0 || u_dut.u_walk.s3_entry_q.kind == KindPbch)
        && (!u_dut.u_jobs.l_valid_q || TableCountW'(u_dut.u_jobs.l_entry_q) == walked)
        && (!u_dut.u_jobs.l_valid_q || u_dut.u_jobs.l_last_q
            || (u_dut.u_jobs.j_valid_q && u_dut.u_jobs.j_entry_q == u_dut.u_jobs.l_entry_q))
        && (!u_dut.u_jobs.j_valid_q || u_dut.u_jobs.j_last_q
            || (u_dut.u_walk.r_valid_q && u_dut.u_walk.r_idx_q == u_dut.u_jobs.j_entry_q))
        && (!u_dut.u_jobs.l_valid_q
            || ((u_dut.u_jobs.l_hit_q & (u_dut.u_jobs.l_hit_q - 1'b1)) == '0
                && (u_dut.u_jobs.l_hit_q & ~used_jobs) == '0
                && u_dut.u_jobs.l_any_hit_q == (u_dut.u_jobs.l_hit_q != '0)
                && (!u_dut.u_jobs.l_full_q || !u_dut.u_jobs.l_job_q)
                && (!u_dut.u_jobs.l_job_q || u_dut.u_jobs.l_any_hit_q
                    || (JobW + 1)'(u_dut.u_jobs.l_alloc_q) == u_dut.u_jobs.alloc_q - 1'b1)))
        && (!u_dut.u_jobs.j_valid_q || TableCountW'(u_dut.u_jobs.j_entry_q)
            == walked + TableCountW'(u_dut.u_jobs.l_valid_q && u_dut.u_jobs.l_last_q));
  endfunction

  // Positions are linked in increasing order, so the entry being linked has pending bits
  // only below the next position to link
  function automatic logic positions_in_order();
    logic ok;
    logic [2:0] next_pos;
    next_pos = 3'(NumSizes);
    if (u_dut.u_walk.r_valid_q && TableCountW'(u_dut.u_walk.r_idx_q) == walked) begin
      next_pos = 3'(u_dut.u_walk.r_pos);
    end
    if (u_dut.u_jobs.j_valid_q && TableCountW'(u_dut.u_jobs.j_entry_q) == walked) begin
      next_pos = 3'(u_dut.u_jobs.j_pos_q);
    end
    if (u_dut.u_jobs.l_valid_q) begin
      next_pos = 3'(u_dut.u_jobs.l_pos_q);
    end
    ok = 1'b1;
    for (int p = 0; p < NumSizes; p++) begin
      if (walked < TableCountW'(TableDepth)) begin
        ok = ok && (!u_dut.u_rob.pending_q[walked[EntryW-1:0]][p] || 3'(p) < next_pos);
      end
    end
    ok = ok && (!u_dut.u_jobs.l_valid_q || !u_dut.u_jobs.j_valid_q || u_dut.u_jobs.l_last_q
                || u_dut.u_jobs.j_pos_q > u_dut.u_jobs.l_pos_q)
        && (!u_dut.u_jobs.j_valid_q || !u_dut.u_walk.r_valid_q || u_dut.u_jobs.j_last_q
            || (u_dut.u_walk.r_rem_q & ((NumSizes'(1) << u_dut.u_jobs.j_pos_q) << 1) - 1'b1) == '0);
    return ok;
  endfunction

  function automatic logic rob_consistent();
    logic ok;
    ok = !dec_active || (rob_head <= u_dut.dec_count_q && walked <= boundary
                         && boundary <= u_dut.dec_count_q
                         && (rob_head <= walked || (drop_mode && walked == boundary))
                         && u_dut.rec_count_q == entry_q
                         && entry_q == rob_head - rec_pending
                         && (!u_dut.u_rob.end_loaded_q
                             || (rob_head == u_dut.dec_count_q && u_dut.u_rob.stat_valid_q
                                 && u_dut.u_rob.stat_q.kind == StatSlotEnd))
                         && (!u_dut.u_rob.stat_valid_q
                             || (u_dut.u_rob.stat_q.rec.slot == u_dut.dec_num_q
                                 && (u_dut.u_rob.stat_q.kind == StatSlotEnd
                                     ? u_dut.u_rob.end_loaded_q
                                     : (rob_head != '0 && !u_dut.u_rob.end_loaded_q
                                        && TableCountW'(u_dut.u_rob.stat_q.rec.entry)
                                           == rob_head - 1'b1)))));
    for (int e = 0; e < TableDepth; e++) begin
      for (int p = 0; p < NumSizes; p++) begin
        ok = ok && (!u_dut.u_rob.pending_q[e][p]
                    || (TableCountW'(e) >= rob_head
                        && (TableCountW'(e) < walked
                            || (TableCountW'(e) == walked && u_dut.u_jobs.l_valid_q))
                        && TableCountW'(e) < u_dut.dec_count_q
                        && used_jobs[u_dut.u_rob.job_q[e][p]]
                        && !u_dut.u_jobs.retired_q[u_dut.u_rob.job_q[e][p]]));
      end
    end
    return ok && (!dec_active || (used_jobs & ~retired_q & ~covered) == '0);
  endfunction
`endif

`ifdef FORMAL
  // Reset in the first cycle only. A later reset returns every control register to its reset
  // value, and the registers without reset keep values that the first cycle allows already, so
  // it reaches no new state and only slows the solver down.
  logic init_done_q = 1'b0;
  screen_file_t thresh_q;
  mstop_bounds_t bounds_q;

  // The thresholds and class bounds are static, any value
  always_ff @(posedge clk_i) begin
    init_done_q <= 1'b1;
    thresh_q    <= screen_thresh_i;
    bounds_q    <= mstop_bounds_i;
  end

  always_comb begin
    if (!init_done_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (init_done_q) begin
      assume (screen_thresh_i == thresh_q && mstop_bounds_i == bounds_q);
    end
    if (rst_ni) begin
      assume (engine_contract());
`ifdef FV_FAIR
      assume (fair());
`endif
    end
  end

  // The invariants are proved by the safety tasks. The completion task takes them as
  // assumptions at the same sizes, which only removes unreachable states, because its fair
  // environment allows a subset of the behaviour of the safety tasks.
`ifdef FV_INVARIANTS
  always_comb begin
    if (rst_ni) begin
      assert (idle_clear());
      assert (queue_matches());
      assert (jobs_match());
      assert (abort_covers());
      assert (table_consistent());
      assert (dispatch_consistent());
      assert (passed_in_order());
      assert (walk_before_dispatch());
      assert (walk_consistent());
      assert (positions_in_order());
      assert (rob_consistent());
      assert (head_fresh());
      assert (screen_consistent());
    end
  end
`elsif FV_ASSUME_INVARIANTS
  always_comb begin
    if (rst_ni) begin
      assume (idle_clear());
      assume (queue_matches());
      assume (jobs_match());
      assume (abort_covers());
      assume (table_consistent());
      assume (dispatch_consistent());
      assume (passed_in_order());
      assume (walk_before_dispatch());
      assume (walk_consistent());
      assume (positions_in_order());
      assume (rob_consistent());
      assume (head_fresh());
      assume (screen_consistent());
    end
  end
`endif

`ifdef FV_FAIR
  always_comb begin
    if (rst_ni) begin
      assert (fair_state());
    end
  end
`endif

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Conservation
      assert (!dispatch || (!dispatched_q[job_o.job] && !retired_q[job_o.job]));
      assert (!drop || (!retired_q[drop_job] && !offered_q[drop_job] && !offered_now[drop_job]
                        && (JobW + 1)'(drop_job) < allocated));
      assert (!drop || !dispatched_q[drop_job] || dead_q[drop_job] || abort_o);
      assert (in_flight_bound());
      assert (!end_token || all_retired());

      // Screened jobs retire once, in the bucket pass, and are never offered
      assert (screen_retire_ok());
      assert (!job_valid_o || !verdicts[job_o.job]);

      // The screen takes no energy row read across a swap
      assert (!(u_dut.screen_take && swap_q));

      // Records in table order, then one end token per slot
      assert (record_ok());
      assert (end_ok());
      assert (queue_fill_q <= (QueueW + 1)'(ClosedSlotDepth + 1));
      assert (!(turn_q && evt_slot_lost_o) || (queue_fill_q == (QueueW + 1)'(ClosedSlotDepth + 1)
                                               && !end_token));
`ifdef FV_FAIR
      // Completion
      assert (head_age_q <= SlotBound);
`endif
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (end_token && stat_o.rec.slot == SlotNumW'(1) && entry_q != '0);
      cover (drop && dispatched_q[drop_job]);
      cover (end_token && dispatched_q != '0);
      cover (screen_ret == 2'b11);
      cover (turn_start_o && (u_dut.u_jobs.b_valid_q & u_dut.u_jobs.b_screened_q) != '0);
      cover (end_token && (retired_q & verdicts) != '0 && dispatched_q != '0);
    end
  end
`else
  // Simulation: the properties that the scheduler does not assert itself
  p_drop_not_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop |-> !retired_q[drop_job] && !offered_q[drop_job] && !offered_now[drop_job])
  else $error("scheduler dropped job %0d that was retired or offered", drop_job);

  p_drop_dead_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop |-> !dispatched_q[drop_job] || dead_q[drop_job] || abort_o)
  else $error("scheduler dropped job %0d that an engine still holds", drop_job);

  p_screen_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) screen_retire_ok())
  else $error("screened retire of job %0d out of place", screen_job[0]);

  p_screen_row_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(u_dut.screen_take && swap_q))
  else $error("screen took job %0d with an energy row read in a swap cycle", u_dut.alloc_job);

  p_screened_not_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_o |-> !verdicts[job_o.job])
  else $error("screened job %0d offered", job_o.job);

  p_record_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_ok())
  else $error("status record out of order: slot %0d entry %0d", stat_o.rec.slot, stat_o.rec.entry);

  p_end_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_ok())
  else $error("end token of slot %0d after %0d records", stat_o.rec.slot, entry_q);

  p_end_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_token |-> all_retired())
  else $error("end token with jobs not retired");

  p_slot_lost_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (turn_q && evt_slot_lost_o) |-> queue_fill_q == (QueueW + 1)'(ClosedSlotDepth + 1))
  else $error("slot lost with room in the queue");

  // Strengthening invariants of the unbounded proof
  p_idle_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_clear())
  else $error("scheduler state left over with no decoding slot");

  p_queue_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_matches())
  else $error("waiting slots differ from the slots pushed at the ports");

  p_jobs_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jobs_match())
  else $error("job table state differs from the jobs seen at the ports");

  p_abort_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_covers())
  else $error("job held by an engine in drop mode without an abort");

  p_table_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_consistent())
  else $error("job table allocation or keys inconsistent");

  p_dispatch_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_consistent())
  else $error("bucket lists, select and output registers share a job");

  p_passed_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) passed_in_order())
  else $error("job in a bucket list before the pass reached it");

  p_walk_before_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_before_dispatch())
  else $error("bucket pass or dispatch before the walk ended");

  p_walk_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_consistent())
  else $error("walk stages out of order");

  p_positions_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) positions_in_order())
  else $error("size positions linked out of order");

  p_rob_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_consistent())
  else $error("status reorder buffer inconsistent with the jobs and records");

  p_screen_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) screen_consistent())
  else $error("screen pipeline holds a job that is not new in this walk");

  p_head_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_fresh())
  else $error("slot at the head of the queue did not start fresh");

  // Completion, checked only while the environment has been fair since the slot reached the
  // head (and the slot sizes since reset), because the testbench is free to stall longer. The
  // slot's own count was taken when it was pushed, so the window also needs a slot committed
  // within MaxCount entries, as every slot is under the fair environment of the proof.
  logic fair_window_q;
  logic fair_window;
  logic fair_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fair_run_q <= 1'b1;
    end else if (!fair() || !engine_contract()) begin
      fair_run_q <= 1'b0;
    end
  end

  p_fair_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fair_run_q |-> fair_state())
  else $error("slot or walk entry larger than the fair environment writes");

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fair_window_q <= 1'b1;
    end else if (end_token || queue_fill_q == '0) begin
      fair_window_q <= 1'b1;
    end else if (!fair() || !engine_contract()) begin
      fair_window_q <= 1'b0;
    end
  end

  assign fair_window = fair_window_q && queue_fill_q != '0 && head_count <= TableCountW'(MaxCount);

  p_slot_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fair_window |-> head_age_q <= SlotBound)
  else $error("end token of slot %0d later than %0d cycles", head_num, SlotBound);

  c_slot_bound :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fair_window && end_token);
`endif

endmodule

`undef FV_SCHED_INVARIANTS
