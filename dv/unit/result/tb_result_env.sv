// Result writer environment: stimulus, AXI4 memory model and scoreboard for one build
//
// Everything runs in one clocked process. At each edge we first check what the design
// showed during the cycle that just ended, then update the model, then drive the next
// cycle with nonblocking assignments, so the model never races the design.
module tb_result_env
  import hnd_pkg::*;
#(
    parameter int unsigned NumEngines = 2,
    parameter bit          EarlyTerm  = 1'b1,
    parameter int unsigned EnvId      = 0
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned MaxDesc = 8192;
  localparam int unsigned MaxStat = 8192;
  localparam int unsigned MaxSlots = 4096;
  localparam int unsigned RingSpan = 1 << RingIdxW;
  localparam int unsigned KindDesc = 0;
  localparam int unsigned KindStat = 1;
  localparam int unsigned DrainLimit = 40000;
  localparam int unsigned StarveLimit = 3000;

  // Entry states of the expected records
  localparam int unsigned Pending = 0;
  localparam int unsigned Written = 1;
  localparam int unsigned Acked = 2;
  localparam int unsigned Dropped = 3;

  // ------------------------------------------------------------------
  // Design under test
  // ------------------------------------------------------------------

  logic                       rst_n;
  ctrl_t                      ctrl;
  logic      [NumEngines-1:0] res_valid;
  logic      [NumEngines-1:0] res_ready;
  eng_res_t  [NumEngines-1:0] res;
  logic                       stat_valid;
  logic                       stat_ready;
  stat_req_t                  stat;
  logic                       retire_valid;
  retire_t                    retire;
  logic                       awvalid;
  logic                       awready;
  logic      [  AxiAddrW-1:0] awaddr;
  logic      [           7:0] awlen;
  logic                       wvalid;
  logic                       wready;
  logic      [  AxiDataW-1:0] wdata;
  logic                       wlast;
  logic                       bvalid;
  logic                       bready;
  logic      [           1:0] bresp;
  logic      [  RingIdxW-1:0] desc_wr_idx;
  logic      [  RingIdxW-1:0] stat_wr_idx;
  logic                       evt_slot_done;
  logic                       evt_desc_written;
  logic                       evt_desc_ovf;
  logic                       evt_stat_ovf;
  logic                       evt_bus_err;

  hnd_result #(
      .NumEngines(NumEngines),
      .EarlyTerm (EarlyTerm)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .ctrl_i            (ctrl),
      .res_valid_i       (res_valid),
      .res_ready_o       (res_ready),
      .res_i             (res),
      .stat_valid_i      (stat_valid),
      .stat_ready_o      (stat_ready),
      .stat_i            (stat),
      .retire_valid_o    (retire_valid),
      .retire_o          (retire),
      .m_axi_awvalid_o   (awvalid),
      .m_axi_awready_i   (awready),
      .m_axi_awaddr_o    (awaddr),
      .m_axi_awlen_o     (awlen),
      .m_axi_wvalid_o    (wvalid),
      .m_axi_wready_i    (wready),
      .m_axi_wdata_o     (wdata),
      .m_axi_wlast_o     (wlast),
      .m_axi_bvalid_i    (bvalid),
      .m_axi_bready_o    (bready),
      .m_axi_bresp_i     (bresp),
      .desc_wr_idx_o     (desc_wr_idx),
      .stat_wr_idx_o     (stat_wr_idx),
      .evt_slot_done_o   (evt_slot_done),
      .evt_desc_written_o(evt_desc_written),
      .evt_desc_ovf_o    (evt_desc_ovf),
      .evt_stat_ovf_o    (evt_stat_ovf),
      .evt_bus_err_o     (evt_bus_err)
  );

  // ------------------------------------------------------------------
  // Random numbers
  // ------------------------------------------------------------------

  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned urange(int unsigned lo, int unsigned hi);
    return lo + (rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic logic [1023:0] rand_wide();
    logic [1023:0] v;
    for (int i = 0; i < 32; i++) begin
      v[i*32+:32] = rnd();
    end
    return v;
  endfunction

  // ------------------------------------------------------------------
  // Model state
  // ------------------------------------------------------------------

  // Expected descriptors per engine, in acceptance order
  logic        [4*AxiDataW-1:0] desc_data      [NumEngines] [ MaxDesc];
  int unsigned                  desc_job       [NumEngines] [ MaxDesc];
  int unsigned                  desc_state     [NumEngines] [ MaxDesc];
  kind_e                        desc_kind      [NumEngines] [ MaxDesc];
  int unsigned                  desc_count     [NumEngines];
  int unsigned                  desc_head      [NumEngines];

  // Expected status records and slot ends, in acceptance order
  logic        [  AxiDataW-1:0] stat_data      [   MaxStat];
  int unsigned                  stat_state     [   MaxStat];
  int unsigned                  stat_count;
  int unsigned                  stat_head;
  int unsigned                  slot_end_at    [  MaxSlots];
  int unsigned                  slot_end_count;
  int unsigned                  slot_done_seen;

  // Jobs
  bit                           job_busy       [   NumJobs];
  bit                           job_done       [   NumJobs];
  bit                           job_early      [   NumJobs];
  bit                           job_escalated  [   NumJobs];
  int unsigned                  job_engine     [   NumJobs];
  int unsigned                  job_first      [   NumJobs];
  int unsigned                  job_ndesc      [   NumJobs];
  int unsigned                  job_ndesc_kind [   NumJobs] [NumKinds];

  // Ring side: records by hardware index, and the software read index
  logic        [4*AxiDataW-1:0] ring_data      [         2] [RingSpan];
  int unsigned                  ring_state     [         2] [RingSpan];
  bit                           ring_err       [         2] [RingSpan];
  int unsigned                  ring_engine    [         2] [RingSpan];
  int unsigned                  ring_pos       [         2] [RingSpan];
  int unsigned                  aw_count       [         2];
  int unsigned                  rd_index       [         2];
  int unsigned                  ovf_seen       [         2];
  int unsigned                  drop_count     [         2];
  bit                           full_last      [         2];
  bit                           full_before    [         2];

  // Bus model
  typedef struct {
    logic [AxiAddrW-1:0] addr;
    int unsigned         len;
    int unsigned         kind;
    int unsigned         index;
  } aw_entry_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    bit                  last;
  } w_entry_t;

  typedef struct {
    int unsigned kind;
    int unsigned index;
    logic [1:0]  resp;
    longint      due;
  } b_entry_t;

  aw_entry_t                  aw_queue             [         $];
  w_entry_t                   w_queue              [         $];
  b_entry_t                   b_queue              [         $];
  logic        [AxiDataW-1:0] mem                  [longint unsigned];
  int unsigned                outstanding;
  bit                         expect_bus_err;
  bit                         expect_desc_written;

  // Previous-cycle outputs for the hold checks
  bit                         aw_waiting;
  logic        [AxiAddrW-1:0] aw_last_addr;
  logic        [         7:0] aw_last_len;
  bit                         w_waiting;
  logic        [AxiDataW-1:0] w_last_data;
  bit                         w_last_last;

  // Drivers
  eng_res_t                   drv_beat             [NumEngines]       [8];
  int unsigned                drv_nbeats           [NumEngines];
  int unsigned                drv_pos              [NumEngines];
  bit                         drv_busy             [NumEngines];
  bit                         drv_valid            [NumEngines];
  stat_req_t                  stat_item;
  bit                         stat_busy;
  bit                         stat_valid_now;
  int unsigned                res_wait             [NumEngines];
  int unsigned                stat_wait;
  int unsigned                stat_left;

  // Control as seen by the design this cycle
  ctrl_t                      ctrl_now;

  // Traffic shape, redrawn every segment
  int unsigned                aw_ready_pct;
  int unsigned                w_ready_pct;
  int unsigned                b_ready_pct;
  int unsigned                b_delay_max;
  int unsigned                error_pct;
  int unsigned                consume_pct;
  int unsigned                beat_pct;
  int unsigned                job_pct;
  int unsigned                stat_pct;
  int unsigned                near_pct;
  int unsigned                segment_left;

  // Epochs and reset
  longint                     cycle;
  int unsigned                epoch;
  int unsigned                epochs;
  bit                         epoch_cut;
  int unsigned                epoch_cycle;
  int unsigned                epoch_len;
  int unsigned                cut_at;
  int unsigned                reset_left;
  bit                         draining;
  int unsigned                drain_cycles;
  int unsigned                quiet_cycles;
  bit                         finished;
  bit                         first_edge;

  // Totals for the final report
  int unsigned                n_desc_written;
  int unsigned                n_stat_written;
  int unsigned                n_desc_dropped;
  int unsigned                n_stat_dropped;
  int unsigned                n_retire;
  int unsigned                n_retire_lost;
  int unsigned                n_retire_outcome     [         4];
  int unsigned                n_retire_pbch_detected;
  int unsigned                n_retire_split;
  int unsigned                n_retire_lost_pbch;
  int unsigned                n_below_thresh;
  int unsigned                n_accepted_below;
  int unsigned                n_refused_above;
  int unsigned                n_short_list;
  int unsigned                n_escalated_desc;
  int unsigned                n_retire_escalated;
  int unsigned                n_slot_done;
  int unsigned                n_empty_slot_done;
  int unsigned                n_bus_err;
  int unsigned                n_consumed;
  int unsigned                n_mid_resets;
  int unsigned                n_drains;
  int unsigned                n_first_cycle_offers;
  int unsigned                n_both_engines;
  int unsigned                max_outstanding;

  // ------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------

  function automatic void fail(string msg);
    $display("[env%0d] cycle %0d epoch %0d: %s", EnvId, cycle, epoch, msg);
    $fatal(1, "result writer check failed");
  endfunction

  function automatic logic [AxiAddrW-1:0] ring_addr(int unsigned kind, int unsigned index);
    logic            [AxiAddrW-1:0] base;
    int unsigned                    size_log;
    int unsigned                    bytes;
    longint unsigned                offset;
    base = (kind == KindDesc) ? ctrl_now.desc_base : ctrl_now.stat_base;
    size_log = (kind == KindDesc) ? ctrl_now.desc_size_log : ctrl_now.stat_size_log;
    bytes = (kind == KindDesc) ? DescBytes : StatBytes;
    base = base & ~AxiAddrW'(bytes - 1);
    offset = longint'(index % (1 << size_log)) * bytes;
    return AxiAddrW'(longint'(base) + offset);
  endfunction

  function automatic int unsigned ring_size(int unsigned kind);
    return 1 << ((kind == KindDesc) ? ctrl_now.desc_size_log : ctrl_now.stat_size_log);
  endfunction

  // Descriptor as the interface defines it, beat k at bits 128k and up
  function automatic logic [4*AxiDataW-1:0] expect_desc(eng_res_t r, logic et_enabled);
    desc_beat0_t                b0;
    desc_beat3_t                b3;
    logic        [AxiDataW-1:0] b1;
    logic        [AxiDataW-1:0] b2;
    int unsigned                bits;
    b0 = '0;
    b0.job = r.job.job;
    b0.margin = r.margin;
    b0.metric = r.metric;
    b0.rnti = r.rnti;
    b0.kind = r.match_kind;
    b0.rnti_idx = r.rnti_idx;
    b0.a = r.job.a;
    b0.al = r.job.al;
    b0.first_cce = r.job.first_cce;
    b0.carrier = r.job.carrier;
    b0.entry = r.job.entry;
    b0.slot = r.job.slot;
    b1 = '0;
    b2 = '0;
    bits = (r.job.a > AMax) ? AMax : r.job.a;
    for (int i = 0; i < bits; i++) begin
      if (i < 128) begin
        b1[127-i] = r.payload[i];
      end else begin
        b2[255-i] = r.payload[i];
      end
    end
    b3 = '0;
    b3.et_enabled = et_enabled;
    b3.early_build = EarlyTerm;
    b3.path = r.path;
    b3.cycles = r.cycles;

    // Adaptive-list fields at their interface positions: list size in [25:21], then
    // al_enabled and escalated
    b3[25:21] = (r.list == ListShort) ? 5'd2 : 5'd8;
    b3[26] = r.al_enabled;
    b3[27] = r.escalated;
    return {b3, b2, b1, b0};
  endfunction

  // ------------------------------------------------------------------
  // Model reset and epoch set-up
  // ------------------------------------------------------------------

  task automatic model_clear();
    for (int e = 0; e < NumEngines; e++) begin
      desc_count[e] = 0;
      desc_head[e] = 0;
      drv_busy[e] = 0;
      drv_valid[e] = 0;
      drv_pos[e] = 0;
      drv_nbeats[e] = 0;
      res_wait[e] = 0;
    end
    stat_wait = 0;
    stat_count = 0;
    stat_head = 0;
    slot_end_count = 0;
    slot_done_seen = 0;
    for (int j = 0; j < NumJobs; j++) begin
      job_busy[j]   = 0;
      job_done[j]   = 0;
      job_early[j]  = 0;
      job_escalated[j] = 0;
      job_engine[j] = 0;
      job_first[j]  = 0;
      job_ndesc[j]  = 0;
      job_ndesc_kind[j] = '{0, 0};
    end
    for (int k = 0; k < 2; k++) begin
      aw_count[k] = 0;
      rd_index[k] = 0;
      ovf_seen[k] = 0;
      drop_count[k] = 0;
      full_last[k] = 0;
      full_before[k] = 0;
    end
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    outstanding = 0;
    expect_bus_err = 0;
    expect_desc_written = 0;
    aw_waiting = 0;
    w_waiting = 0;
    stat_busy = 0;
    stat_valid_now = 0;
    stat_left = 0;
    draining = 0;
    drain_cycles = 0;
    quiet_cycles = 0;
  endtask

  function automatic void new_segment();
    int unsigned pick;
    pick = urange(0, 3);
    aw_ready_pct = (pick == 0) ? 10 : (pick == 1) ? 50 : (pick == 2) ? 90 : 100;
    pick = urange(0, 3);
    w_ready_pct = (pick == 0) ? 15 : (pick == 1) ? 50 : (pick == 2) ? 90 : 100;
    b_ready_pct = urange(20, 100);
    pick = urange(0, 3);
    b_delay_max = (pick == 0) ? 0 : (pick == 1) ? 3 : (pick == 2) ? 20 : 60;
    error_pct = chance(60) ? 0 : urange(5, 20);
    pick = urange(0, 4);
    consume_pct = (pick == 0) ? 0 : (pick == 1) ? 3 : (pick == 2) ? 20 : (pick == 3) ? 60 : 100;
    beat_pct = chance(50) ? 100 : urange(20, 90);
    job_pct = chance(50) ? 100 : urange(2, 40);
    stat_pct = chance(50) ? 100 : urange(5, 80);
    near_pct = urange(20, 70);
    segment_left = urange(100, 600);
  endfunction

  // New ring and threshold settings, applied while the design is in reset
  function automatic void new_config();
    ctrl_t c;
    c = ctrl_t'(rand_wide() [$bits(ctrl_t)-1:0]);
    c.desc_base = {2'b00, 38'(rand_wide())};
    c.stat_base = {2'b10, 38'(rand_wide())};
    c.desc_size_log = chance(80) ? RingSizeLogW'(urange(0, 3)) : RingSizeLogW'(urange(4, 8));
    c.stat_size_log = chance(80) ? RingSizeLogW'(urange(0, 3)) : RingSizeLogW'(urange(4, 8));
    c.desc_rd_idx = '0;
    c.stat_rd_idx = '0;
    if (chance(15)) begin
      c.margin_thresh = '0;
    end else if (chance(10)) begin
      c.margin_thresh = PmW'(PmMax);
    end
    ctrl_now = c;
    ctrl <= c;
  endfunction

  // ------------------------------------------------------------------
  // Stimulus builders
  // ------------------------------------------------------------------

  function automatic int find_free_job();
    int unsigned start;
    start = urange(0, NumJobs - 1);
    for (int k = 0; k < NumJobs; k++) begin
      int unsigned j;
      j = (start + k) % NumJobs;
      if (!job_busy[j]) begin
        return int'(j);
      end
    end
    return -1;
  endfunction

  function automatic logic [PmW-1:0] pick_margin();
    int signed m;
    if (chance(near_pct)) begin
      m = int'(ctrl_now.margin_thresh) + int'(urange(0, 6)) - 3;
      if (m < 0) m = 0;
      if (m > int'(PmMax)) m = int'(PmMax);
      return PmW'(m);
    end
    return PmW'(rnd());
  endfunction

  // Builds the beats of one job and books it in the model
  function automatic bit start_job(int unsigned e);
    int          found;
    int unsigned j;
    job_t        job;
    int unsigned num_matches;
    found = find_free_job();
    if (found < 0) begin
      return 0;
    end
    j = unsigned'(found);
    job = job_t'(rand_wide() [$bits(job_t)-1:0]);
    job.job = JobW'(j);
    job.a = chance(90) ? SizeW'(urange(AMin, AMax)) : SizeW'(rnd());
    num_matches = chance(35) ? 0 : urange(1, 5);
    for (int m = 0; m < num_matches; m++) begin
      eng_res_t beat;
      beat = eng_res_t'(rand_wide() [$bits(eng_res_t)-1:0]);
      beat.job = job;
      beat.kind = ResMatch;
      beat.margin = pick_margin();
      drv_beat[e][m] = beat;
    end
    begin
      eng_res_t beat;
      beat = eng_res_t'(rand_wide() [$bits(eng_res_t)-1:0]);
      beat.job = job;
      beat.kind = ResDone;
      drv_beat[e][num_matches] = beat;
    end
    drv_nbeats[e] = num_matches + 1;
    drv_pos[e] = 0;
    drv_busy[e] = 1;
    job_busy[j] = 1;
    job_done[j] = 0;
    job_early[j] = 0;
    job_engine[j] = e;
    job_first[j] = desc_count[e];
    job_ndesc[j] = 0;
    job_ndesc_kind[j] = '{0, 0};
    return 1;
  endfunction

  function automatic void next_stat_item();
    stat_item = stat_req_t'(rand_wide() [$bits(stat_req_t)-1:0]);
    if (stat_left == 0) begin
      stat_item.kind = StatSlotEnd;
    end else begin
      stat_item.kind = StatRecord;
    end
  endfunction

  function automatic void start_slot();
    stat_left = chance(20) ? 0 : urange(1, 6);
    stat_busy = 1;
    next_stat_item();
  endfunction

  // ------------------------------------------------------------------
  // Checks and model updates for the cycle that just ended
  // ------------------------------------------------------------------

  task automatic check_quiet_in_reset();
    if (res_ready != '0 || stat_ready || awvalid || wvalid || bready || retire_valid ||
        evt_slot_done || evt_desc_written || evt_desc_ovf || evt_stat_ovf || evt_bus_err) begin
      fail("a port is active during reset");
    end
    if (desc_wr_idx != '0 || stat_wr_idx != '0) begin
      fail("ring write index not zero during reset");
    end
  endtask

  // Marks pending descriptors of engine e up to (not including) position stop as dropped
  task automatic drop_desc_until(int unsigned e, int unsigned stop);
    while (desc_head[e] < stop) begin
      if (desc_state[e][desc_head[e]] == Pending) begin
        desc_state[e][desc_head[e]] = Dropped;
        drop_count[KindDesc]++;
        n_desc_dropped++;
        if (drop_count[KindDesc] > ovf_seen[KindDesc]) begin
          fail("descriptor missing without a descriptor overflow event");
        end
      end
      desc_head[e]++;
    end
  endtask

  task automatic drop_stat_until(int unsigned stop);
    while (stat_head < stop) begin
      if (stat_state[stat_head] == Pending) begin
        stat_state[stat_head] = Dropped;
        drop_count[KindStat]++;
        n_stat_dropped++;
        if (drop_count[KindStat] > ovf_seen[KindStat]) begin
          fail("status record missing without a status overflow event");
        end
      end
      stat_head++;
    end
  endtask

  task automatic check_events();
    // B-side events, one cycle after the handshake
    if (evt_bus_err !== expect_bus_err) begin
      fail($sformatf("bus error event %0b, expected %0b", evt_bus_err, expect_bus_err));
    end
    if (evt_desc_written !== expect_desc_written) begin
      fail($sformatf(
           "descriptor written event %0b, expected %0b", evt_desc_written, expect_desc_written));
    end
    if (evt_bus_err) begin
      n_bus_err++;
    end

    // Overflow events must follow a cycle in which the ring was full
    if (evt_desc_ovf) begin
      if (!full_last[KindDesc]) begin
        fail("descriptor overflow event while the ring had room");
      end
      ovf_seen[KindDesc]++;
    end
    if (evt_stat_ovf) begin
      if (!full_last[KindStat]) begin
        fail("status overflow event while the ring had room");
      end
      ovf_seen[KindStat]++;
    end
  endtask

  task automatic check_retire();
    int unsigned j;
    int unsigned e;
    int unsigned last;
    int unsigned lost;
    bit          lost_kind [NumKinds];
    outcome_e    expected  [NumKinds];
    if (!retire_valid) begin
      return;
    end
    j = retire.job;
    if (!job_busy[j] || !job_done[j]) begin
      fail($sformatf("retire of job %0d whose done beat was not taken", j));
    end
    e = job_engine[j];
    last = job_first[j] + job_ndesc[j];
    if (desc_head[e] < job_first[j]) begin
      drop_desc_until(e, job_first[j]);
    end
    drop_desc_until(e, last);
    lost = 0;
    lost_kind = '{0, 0};
    for (int unsigned k = job_first[j]; k < last; k++) begin
      if (desc_state[e][k] == Written) begin
        fail($sformatf("job %0d retired before the B response of its descriptor", j));
      end
      if (desc_state[e][k] == Dropped) begin
        lost = 1;
        lost_kind[desc_kind[e][k]] = 1;
      end
    end
    // Each kind of entry counts only the descriptors of its own kind
    for (int k = 0; k < NumKinds; k++) begin
      if (job_ndesc_kind[j][k] != 0) begin
        expected[k] = OutDetected;
      end else if (job_early[j]) begin
        expected[k] = OutEarlyTerm;
      end else begin
        expected[k] = OutNotDetected;
      end
      if (retire.escalated != job_escalated[j]) begin
        fail($sformatf("job %0d retired with escalated %0b, its done beat had %0b", j,
                       retire.escalated, job_escalated[j]));
      end
      if (retire.outcome[k] != expected[k] || retire.lost_desc[k] != lost_kind[k]) begin
        fail($sformatf(
             "job %0d retired with kind %0d outcome %0d lost %0b, expected %0d lost %0b",
             j,
             k,
             retire.outcome[k],
             retire.lost_desc[k],
             expected[k],
             lost_kind[k]
             ));
      end
    end
    n_retire++;
    if (retire.escalated) n_retire_escalated++;
    n_retire_outcome[retire.outcome[KindPdcch]]++;
    if (retire.outcome[KindPbch] == OutDetected) n_retire_pbch_detected++;
    if (retire.outcome[KindPbch] != retire.outcome[KindPdcch]) n_retire_split++;
    if (lost_kind[KindPbch]) n_retire_lost_pbch++;
    if (lost != 0) begin
      n_retire_lost++;
    end
    job_busy[j] = 0;
    job_done[j] = 0;
  endtask

  task automatic check_slot_done();
    int unsigned stop;
    if (!evt_slot_done) begin
      return;
    end
    if (slot_done_seen >= slot_end_count) begin
      fail("slot done without a pending slot end");
    end
    stop = slot_end_at[slot_done_seen];
    drop_stat_until(stop);
    for (
        int unsigned k = (slot_done_seen == 0) ? 0 : slot_end_at[slot_done_seen-1]; k < stop; k++
    ) begin
      if (stat_state[k] == Written) begin
        fail($sformatf("slot done before the B response of status record %0d", k));
      end
    end
    if (slot_done_seen == 0 ? (stop == 0) : (stop == slot_end_at[slot_done_seen-1])) begin
      n_empty_slot_done++;
    end
    slot_done_seen++;
    n_slot_done++;
  endtask

  // Write indices and the fill level the design sees this cycle
  task automatic check_indices();
    if (desc_wr_idx != RingIdxW'(aw_count[KindDesc])) begin
      fail($sformatf(
           "descriptor write index %0d, expected %0d", desc_wr_idx, RingIdxW'(aw_count[KindDesc])));
    end
    if (stat_wr_idx != RingIdxW'(aw_count[KindStat])) begin
      fail($sformatf(
           "status write index %0d, expected %0d", stat_wr_idx, RingIdxW'(aw_count[KindStat])));
    end
    for (int k = 0; k < 2; k++) begin
      int unsigned alloc;
      int unsigned fill;
      alloc = aw_count[k];
      if (awvalid && ((k == KindDesc) == (awlen == 8'(DescBeats - 1)))) begin
        alloc++;
      end
      fill = (alloc - rd_index[k]) % RingSpan;
      full_before[k] = full_last[k];
      full_last[k] = (fill >= ring_size(k));
    end
  endtask

  task automatic check_aw();
    aw_entry_t entry;
    if (aw_waiting && (!awvalid || awaddr != aw_last_addr || awlen != aw_last_len)) begin
      fail("AW request changed before AWREADY");
    end

    // A new request was decided in the cycle before, when its ring must have had room
    if (awvalid && !aw_waiting && full_before[(awlen==8'd0)?KindStat : KindDesc]) begin
      fail("record issued into a full ring");
    end
    aw_waiting   = awvalid && !awready;
    aw_last_addr = awaddr;
    aw_last_len  = awlen;
    if (!(awvalid && awready)) begin
      return;
    end
    if (awlen == 8'(DescBeats - 1)) begin
      entry.kind = KindDesc;
    end else if (awlen == 8'd0) begin
      entry.kind = KindStat;
    end else begin
      fail($sformatf("burst length %0d", awlen));
    end
    entry.addr  = awaddr;
    entry.len   = awlen;
    entry.index = aw_count[entry.kind];
    if (awaddr != ring_addr(entry.kind, entry.index)) begin
      fail($sformatf(
           "ring %0d record %0d at 0x%010h, expected 0x%010h",
           entry.kind,
           entry.index,
           awaddr,
           ring_addr(
               entry.kind, entry.index
           )
           ));
    end
    if (((entry.index - rd_index[entry.kind]) % RingSpan) >= ring_size(entry.kind)) begin
      fail($sformatf("ring %0d record %0d written over an unread record", entry.kind, entry.index));
    end
    aw_queue.push_back(entry);
    aw_count[entry.kind]++;
    ring_state[entry.kind][entry.index%RingSpan] = Pending;
    ring_err[entry.kind][entry.index%RingSpan]   = 0;
    outstanding++;
    if (outstanding > AxiMaxOutstanding) begin
      fail("more than four bursts outstanding");
    end
    if (outstanding > max_outstanding) begin
      max_outstanding = outstanding;
    end
  endtask

  // A burst with its address and every data beat: check it against the expected records
  task automatic complete_burst(aw_entry_t entry, logic [4*AxiDataW-1:0] data);
    b_entry_t    b;
    int unsigned engine_pick;
    bit          found;
    int unsigned stat_pick;
    int unsigned pick;

    if (entry.kind == KindStat) begin
      found = 0;
      for (int unsigned k = stat_head; k < stat_count; k++) begin
        if (!found && stat_state[k] == Pending && stat_data[k] == data[AxiDataW-1:0]) begin
          found = 1;
          stat_pick = k;
        end
      end
      if (!found) begin
        fail($sformatf("unexpected status record %032h", data[AxiDataW-1:0]));
      end
      drop_stat_until(stat_pick);
      stat_state[stat_pick] = Written;
      stat_head = stat_pick + 1;
      ring_data[KindStat][entry.index%RingSpan] = data;
      ring_pos[KindStat][entry.index%RingSpan] = stat_pick;
      n_stat_written++;
    end else begin
      found = 0;
      engine_pick = 0;
      pick = 0;
      for (int unsigned e = 0; e < NumEngines; e++) begin
        for (int unsigned k = desc_head[e]; k < desc_count[e]; k++) begin
          if (!found && desc_state[e][k] == Pending && desc_data[e][k] == data) begin
            found = 1;
            engine_pick = e;
            pick = k;
          end
        end
      end
      if (!found) begin
        fail($sformatf("unexpected descriptor %0128h", data));
      end
      drop_desc_until(engine_pick, pick);
      desc_state[engine_pick][pick] = Written;
      desc_head[engine_pick] = pick + 1;
      ring_data[KindDesc][entry.index%RingSpan] = data;
      ring_engine[KindDesc][entry.index%RingSpan] = engine_pick;
      ring_pos[KindDesc][entry.index%RingSpan] = pick;
      n_desc_written++;
    end
    ring_state[entry.kind][entry.index%RingSpan] = Written;

    // Memory write and the response
    b.kind = entry.kind;
    b.index = entry.index;
    b.resp = 2'b00;
    if (chance(error_pct)) begin
      b.resp = chance(50) ? 2'b10 : 2'b11;
    end
    if (b.resp == 2'b00) begin
      for (int k = 0; k <= int'(entry.len); k++) begin
        mem[longint'(entry.addr>>4)+k] = data[k*AxiDataW+:AxiDataW];
      end
    end
    b.due = cycle + longint'(urange(0, b_delay_max));
    b_queue.push_back(b);
  endtask

  task automatic check_w();
    if (w_waiting && (!wvalid || wdata != w_last_data || wlast != w_last_last)) begin
      fail("W beat changed before WREADY");
    end
    w_waiting   = wvalid && !wready;
    w_last_data = wdata;
    w_last_last = wlast;
    if (wvalid && wready) begin
      w_entry_t beat;
      beat.data = wdata;
      beat.last = wlast;
      w_queue.push_back(beat);
    end

    // Pair bursts with their beats in AW order
    while (aw_queue.size() != 0 && w_queue.size() > aw_queue[0].len) begin
      aw_entry_t                  entry;
      logic      [4*AxiDataW-1:0] data;
      entry = aw_queue.pop_front();
      data  = '0;
      for (int k = 0; k <= int'(entry.len); k++) begin
        w_entry_t beat;
        beat = w_queue.pop_front();
        if (beat.last != (k == int'(entry.len))) begin
          fail($sformatf("WLAST %0b on beat %0d of a %0d-beat burst", beat.last, k, entry.len + 1));
        end
        data[k*AxiDataW+:AxiDataW] = beat.data;
      end
      complete_burst(entry, data);
    end
    if (aw_queue.size() != 0) begin
      for (int k = 0; k < w_queue.size() && k < int'(aw_queue[0].len); k++) begin
        if (w_queue[k].last) begin
          fail("WLAST early in a burst");
        end
      end
    end
  endtask

  task automatic check_b();
    b_entry_t b;
    expect_bus_err = 0;
    expect_desc_written = 0;
    if (!(bvalid && bready)) begin
      return;
    end
    if (b_queue.size() == 0) begin
      fail("B response without a burst");
    end
    b = b_queue.pop_front();
    ring_state[b.kind][b.index%RingSpan] = Acked;
    ring_err[b.kind][b.index%RingSpan] = b.resp[1];
    if (b.kind == KindDesc) begin
      desc_state[ring_engine[KindDesc][b.index%RingSpan]][ring_pos[KindDesc][b.index%RingSpan]] =
          Acked;
      expect_desc_written = 1;
    end else begin
      stat_state[ring_pos[KindStat][b.index%RingSpan]] = Acked;
    end
    expect_bus_err = b.resp[1];
    if (outstanding == 0) begin
      fail("B response with no burst outstanding");
    end
    outstanding--;
  endtask

  task automatic take_inputs();
    int unsigned taken;
    taken = 0;

    // No source waits for ever
    for (int unsigned e = 0; e < NumEngines; e++) begin
      res_wait[e] = (drv_valid[e] && !res_ready[e]) ? res_wait[e] + 1 : 0;
      if (res_wait[e] > StarveLimit) begin
        fail($sformatf("engine %0d result waited %0d cycles", e, res_wait[e]));
      end
    end
    stat_wait = (stat_valid_now && !stat_ready) ? stat_wait + 1 : 0;
    if (stat_wait > StarveLimit) begin
      fail($sformatf("status request waited %0d cycles", stat_wait));
    end

    for (int unsigned e = 0; e < NumEngines; e++) begin
      if (drv_valid[e] && res_ready[e]) begin
        eng_res_t    beat;
        int unsigned j;
        beat = drv_beat[e][drv_pos[e]];
        j = beat.job.job;
        taken++;
        if (beat.kind == ResMatch) begin
          // The engine's accept flag alone decides, whatever MARGIN_THRESH holds now
          if (beat.accept && beat.margin < ctrl_now.margin_thresh) n_accepted_below++;
          if (!beat.accept && beat.margin >= ctrl_now.margin_thresh) n_refused_above++;
          if (beat.accept) begin
            if (desc_count[e] >= MaxDesc) begin
              fail("testbench descriptor table full");
            end
            desc_data[e][desc_count[e]]  = expect_desc(beat, beat.et_enabled);
            desc_job[e][desc_count[e]]   = j;
            desc_state[e][desc_count[e]] = Pending;
            desc_kind[e][desc_count[e]]  = beat.match_kind;
            desc_count[e]++;
            job_ndesc[j]++;
            job_ndesc_kind[j][beat.match_kind]++;
            if (beat.list == ListShort) n_short_list++;
            if (beat.escalated) n_escalated_desc++;
          end else begin
            n_below_thresh++;
          end
        end else begin
          job_done[j]  = 1;
          job_early[j] = beat.early;
          job_escalated[j] = beat.escalated;
          drv_busy[e]  = 0;
        end
        drv_pos[e]++;
        drv_valid[e] = 0;
      end
    end
    if (taken > 1) begin
      fail("two sources taken in one cycle");
    end
    if (stat_valid_now && stat_ready) begin
      if (taken != 0) begin
        fail("two sources taken in one cycle");
      end
      if (stat_item.kind == StatRecord) begin
        if (stat_count >= MaxStat) begin
          fail("testbench status table full");
        end
        stat_data[stat_count]  = stat_item.rec;
        stat_state[stat_count] = Pending;
        stat_count++;
        stat_left--;
        next_stat_item();
      end else begin
        if (slot_end_count >= MaxSlots) begin
          fail("testbench slot table full");
        end
        slot_end_at[slot_end_count] = stat_count;
        slot_end_count++;
        stat_busy = 0;
      end
      stat_valid_now = 0;
    end
    if (NumEngines > 1 && drv_busy[0] && drv_busy[NumEngines-1]) begin
      n_both_engines++;
    end
  endtask

  // Software reads one record at its read index and moves the index on
  task automatic consume();
    for (int k = 0; k < 2; k++) begin
      int unsigned index;
      index = rd_index[k];
      if (index != aw_count[k] && ring_state[k][index%RingSpan] == Acked && (draining || chance(
              consume_pct
          ))) begin
        logic        [AxiAddrW-1:0] addr;
        int unsigned                beats;
        addr  = ring_addr(k, index);
        beats = (k == KindDesc) ? DescBeats : 1;
        // A record answered with an error response was never stored
        if (!ring_err[k][index%RingSpan]) begin
          for (int b = 0; b < int'(beats); b++) begin
            longint unsigned word;
            word = longint'(addr >> 4) + longint'(b);
            if (!mem.exists(
                    word
                ) || mem[word] != ring_data[k][index%RingSpan][b*AxiDataW+:AxiDataW]) begin
              fail($sformatf("ring %0d record %0d overwritten before it was read", k, index));
            end
          end
        end
        rd_index[k] = index + 1;
        n_consumed++;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Drivers
  // ------------------------------------------------------------------

  task automatic drive_sources(bit in_reset);
    for (int unsigned e = 0; e < NumEngines; e++) begin
      if (!drv_valid[e]) begin
        if (!drv_busy[e] && !draining && !in_reset && chance(job_pct)) begin
          void'(start_job(e));
        end
        if (drv_busy[e] && drv_pos[e] < drv_nbeats[e] && chance(beat_pct)) begin
          drv_valid[e] = 1;
        end
      end
      res_valid[e] <= drv_valid[e];
      res[e] <= drv_valid[e] ? drv_beat[e][drv_pos[e]] : eng_res_t'(rand_wide() [$bits(
          eng_res_t
      )-1:0]);
    end
    if (!stat_valid_now) begin
      if (!stat_busy && !draining && !in_reset && chance(stat_pct / 4 + 1)) begin
        start_slot();
      end
      if (stat_busy && chance(stat_pct)) begin
        stat_valid_now = 1;
      end
    end
    stat_valid <= stat_valid_now;
    stat <= stat_valid_now ? stat_item : stat_req_t'(rand_wide() [$bits(stat_req_t)-1:0]);
  endtask

  task automatic drive_bus(bit in_reset);
    awready <= chance(aw_ready_pct);
    wready  <= chance(w_ready_pct);
    if (in_reset) begin
      bvalid <= 1'b0;
      bresp  <= 2'(rnd());
      return;
    end
    if (!bvalid || bready) begin
      if (b_queue.size() != 0 && b_queue[0].due <= cycle && chance(b_ready_pct)) begin
        bvalid <= 1'b1;
        bresp  <= b_queue[0].resp;
      end else begin
        bvalid <= 1'b0;
        bresp  <= 2'(rnd());
      end
    end
  endtask

  task automatic drive_ctrl();
    ctrl_t c;
    c = ctrl_now;
    c.desc_rd_idx = RingIdxW'(rd_index[KindDesc]);
    c.stat_rd_idx = RingIdxW'(rd_index[KindStat]);
    if (chance(1) && chance(20)) begin
      c.margin_thresh = PmW'(rnd());
    end
    if (chance(1) && chance(20)) begin
      c.et_enable = ~c.et_enable;
    end
    ctrl_now = c;
    ctrl <= c;
  endtask

  // Presents the first transfers of a new epoch while the design is still in reset
  task automatic prepare_epoch();
    model_clear();
    new_config();
    new_segment();
    void'(start_job(0));
    drv_valid[0] = 1;
    if (NumEngines > 1 && chance(70)) begin
      void'(start_job(NumEngines - 1));
      drv_valid[NumEngines-1] = 1;
    end
    start_slot();
    stat_valid_now = 1;
    epoch_cut = (epoch + 1 < epochs) && (epoch == 1 || chance(50));
    epoch_len = urange(1500, 5000);
    cut_at = urange(200, epoch_len);
    epoch_cycle = 0;
    reset_left = urange(1, 4);
  endtask

  // ------------------------------------------------------------------
  // End of a drained epoch
  // ------------------------------------------------------------------

  function automatic bit drained();
    for (int e = 0; e < NumEngines; e++) begin
      if (drv_busy[e] || drv_valid[e]) return 0;
    end
    for (int j = 0; j < NumJobs; j++) begin
      if (job_busy[j]) return 0;
    end
    if (stat_busy || stat_valid_now) return 0;
    if (slot_done_seen != slot_end_count) return 0;
    if (aw_queue.size() != 0 || w_queue.size() != 0 || b_queue.size() != 0) return 0;
    if (awvalid || wvalid || outstanding != 0) return 0;
    if (rd_index[KindDesc] != aw_count[KindDesc] || rd_index[KindStat] != aw_count[KindStat]) begin
      return 0;
    end
    return 1;
  endfunction

  task automatic final_epoch_checks();
    for (int unsigned e = 0; e < NumEngines; e++) begin
      for (int unsigned k = 0; k < desc_count[e]; k++) begin
        if (desc_state[e][k] != Acked && desc_state[e][k] != Dropped) begin
          fail($sformatf("descriptor %0d of engine %0d never resolved", k, e));
        end
      end
    end
    for (int unsigned k = 0; k < stat_count; k++) begin
      if (stat_state[k] != Acked && stat_state[k] != Dropped) begin
        fail($sformatf("status record %0d never resolved", k));
      end
    end
    if (drop_count[KindDesc] != ovf_seen[KindDesc]) begin
      fail($sformatf(
           "%0d descriptors dropped but %0d overflow events",
           drop_count[KindDesc],
           ovf_seen[KindDesc]
           ));
    end
    if (drop_count[KindStat] != ovf_seen[KindStat]) begin
      fail($sformatf(
           "%0d status records dropped but %0d overflow events",
           drop_count[KindStat],
           ovf_seen[KindStat]
           ));
    end
    n_drains++;
  endtask

  task automatic final_report();
    $display("[env%0d] engines %0d: %0d descriptors written, %0d dropped, %0d not accepted",
             EnvId, NumEngines, n_desc_written, n_desc_dropped, n_below_thresh);
    $display("[env%0d] %0d status records written, %0d dropped, %0d slots done (%0d empty)", EnvId,
             n_stat_written, n_stat_dropped, n_slot_done, n_empty_slot_done);
    $display("[env%0d] %0d retires (%0d detected, %0d early, %0d not detected, %0d lost)", EnvId,
             n_retire, n_retire_outcome[OutDetected], n_retire_outcome[OutEarlyTerm],
             n_retire_outcome[OutNotDetected], n_retire_lost);
    $display("[env%0d] PBCH view: %0d detected, %0d differing from the PDCCH view, %0d lost", EnvId,
             n_retire_pbch_detected, n_retire_split, n_retire_lost_pbch);
    $display("[env%0d] %0d bus errors, %0d records read back, %0d resets in traffic, %0d drains",
             EnvId, n_bus_err, n_consumed, n_mid_resets, n_drains);
    $display("[env%0d] max outstanding %0d, both engines busy %0d cycles", EnvId, max_outstanding,
             n_both_engines);
    $display("[env%0d] accepted below MARGIN_THRESH %0d, refused at or above it %0d", EnvId,
             n_accepted_below, n_refused_above);
    $display("[env%0d] descriptors of an L = 2 pass %0d, of escalated jobs %0d, escalated retires %0d",
             EnvId, n_short_list, n_escalated_desc, n_retire_escalated);
    if (n_desc_written < 50 || n_stat_written < 50 || n_desc_dropped == 0 || n_stat_dropped == 0 ||
        n_retire < 50 || n_retire_lost == 0 || n_slot_done < 10 || n_empty_slot_done == 0 ||
        n_retire_pbch_detected == 0 || n_retire_split == 0 || n_retire_lost_pbch == 0 ||
        n_bus_err == 0 || n_consumed < 50 || n_mid_resets == 0 || n_drains == 0 ||
        n_below_thresh == 0 || n_retire_outcome[OutEarlyTerm] == 0 ||
        n_retire_outcome[OutNotDetected] == 0 || max_outstanding != AxiMaxOutstanding ||
        n_first_cycle_offers == 0 || (NumEngines > 1 && n_both_engines == 0) ||
        n_accepted_below == 0 || n_refused_above == 0 || n_short_list == 0 ||
        n_escalated_desc == 0 || n_retire_escalated == 0) begin
      fail("too little was exercised to trust this run");
    end
  endtask

  // ------------------------------------------------------------------
  // Main loop
  // ------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("epochs=%d", epochs)) begin
      epochs = 6;
    end
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 8) ^ longint'(EnvId);
    void'(rnd());
    rst_n = 1'b0;
    res_valid = '0;
    stat_valid = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = 2'b00;
    res = '0;
    stat = '0;
    done_o = 1'b0;
    cycle = 0;
    epoch = 0;
    finished = 0;
    first_edge = 1;
    n_desc_written = 0;
    n_stat_written = 0;
    n_desc_dropped = 0;
    n_stat_dropped = 0;
    n_retire = 0;
    n_retire_lost = 0;
    n_retire_pbch_detected = 0;
    n_retire_split = 0;
    n_retire_lost_pbch = 0;
    for (int k = 0; k < 4; k++) n_retire_outcome[k] = 0;
    n_below_thresh = 0;
    n_accepted_below = 0;
    n_refused_above = 0;
    n_short_list = 0;
    n_escalated_desc = 0;
    n_retire_escalated = 0;
    n_slot_done = 0;
    n_empty_slot_done = 0;
    n_bus_err = 0;
    n_consumed = 0;
    n_mid_resets = 0;
    n_drains = 0;
    n_first_cycle_offers = 0;
    n_both_engines = 0;
    max_outstanding = 0;
  end

  always @(posedge clk_i) begin
    bit in_reset;
    if (cycle == 0) begin
      prepare_epoch();
    end
    cycle++;
    in_reset = !rst_n;

    if (finished) begin
      // Idle until the top level ends the run
    end else if (in_reset) begin
      // Flops may start from any value until the first edge in reset
      if (!first_edge) begin
        check_quiet_in_reset();
      end
      first_edge = 0;
      reset_left--;
      drive_sources(1'b1);
      drive_bus(1'b1);
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        for (int e = 0; e < NumEngines; e++) begin
          if (drv_valid[e]) n_first_cycle_offers++;
        end
      end
    end else begin
      // Cycle that just ended
      check_events();
      check_retire();
      check_slot_done();
      check_indices();
      check_aw();
      check_w();
      check_b();
      take_inputs();
      consume();

      // Next cycle
      epoch_cycle++;
      if (segment_left == 0) begin
        new_segment();
      end else begin
        segment_left--;
      end
      if (epoch_cut && epoch_cycle == cut_at) begin
        // Reset in the middle of traffic
        n_mid_resets++;
        epoch++;
        rst_n <= 1'b0;
        prepare_epoch();
        drive_sources(1'b1);
        drive_bus(1'b1);
      end else begin
        if (!epoch_cut && epoch_cycle >= epoch_len) begin
          draining = 1;
          drain_cycles++;
          if (drain_cycles > DrainLimit) begin
            fail("epoch did not drain");
          end
          if (drained()) begin
            quiet_cycles++;
          end else begin
            quiet_cycles = 0;
          end
        end
        if (draining && quiet_cycles > 8) begin
          final_epoch_checks();
          epoch++;
          if (epoch >= epochs) begin
            final_report();
            finished = 1;
            done_o <= 1'b1;
          end else begin
            rst_n <= 1'b0;
            prepare_epoch();
            drive_sources(1'b1);
            drive_bus(1'b1);
          end
        end else begin
          drive_sources(1'b0);
          drive_bus(1'b0);
          drive_ctrl();
        end
      end
    end
  end

endmodule
