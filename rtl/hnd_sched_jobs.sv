// Job table, bucket lists and dispatch of the slot scheduler
//
// Each walk request is compared with every job key at once. A hit lowers the job's
// priority to the best of its entries and a miss allocates the next job, so jobs are
// numbered in creation order. After the walk and the last screen verdict, one pass
// takes two jobs a cycle and appends each to one of 20 bucket lists, or hands it to
// the retire register if the screen found it empty. Dispatch pops the first non-empty
// bucket through a select stage into the output register. In drop mode a scan retires
// every job that is neither retired nor committed to the result writer.

`include "hnd_assert.svh"

module hnd_sched_jobs
  import hnd_pkg::*;
#(
    parameter  int unsigned NumEngines = DefaultNumEngines,
    localparam int unsigned InFlightW  = $clog2(MaxInFlight + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       clear_i,
    input logic     [   SlotNumW-1:0] slot_i,
    input carrier_t [NumCarriers-1:0] carrier_i,

    input  logic                 req_valid_i,
    input  logic                 req_job_i,
    input  logic                 req_last_i,
    input  logic  [  EntryW-1:0] req_entry_i,
    input  logic  [         1:0] req_pos_i,
    input  logic  [CarrierW-1:0] req_carrier_i,
    input  logic  [    CceW-1:0] req_first_cce_i,
    input  logic  [         2:0] req_al_i,
    input  logic  [   SizeW-1:0] req_a_i,
    input  kind_e                req_kind_i,
    input  logic  [         1:0] req_prio_i,
    input  logic  [    CceW-1:0] req_store_cce_i,
    output logic                 busy_o,
    output logic                 merged_o,
    output logic                 overrun_o,

    output logic             alloc_o,
    output logic [ JobW-1:0] alloc_job_o,
    output logic [ CceW-1:0] alloc_store_cce_o,
    output logic [      2:0] alloc_al_o,
    output logic [SizeW-1:0] alloc_a_o,
    input  logic             verdict_valid_i,
    input  logic [ JobW-1:0] verdict_job_i,
    input  logic             verdict_i,

    output logic              link_valid_o,
    output logic              link_last_o,
    output logic              link_job_o,
    output logic              link_full_o,
    output logic [EntryW-1:0] link_entry_o,
    output logic [       1:0] link_pos_o,
    output logic [  JobW-1:0] link_idx_o,

    input  logic order_i,
    input  logic dispatch_i,
    input  logic flush_i,
    output logic job_valid_o,
    input  logic job_ready_i,
    output job_t job_o,

    input logic [NumEngines-1:0]           res_valid_i,
    input logic [NumEngines-1:0][JobW-1:0] res_job_i,
    input logic                            ret_valid_i,
    input logic                            ret_ext_i,
    input logic [      JobW-1:0]           ret_job_i,
    input logic                            ret_second_valid_i,
    input logic [      JobW-1:0]           ret_second_job_i,

    input  logic            scan_i,
    output logic            drop_valid_o,
    output logic [JobW-1:0] drop_job_o,
    input  logic            drop_taken_i,

    output logic [PassLanes-1:0]           screen_ret_valid_o,
    output logic [PassLanes-1:0][JobW-1:0] screen_ret_job_o,

    output logic [InFlightW-1:0] in_flight_o,
    output logic [  NumJobs-1:0] screened_o,
    output logic                 pass_started_o,
    output logic                 all_retired_o
);

  localparam int unsigned NumBuckets = NumPrios * NumAls;
  localparam int unsigned BucketW = $clog2(NumBuckets);
  localparam int unsigned JobCountW = JobW + 1;
  localparam logic [JobW-1:0] BucketPtrReset = '0;

  typedef struct packed {
    logic [CarrierW-1:0] carrier;
    logic [CceW-1:0]     first_cce;
    logic [2:0]          al;
    logic [SizeW-1:0]    a;
  } key_t;

  // Request register
  logic               j_valid_q;
  logic               j_job_q;
  logic               j_last_q;
  logic  [EntryW-1:0] j_entry_q;
  logic  [       1:0] j_pos_q;
  key_t               j_key_q;
  kind_e              j_kind_q;
  logic  [       1:0] j_prio_q;
  logic  [  CceW-1:0] j_store_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      j_valid_q <= 1'b0;
    end else begin
      j_valid_q <= req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      j_job_q   <= req_job_i;
      j_last_q  <= req_last_i;
      j_entry_q <= req_entry_i;
      j_pos_q   <= req_pos_i;
      j_key_q   <= '{req_carrier_i, req_first_cce_i, req_al_i, req_a_i};
      j_kind_q  <= req_kind_i;
      j_prio_q  <= req_prio_i;
      j_store_q <= req_store_cce_i;
    end
  end

  // Job table
  logic [  NumJobs-1:0]               used_q;
  key_t [  NumJobs-1:0]               key_q;
  logic [  NumJobs-1:0][         1:0] prio_q;
  logic [  NumJobs-1:0][NumKinds-1:0] named_q;
  logic [  NumJobs-1:0][  EntryW-1:0] owner_q;
  logic [  NumJobs-1:0][    CceW-1:0] store_q;
  logic [JobCountW-1:0]               alloc_q;
  logic [  NumJobs-1:0]               hit;
  logic                               any_hit;
  logic                               full;
  logic                               want;
  logic                               allocate;

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      hit[j] = used_q[j] && (key_q[j] == j_key_q);
    end
  end

  assign any_hit  = |hit;
  assign full     = alloc_q[JobW];
  assign want     = j_valid_q && j_job_q;
  assign allocate = want && !any_hit && !full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q  <= '0;
      alloc_q <= '0;
    end else if (clear_i) begin
      used_q  <= '0;
      alloc_q <= '0;
    end else if (allocate) begin
      used_q[alloc_q[JobW-1:0]] <= 1'b1;
      alloc_q                   <= alloc_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumJobs; j++) begin
      if (allocate && alloc_q[JobW-1:0] == JobW'(j)) begin
        key_q[j]   <= j_key_q;
        prio_q[j]  <= j_prio_q;
        named_q[j] <= NumKinds'(1) << j_kind_q;
        owner_q[j] <= j_entry_q;
        store_q[j] <= j_store_q;
      end else if (want && hit[j]) begin
        named_q[j][j_kind_q] <= 1'b1;
        if (j_prio_q < prio_q[j]) begin
          prio_q[j] <= j_prio_q;
        end
      end
    end
  end

  assign merged_o  = want && any_hit;
  assign overrun_o = want && !any_hit && full;
  assign busy_o    = j_valid_q || link_valid_o;

  // Screen verdicts
  logic [NumJobs-1:0] screened_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      screened_q <= '0;
    end else if (clear_i) begin
      screened_q <= '0;
    end else if (verdict_valid_i) begin
      screened_q[verdict_job_i] <= verdict_i;
    end
  end

  assign screened_o        = screened_q;

  // New job for the screen
  assign alloc_o           = allocate;
  assign alloc_job_o       = alloc_q[JobW-1:0];
  assign alloc_store_cce_o = j_store_q;
  assign alloc_al_o        = j_key_q.al;
  assign alloc_a_o         = j_key_q.a;

  // Link register
  logic               l_valid_q;
  logic               l_last_q;
  logic               l_job_q;
  logic               l_full_q;
  logic [ EntryW-1:0] l_entry_q;
  logic [        1:0] l_pos_q;
  logic [NumJobs-1:0] l_hit_q;
  logic               l_any_hit_q;
  logic [   JobW-1:0] l_alloc_q;
  logic [   JobW-1:0] l_hit_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_valid_q <= 1'b0;
    end else begin
      l_valid_q <= j_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (j_valid_q) begin
      l_last_q    <= j_last_q;
      l_job_q     <= want && (any_hit || !full);
      l_full_q    <= want && !any_hit && full;
      l_entry_q   <= j_entry_q;
      l_pos_q     <= j_pos_q;
      l_hit_q     <= hit;
      l_any_hit_q <= any_hit;
      l_alloc_q   <= alloc_q[JobW-1:0];
    end
  end

  // Keys are unique, so at most one hit bit is set and an OR encodes it
  always_comb begin
    l_hit_idx = '0;
    for (int j = 0; j < NumJobs; j++) begin
      if (l_hit_q[j]) begin
        l_hit_idx = l_hit_idx | JobW'(j);
      end
    end
  end

  assign link_valid_o = l_valid_q;
  assign link_last_o  = l_last_q;
  assign link_job_o   = l_job_q;
  assign link_full_o  = l_full_q;
  assign link_entry_o = l_entry_q;
  assign link_pos_o   = l_pos_q;
  assign link_idx_o   = l_any_hit_q ? l_hit_idx : l_alloc_q;

  // Bucket pass, two jobs a cycle in creation order
  logic [JobCountW-1:0]              pass_idx_q;
  logic                              pass_done_q;
  logic                              pass_step;
  logic [PassLanes-1:0]              pass_take;
  logic [PassLanes-1:0][   JobW-1:0] pass_job;
  logic [PassLanes-1:0][BucketW-1:0] pass_bucket;
  logic [PassLanes-1:0]              b_valid_q;
  logic [PassLanes-1:0]              b_screened_q;
  logic [PassLanes-1:0]              b_append;
  logic [PassLanes-1:0][   JobW-1:0] b_job_q;
  logic [PassLanes-1:0][BucketW-1:0] b_bucket_q;

  // No step in the strobe cycle, so a screened retire never meets the first drop
  assign pass_step = order_i && !flush_i && !pass_done_q && (pass_idx_q != alloc_q);

  // Priority 0 first, then AL16 down to AL1
  always_comb begin
    for (int l = 0; l < PassLanes; l++) begin
      pass_job[l] = pass_idx_q[JobW-1:0] + JobW'(l);
      pass_take[l] = pass_step && ((pass_idx_q + JobCountW'(l)) < alloc_q);
      pass_bucket[l] = BucketW'(prio_q[pass_job[l]]) * BucketW'(NumAls) + BucketW'(NumAls - 1)
          - BucketW'(key_q[pass_job[l]].al);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_idx_q  <= '0;
      pass_done_q <= 1'b0;
      b_valid_q   <= '0;
    end else if (clear_i) begin
      pass_idx_q  <= '0;
      pass_done_q <= 1'b0;
      b_valid_q   <= '0;
    end else begin
      b_valid_q <= pass_take;
      if (pass_take[1]) begin
        pass_idx_q <= pass_idx_q + JobCountW'(PassLanes);
      end else if (pass_take[0]) begin
        pass_idx_q <= pass_idx_q + 1'b1;
      end
      if (order_i && (pass_idx_q == alloc_q) && (b_valid_q == '0)) begin
        pass_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_step) begin
      b_job_q    <= pass_job;
      b_bucket_q <= pass_bucket;
      for (int l = 0; l < PassLanes; l++) begin
        b_screened_q[l] <= screened_q[pass_job[l]];
      end
    end
  end

  assign b_append       = b_valid_q & ~b_screened_q;
  assign pass_started_o = (pass_idx_q != '0) || pass_done_q;

  // Screened jobs go to the retire register, the first one in lane 0. None enters it in
  // the strobe cycle, so the drop scan that follows finds them not retired and drops them
  // with the rest of the slot.
  logic [PassLanes-1:0] b_retire;

  assign b_retire = flush_i ? '0 : b_valid_q & b_screened_q;

  always_comb begin
    screen_ret_valid_o = '0;
    screen_ret_job_o   = b_job_q;
    if (b_retire[0]) begin
      screen_ret_valid_o[0] = 1'b1;
      screen_ret_valid_o[1] = b_retire[1];
    end else if (b_retire[1]) begin
      screen_ret_valid_o[0] = 1'b1;
      screen_ret_job_o[0]   = b_job_q[1];
    end
  end

  // Bucket lists
  logic [NumBuckets-1:0]           nonempty_q;
  logic [NumBuckets-1:0][JobW-1:0] head_q;
  logic [NumBuckets-1:0][JobW-1:0] tail_q;
  logic [   NumJobs-1:0][JobW-1:0] next_q;
  logic                            append;
  logic [NumBuckets-1:0]           append_first;
  logic [NumBuckets-1:0]           append_second;
  logic                            pop;
  logic [   BucketW-1:0]           pop_bucket;
  logic [      JobW-1:0]           pop_job;

  assign append = b_append != '0;

  always_comb begin
    for (int b = 0; b < NumBuckets; b++) begin
      append_first[b]  = b_append[0] && (b_bucket_q[0] == BucketW'(b));
      append_second[b] = b_append[1] && (b_bucket_q[1] == BucketW'(b));
    end
  end

  always_comb begin
    pop_bucket = '0;
    for (int b = NumBuckets - 1; b >= 0; b--) begin
      if (nonempty_q[b]) begin
        pop_bucket = BucketW'(b);
      end
    end
  end

  assign pop_job = head_q[pop_bucket];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
    end else if (clear_i) begin
      nonempty_q <= '0;
    end else if (append) begin
      nonempty_q <= nonempty_q | append_first | append_second;
    end else if (pop && head_q[pop_bucket] == tail_q[pop_bucket]) begin
      nonempty_q[pop_bucket] <= 1'b0;
    end
  end

  // Head and tail pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= {NumBuckets{BucketPtrReset}};
      tail_q <= {NumBuckets{BucketPtrReset}};
    end else if (append) begin
      for (int b = 0; b < NumBuckets; b++) begin
        if (append_first[b] || append_second[b]) begin
          if (!nonempty_q[b]) begin
            head_q[b] <= append_first[b] ? b_job_q[0] : b_job_q[1];
          end
          tail_q[b] <= append_second[b] ? b_job_q[1] : b_job_q[0];
        end
      end
    end else if (pop) begin
      head_q[pop_bucket] <= next_q[pop_job];
    end
  end

  // Job links
  // The links form a per-job array like the job table, so they stay without reset. Both
  // jobs of a cycle can land in one bucket, and then the first is linked to the second.
  always_ff @(posedge clk_i) begin
    if (append) begin
      for (int b = 0; b < NumBuckets; b++) begin
        if ((append_first[b] || append_second[b]) && nonempty_q[b]) begin
          next_q[tail_q[b]] <= append_first[b] ? b_job_q[0] : b_job_q[1];
        end
      end
      if (b_append == '1 && b_bucket_q[0] == b_bucket_q[1]) begin
        next_q[b_job_q[0]] <= b_job_q[1];
      end
    end
  end

  // Select and output registers
  logic                 sel_valid_q;
  logic [     JobW-1:0] sel_job_q;
  logic                 out_valid_q;
  job_t                 job_q;
  logic                 handshake;
  logic                 move;
  logic [InFlightW-1:0] in_flight_q;
  logic [  NumJobs-1:0] dispatched_q;
  logic [  NumJobs-1:0] retired_q;
  logic [  NumJobs-1:0] committed_q;
  job_t                 sel_job;
  key_t                 sel_key;

  assign handshake = out_valid_q && job_ready_i;
  assign move = dispatch_i && sel_valid_q && (!out_valid_q || job_ready_i)
      && ((in_flight_q + InFlightW'(handshake)) < InFlightW'(MaxInFlight));
  assign pop = dispatch_i && pass_done_q && (nonempty_q != '0) && (!sel_valid_q || move);

  assign sel_key = key_q[sel_job_q];

  always_comb begin
    sel_job            = '0;
    sel_job.job        = sel_job_q;
    sel_job.slot       = slot_i;
    sel_job.entry      = owner_q[sel_job_q];
    sel_job.carrier    = sel_key.carrier;
    sel_job.first_cce  = sel_key.first_cce;
    sel_job.store_cce  = store_q[sel_job_q];
    sel_job.al         = sel_key.al;
    sel_job.a          = sel_key.a;
    sel_job.k          = KW'(sel_key.a) + KW'(CrcLen);
    sel_job.e          = al_e_bits(sel_key.al);
    sel_job.rnti       = carrier_i[sel_key.carrier].rnti;
    sel_job.rnti_valid = carrier_i[sel_key.carrier].rnti_valid;
    sel_job.dci        = named_q[sel_job_q][KindPdcch];
    sel_job.pbch       = named_q[sel_job_q][KindPbch];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (flush_i || clear_i) begin
      sel_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (pop) begin
        sel_valid_q <= 1'b1;
      end else if (move) begin
        sel_valid_q <= 1'b0;
      end
      if (move) begin
        out_valid_q <= 1'b1;
      end else if (handshake) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      sel_job_q <= pop_job;
    end
    if (move) begin
      job_q <= sel_job;
    end
  end

  assign job_valid_o = out_valid_q;
  assign job_o       = job_q;

  // Job state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatched_q <= '0;
      retired_q    <= '0;
      committed_q  <= '0;
    end else if (clear_i) begin
      dispatched_q <= '0;
      retired_q    <= '0;
      committed_q  <= '0;
    end else begin
      if (handshake) begin
        dispatched_q[job_q.job] <= 1'b1;
      end
      if (ret_valid_i) begin
        retired_q[ret_job_i] <= 1'b1;
      end
      if (ret_second_valid_i) begin
        retired_q[ret_second_job_i] <= 1'b1;
      end
      for (int e = 0; e < NumEngines; e++) begin
        if (res_valid_i[e]) begin
          committed_q[res_job_i[e]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + InFlightW'(handshake)
          - InFlightW'(ret_valid_i && dispatched_q[ret_job_i]);
    end
  end

  assign in_flight_o   = in_flight_q;
  assign all_retired_o = (used_q & ~retired_q) == '0;

  // Drop scan in creation order
  logic [JobCountW-1:0] scan_idx_q;
  logic [     JobW-1:0] scan_job;
  logic                 scan_left;
  logic                 scan_retired;
  logic                 scan_committed;

  assign scan_job = scan_idx_q[JobW-1:0];
  assign scan_left = scan_i && (scan_idx_q != alloc_q);
  assign scan_retired = retired_q[scan_job] || (ret_valid_i && ret_job_i == scan_job)
      || (ret_second_valid_i && ret_second_job_i == scan_job);

  always_comb begin
    scan_committed = committed_q[scan_job];
    for (int e = 0; e < NumEngines; e++) begin
      if (res_valid_i[e] && res_job_i[e] == scan_job) begin
        scan_committed = 1'b1;
      end
    end
  end

  assign drop_valid_o = scan_left && !scan_retired && !scan_committed;
  assign drop_job_o   = scan_job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_idx_q <= '0;
    end else if (clear_i) begin
      scan_idx_q <= '0;
    end else if (scan_left && (!drop_valid_o || drop_taken_i)) begin
      scan_idx_q <= scan_idx_q + 1'b1;
    end
  end

  // Assertions
  `HND_ASSERT(jobs_in_flight_max, in_flight_q <= InFlightW'(MaxInFlight))
  `HND_ASSERT(jobs_conservation, 32'(in_flight_q) == $countones(dispatched_q & ~retired_q))
  `HND_ASSERT(jobs_state_used, ((dispatched_q | retired_q) & ~used_q) == '0)
  `HND_ASSERT(jobs_retire_once, ret_valid_i |-> used_q[ret_job_i] && !retired_q[ret_job_i])
  `HND_ASSERT(jobs_retire_dispatched, (ret_valid_i && ret_ext_i) |-> dispatched_q[ret_job_i])
  `HND_ASSERT(jobs_dispatch_once, handshake |-> !dispatched_q[job_q.job] && used_q[job_q.job])
  `HND_ASSERT(jobs_hit_unique, j_valid_q |-> $onehot0(hit))
  `HND_ASSERT(jobs_named, job_valid_o |-> (job_o.dci || job_o.pbch))
  `HND_ASSERT(jobs_pbch_shape,
              (job_valid_o && job_o.pbch) |-> (job_o.al == PbchAl) && (job_o.a == SizeW'(PbchA)))
  `HND_ASSERT(jobs_clear_idle, clear_i |-> in_flight_q == '0 && !out_valid_q)
  `HND_ASSERT(jobs_no_append_pop, !(append && pop))
  `HND_ASSERT(jobs_pass_in_order, b_valid_q[1] |-> b_valid_q[0])
  `HND_ASSERT(jobs_scan_no_dispatch, scan_i |-> !dispatch_i && !order_i)
  `HND_ASSERT(
      jobs_retire_second,
      ret_second_valid_i |-> ret_valid_i && ret_second_job_i != ret_job_i && used_q[ret_second_job_i] && !retired_q[ret_second_job_i] && !dispatched_q[ret_second_job_i])
  `HND_ASSERT(jobs_screened_never_offered, out_valid_q |-> !screened_q[job_q.job])
  `HND_ASSERT(jobs_screened_never_selected, sel_valid_q |-> !screened_q[sel_job_q])
  `HND_ASSERT(jobs_verdict_before_pass,
              verdict_valid_i |-> !pass_started_o && used_q[verdict_job_i])
  `HND_ASSERT(jobs_screen_retire_no_flush, (screen_ret_valid_o != '0) |-> !flush_i)
  `HND_ASSERT(
      jobs_screen_retire_no_dispatch,
      (b_valid_q & b_screened_q) != '0 |-> in_flight_q == '0 && !out_valid_q && !sel_valid_q)

`ifdef HND_FORMAL
  // Job conservation over registered state, one expression each, for the proof
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (32'(in_flight_q) == $countones(dispatched_q & ~retired_q));
      assert (((dispatched_q | retired_q) & ~used_q) == '0);
      assert (in_flight_q <= InFlightW'(MaxInFlight));
      assert (!out_valid_q || !screened_q[job_q.job]);
      assert (!sel_valid_q || !screened_q[sel_job_q]);
      assert ((dispatched_q & screened_q) == '0);
      assert (!ret_valid_i || !retired_q[ret_job_i]);
      assert (!ret_second_valid_i || (!retired_q[ret_second_job_i] && ret_second_job_i != ret_job_i));
    end
  end
`endif

endmodule
