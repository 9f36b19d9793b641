// Scheduler proof harness: job conservation, record order and count, bounded completion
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
    localparam int unsigned WaitW      = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    slot_strobe_i,
    input logic                    enable_i,
    input bank_t                   bank_i,
    input logic  [CcesPerHalf-1:0] dec_valid_i,
    input logic                    rcv_idle_i,

    input logic job_ready_i,

    input logic    [NumEngines-1:0]           res_valid_i,
    input logic    [NumEngines-1:0][JobW-1:0] res_job_i,
    input logic                               retire_valid_i,
    input retire_t                            retire_i,

    input logic stat_ready_i
);

  logic                       turn_start_o;
  logic                       swap_o;
  logic                       abort_o;
  logic                       job_valid_o;
  job_t                       job_o;
  logic                       stat_valid_o;
  stat_req_t                  stat_o;
  logic        [SlotNumW-1:0] slot_count_o;
  logic                       turn_active_o;
  logic                       walking_o;
  logic                       in_flight_o;
  logic                       slot_stats_valid_o;
  slot_stats_t                slot_stats_o;
  logic                       evt_strobe_err_o;
  logic                       evt_slot_lost_o;
  logic                       evt_overrun_o;

  // The RNTIs only travel with a job, so the proof holds them at zero
  bank_t                      bank;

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

  // Events at the ports, and the scheduler's own drop as it enters the retire register
  logic            dispatch;
  logic            drop;
  logic [JobW-1:0] drop_job;
  logic            record;
  logic            end_token;
  logic [  JobW:0] allocated;

  assign dispatch  = job_valid_o && job_ready_i;
  assign drop      = u_dut.drop_taken;
  assign drop_job  = u_dut.drop_job;
  assign record    = stat_valid_o && stat_ready_i && stat_o.kind == StatRecord;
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
      if (retire_valid_i) begin
        retired_q[retire_i.job] <= 1'b1;
      end else if (drop) begin
        retired_q[drop_job] <= 1'b1;
      end
      offered_q <= offered_q | offered_now;
      // The engines drop at the abort every job that has offered no result
      if (abort_o) begin
        dead_q <= dead_q | (engine_owned & ~offered_q & ~offered_now);
      end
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

  // Environment: results and retires only of jobs the engines still hold
  function automatic logic engine_contract();
    logic ok;
    ok = !retire_valid_i || (engine_owned[retire_i.job] && offered_q[retire_i.job]);
    for (int e = 0; e < NumEngines; e++) begin
      ok = ok && (!res_valid_i[e] || engine_owned[res_job_i[e]]);
    end
    return ok;
  endfunction

  // Fair environment
  logic [NumJobs-1:0][WaitW-1:0] job_age_q;
  logic [  WaitW-1:0]            stat_wait_q;
  logic [  WaitW-1:0]            job_wait_q;
  logic [  WaitW-1:0]            idle_wait_q;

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
      idle_wait_q <= (turn_active_o && !rcv_idle_i) ? idle_wait_q + 1'b1 : '0;
    end
  end

  function automatic logic fair();
    logic ok;
    ok = (stat_wait_q < StatWait || stat_ready_i) && (job_wait_q < JobWait || job_ready_i)
        && (idle_wait_q < IdleWait || rcv_idle_i) && bank_i.count <= TableCountW'(MaxCount);
    for (int j = 0; j < NumJobs; j++) begin
      ok = ok && job_age_q[j] <= RetireWait;
    end
    for (int e = 0; e < TableDepth; e++) begin
      ok = ok && $countones(bank_i.entry[e].size_mask) <= MaxSizes;
    end
    return ok;
  endfunction

`ifdef FORMAL
  // Reset in the first cycle
  logic init_done_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_done_q <= 1'b1;
  end

  always_comb begin
    if (!init_done_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (engine_contract());
`ifdef FV_FAIR
      assume (fair());
`endif
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Conservation
      assert (!dispatch || (!dispatched_q[job_o.job] && !retired_q[job_o.job]));
      assert (!drop || (!retired_q[drop_job] && !offered_q[drop_job] && !offered_now[drop_job]
                        && (JobW + 1)'(drop_job) < allocated));
      assert (!drop || !dispatched_q[drop_job] || dead_q[drop_job] || abort_o);
      assert (in_flight_bound());
      assert (!end_token || all_retired());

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
`endif

endmodule
