// Engine testbench: model vectors through the load ports, with backpressure, aborts, CRC stalls
// and a model of the metric-stop and gate register file behind the table read port
`timescale 1ns / 100ps

module tb_engine;
  import hnd_pkg::*;

  parameter bit FastNodes = 1'b0;
  parameter bit EarlyTerm = 1'b1;
  parameter bit AdaptiveList = 1'b1;

  // The adaptive list needs the fast build
  localparam bit Adaptive = AdaptiveList && FastNodes;
  localparam bit TableCopy = EarlyTerm || Adaptive;

  localparam int unsigned Period = 10;
  localparam longint unsigned WatchdogCycles = 20_000_000;
  localparam int unsigned JobTimeout = 40_000;
  localparam int unsigned SumW = 16;

  // Decode budget of the specification, judged on every measured N = 512 decode
  localparam int unsigned DecodeCycleLimit = 800;
  localparam int unsigned BudgetNLog = 9;
  localparam int unsigned ShortPassLimit = 450;
  localparam int unsigned FullPassLimit = 800;
  localparam int unsigned GateNoLimit = (1 << MstopEntryW) - 1;

  // ------------------------------------------------------------------
  // One decode with its expected outcome
  // ------------------------------------------------------------------

  class job_c;
    int unsigned                    id;
    int unsigned                    n_log;
    int unsigned                    k;
    int unsigned                    a;
    logic            [NumRntis-1:0] rnti_valid;
    logic            [   RntiW-1:0] rnti         [   NumRntis];
    bit                             dci;
    bit                             pbch;
    bit                             et;
    bit                             al;
    int unsigned                    thresh;
    int unsigned                    gate;
    bit                             escalated;
    int unsigned                    last_list;
    mstop_table_t                   mstop;
    bit                             has_tables;
    int unsigned                    level;
    mstop_file_t                    file;
    logic            [         7:0] bounds       [MstopBounds];
    int unsigned                    requests;
    bit                             fast;
    logic            [    NMax-1:0] mask;
    logic            [    LlrW-1:0] ch           [       NMax];
    bit                             early;
    bit                             metric_stop;
    int unsigned                    nmatch;
    int unsigned                    m_idx        [    NumHyps];
    logic            [   RntiW-1:0] m_rnti       [    NumHyps];
    int unsigned                    m_metric     [    NumHyps];
    int unsigned                    m_margin     [    NumHyps];
    int unsigned                    m_path       [    NumHyps];
    logic            [    AMax-1:0] m_payload    [    NumHyps];
    logic            [ListSize-1:0] list_active;
    int unsigned                    list_metric  [   ListSize];
    int unsigned                    normsum;
    bit                             perf;
    int unsigned                    e;
    job_t                           job;
    int unsigned                    beats;
    longint unsigned                load_cycle;
    bit                             started;
    int unsigned                    first_cycles;
    bit                             restarted;
  endclass

  // ------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  abort = 1'b0;
  logic                  et_enable = 1'b0;
  logic                  al_enable = 1'b0;
  logic        [PmW-1:0] margin_thresh = '0;
  logic                  busy;
  logic                  mstop_req_valid;
  mstop_req_t            mstop_req;
  logic                  mstop_gnt = 1'b0;
  logic                  mstop_rsp_valid = 1'b0;
  mstop_copy_t           mstop_rsp = '0;
  logic        [    1:0] free_bufs;
  logic                  load_buf;
  logic                  chbuf_wr_valid = 1'b0;
  chbuf_wr_t             chbuf_wr = '0;
  logic                  load_done = 1'b0;
  logic                  load_done_buf = 1'b0;
  code_job_t             load_job = '0;
  logic                  res_valid;
  logic                  res_ready = 1'b0;
  eng_res_t              res;

  always #(Period / 2) clk = ~clk;

  // Clipping of the g function in LLRs that reach the LLR memory. The sum is checked
  // here against the decoder specification on every lane, and the decode results against
  // the model. Clips are counted only in lanes that a live path writes, since the other
  // lanes' operands come from flops that no path has written.
  localparam int unsigned PeLanes = ListSize;
  localparam int unsigned ShareSlots = ListSize / ShortListSize;
  localparam int unsigned WideLanes = PeLanes * ListSize;
  localparam int unsigned QuadLanes = PeLanes * ShareSlots;

  always @(posedge clk) begin
    if (rst_n && dut.wr && dut.u_pe.g_i) begin
      for (int p = 0; p < ListSize; p++) begin
        for (int j = 0; j < PeLanes; j++) begin
          int a;
          int b;
          int sum;
          int want;
          int unsigned size;
          int unsigned path;
          int unsigned lane;
          bit live;
          a    = int'($signed(dut.u_pe.a_i[p][j]));
          b    = int'($signed(dut.u_pe.b_i[p][j]));
          sum  = dut.u_pe.beta_i[p][j] ? b - a : b + a;
          want = (sum > LlrMax) ? LlrMax : (sum < -LlrMax) ? -LlrMax : sum;
          if (int'($signed(dut.u_pe.llr_o[p][j])) != want) begin
            $fatal(1, "g(%0d, %0d, %0b) = %0d, expected %0d", a, b, dut.u_pe.beta_i[p][j],
                   $signed(dut.u_pe.llr_o[p][j]), want);
          end

          // Lane of the written word and its path. A lent write fills all 64 lanes of a
          // stage of at least 64 LLRs, a shared write 32 lanes per path and a plain one 8,
          // and a stage smaller than the word takes only its own lanes.
          size = 1 << dut.wr_stage;
          if (dut.wr_lend) begin
            path = 0;
            lane = PeLanes * p + j;
            live = size >= WideLanes;
          end else if (dut.wr_share) begin
            path = p / ShareSlots;
            lane = PeLanes * (p % ShareSlots) + j;
            live = 1'b1;
          end else begin
            path = p;
            lane = j;
            live = 1'b1;
          end
          live = live && dut.list_active[path] && lane < size;

          if (live && sum > LlrMax) begin
            g_clip_high++;
            if (dut.wr_share) g_clip_shared_high++;
          end
          if (live && sum < -LlrMax) begin
            g_clip_low++;
            if (dut.wr_share) g_clip_shared_low++;
          end
        end
      end
    end
  end

  hnd_scl #(
      .FastNodes   (FastNodes),
      .EarlyTerm   (EarlyTerm),
      .AdaptiveList(AdaptiveList)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .abort_i          (abort),
      .et_enable_i      (et_enable),
      .al_enable_i      (al_enable),
      .margin_thresh_i  (margin_thresh),
      .busy_o           (busy),
      .mstop_req_valid_o(mstop_req_valid),
      .mstop_req_o      (mstop_req),
      .mstop_gnt_i      (mstop_gnt),
      .mstop_rsp_valid_i(mstop_rsp_valid),
      .mstop_rsp_i      (mstop_rsp),
      .free_bufs_o      (free_bufs),
      .load_buf_o       (load_buf),
      .chbuf_wr_valid_i (chbuf_wr_valid),
      .chbuf_wr_i       (chbuf_wr),
      .load_done_i      (load_done),
      .load_buf_i       (load_done_buf),
      .load_job_i       (load_job),
      .res_valid_o      (res_valid),
      .res_ready_i      (res_ready),
      .res_o            (res)
  );

  // ------------------------------------------------------------------
  // Vector reader
  // ------------------------------------------------------------------

  job_c pending[$];
  job_c inflight[$];
  int unsigned num_jobs = 0;
  int unsigned level_read = 0;
  int unsigned level_jobs = 0;
  int unsigned tables_scrambled = 0;

  // Register file behind the read port, changed only while no job is loaded except in the
  // tables that no loaded job uses
  mstop_file_t file_now = '1;
  logic [MstopEntryW-1:0] gate_now[MstopTables] = '{default: '1};
  logic [7:0] bounds_now[MstopBounds] = '{default: 8'hFF};

  // Class and table of a job as the register specification gives them, written out here
  function automatic int unsigned class_of(int unsigned k, logic [7:0] bounds[MstopBounds]);
    int unsigned cls = 0;
    foreach (bounds[b]) if (k >= int'(bounds[b])) cls++;
    return cls;
  endfunction

  function automatic int unsigned table_of(int unsigned level, int unsigned k,
                                           logic [7:0] bounds[MstopBounds]);
    return 4 * level + class_of(k, bounds);
  endfunction

  function automatic void read_vectors(string path, bit want_fast);
    int fd;
    string tok;
    string line;
    job_c j;
    int unsigned skipped = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%s", tok
    ) == 1) begin
      if (tok.substr(0, 0) == "#") begin
        void'($fgets(line, fd));
      end else if (tok == "JOB") begin
        j = new();
        void'($fscanf(fd, "%d %d %d %h", j.n_log, j.k, j.a, j.rnti_valid));
        for (int r = 0; r < NumRntis; r++) void'($fscanf(fd, "%h", j.rnti[r]));
        void'($fscanf(fd, "%d", j.et));
        for (int s = 0; s < MstopSteps; s++) begin
          int unsigned entry;
          void'($fscanf(fd, "%h", entry));
          j.mstop[s] = MstopEntryW'(entry);
        end
        void'($fscanf(fd, "%d", j.fast));
        // A job named by PBCH entries ends its line with its DCI and PBCH flags
        void'($fgets(line, fd));
        if ($sscanf(line, "%d %d", j.dci, j.pbch) != 2) begin
          j.dci  = 1;
          j.pbch = 0;
        end
        j.nmatch = 0;
        j.has_tables = 0;
        j.al = 0;
        j.thresh = 0;
        j.gate = GateNoLimit;
        j.escalated = 0;
        j.last_list = ListSize;
      end else if (tok == "AL") begin
        // Adaptive-list settings of the job and the model's passes
        void'($fscanf(fd, "%d %d %h %d %d", j.al, j.thresh, j.gate, j.escalated, j.last_list));
      end else if (tok == "TABLES") begin
        void'($fscanf(fd, "%d", j.level));
        for (int b = 0; b < MstopBounds; b++) begin
          int unsigned bound;
          void'($fscanf(fd, "%d", bound));
          j.bounds[b] = 8'(bound);
        end
        for (int t = 0; t < MstopTables; t++) begin
          for (int s = 0; s < MstopSteps; s++) begin
            int unsigned entry;
            void'($fscanf(fd, "%h", entry));
            j.file[t][s] = MstopEntryW'(entry);
          end
        end
        if (j.level >= MstopLevels || j.file[table_of(j.level, j.k, j.bounds)] != j.mstop) begin
          $fatal(1, "%s: TABLES line does not fit its job", path);
        end
        j.has_tables = 1;
      end else if (tok == "MASK") begin
        void'($fscanf(fd, "%h", j.mask));
      end else if (tok == "CH") begin
        for (int i = 0; i < (1 << j.n_log); i++) void'($fscanf(fd, "%h", j.ch[i]));
      end else if (tok == "RES") begin
        int unsigned n;
        void'($fscanf(fd, "%d %d %d", j.early, n, j.metric_stop));
      end else if (tok == "MATCH") begin
        int unsigned m = j.nmatch;
        void'($fscanf(
            fd,
            "%d %h %d %d %d %h",
            j.m_idx[m],
            j.m_rnti[m],
            j.m_metric[m],
            j.m_margin[m],
            j.m_path[m],
            j.m_payload[m]
        ));
        j.nmatch++;
      end else if (tok == "LIST") begin
        void'($fscanf(fd, "%h", j.list_active));
        for (int s = 0; s < ListSize; s++) void'($fscanf(fd, "%d", j.list_metric[s]));
        void'($fscanf(fd, "%d", j.normsum));
      end else if (tok == "END") begin
        if (j.fast == want_fast) begin
          if (j.has_tables) level_read++;
          j.perf = 0;
          j.e = 0;
          add_job(j);
        end else begin
          skipped++;
        end
      end else begin
        $fatal(1, "%s: unexpected token %s", path, tok);
      end
    end
    $fclose(fd);
    $display("%s: %0d jobs read, %0d of the other build skipped", path, num_jobs, skipped);
  endfunction

  // Measurement jobs: the code masks of the DCI grid with noise-only channel LLRs
  function automatic void read_grid(string path, int unsigned k_step, bit grid_al);
    int fd;
    string tok;
    string line;
    int unsigned k;
    int unsigned e;
    int unsigned n;
    int unsigned mode;
    logic [NMax-1:0] mask;
    job_c j;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%s", tok
    ) == 1) begin
      if (tok.substr(0, 0) == "/" || tok.substr(0, 0) == "#") begin
        void'($fgets(line, fd));
        continue;
      end
      k = tok.atoi();
      void'($fscanf(fd, "%d %d %d %h", e, n, mode, mask));
      if (!(e inside {108, 216, 432, 864, 1728})) continue;
      if (k < 36 || k > KMax || ((k - 36) % k_step != 0 && k != KMax)) continue;
      j = new();
      j.n_log = n;
      j.k = k;
      j.a = k - CrcLen;
      j.e = e;
      j.rnti_valid = 8'h01;
      j.dci = 1;
      j.pbch = 0;
      for (int r = 0; r < NumRntis; r++) j.rnti[r] = 16'($urandom);
      j.et = $test$plusargs("grid_et");
      j.al = grid_al;
      j.thresh = 0;
      j.gate = GateNoLimit;
      j.mstop = '1;
      j.has_tables = 0;
      j.fast = FastNodes;
      j.mask = mask;
      for (int i = 0; i < (1 << n); i++) j.ch[i] = LlrW'($urandom_range(0, 62) - 31);
      j.perf = 1;
      add_job(j);
    end
    $fclose(fd);
  endfunction

  function automatic void add_job(job_c j);
    j.id = num_jobs++;
    j.job = '0;
    j.job.job = JobW'(j.id);
    j.job.slot = SlotNumW'(j.id);
    j.job.entry = EntryW'($urandom);
    j.job.carrier = CarrierW'($urandom);
    j.job.first_cce = CceW'($urandom);
    j.job.store_cce = CceW'($urandom);
    j.job.al = j.has_tables ? 3'(j.level) : 3'($urandom_range(0, MstopLevels - 1));
    j.job.a = SizeW'(j.a);
    j.job.k = KW'(j.k);
    j.job.e = EW'(j.e);
    for (int r = 0; r < NumRntis; r++) j.job.rnti[r] = j.rnti[r];
    j.job.rnti_valid = j.rnti_valid;
    j.job.dci = j.dci;
    j.job.pbch = j.pbch;
    pending.push_back(j);
  endfunction

  // Register file for a job: the vector's own where it gives one. Otherwise, with the engine
  // empty, new boundaries and new contents everywhere, and with jobs loaded, the job's table
  // placed under the boundaries in force and new contents now and then in the tables that no
  // loaded job uses. A decode that copies another job's table fails its check.
  function automatic void tables_for(job_c j, output mstop_file_t file,
                                     output logic [7:0] bounds[MstopBounds],
                                     output logic [MstopEntryW-1:0] gates[MstopTables]);
    bit held[MstopTables];
    gates = gate_now;
    if (j.has_tables) begin
      file   = j.file;
      bounds = j.bounds;
      return;
    end
    file   = file_now;
    bounds = bounds_now;
    if (inflight.size() == 0) begin
      case ($urandom_range(
          0, 3
      ))
        0: bounds = '{default: 8'hFF};
        1: foreach (bounds[b]) bounds[b] = 8'($urandom_range(30, 170));
        default: begin
          bounds[0] = 8'($urandom_range(30, 70));
          bounds[1] = 8'($urandom_range(70, 110));
          bounds[2] = 8'($urandom_range(110, 170));
        end
      endcase
    end
    held = '{default: 1'b0};
    foreach (inflight[i]) held[table_of(inflight[i].job.al, inflight[i].k, bounds)] = 1'b1;
    for (int t = 0; t < MstopTables; t++) begin
      if (!held[t] && $urandom_range(0, 1) == 1) begin
        for (int s = 0; s < MstopSteps; s++) file[t][s] = MstopEntryW'($urandom);
        gates[t] = MstopEntryW'($urandom);
      end
    end
    file[table_of(j.job.al, j.k, bounds)]  = j.mstop;
    gates[table_of(j.job.al, j.k, bounds)] = MstopEntryW'(j.gate);
  endfunction

  // Loaded jobs keep their boundaries, their own table and gate entry until they finish
  function automatic bit tables_fit(mstop_file_t file, logic [7:0] bounds[MstopBounds],
                                    logic [MstopEntryW-1:0] gates[MstopTables]);
    foreach (inflight[i]) begin
      int unsigned t = table_of(inflight[i].job.al, inflight[i].k, inflight[i].bounds);
      if (bounds != inflight[i].bounds || file[t] != inflight[i].file[t] ||
          gates[t] != MstopEntryW'(inflight[i].gate)) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // The live settings may change once every loaded job has latched its own
  function automatic bit settings_fit(job_c j);
    if (et_enable == j.et && al_enable == j.al && margin_thresh == PmW'(j.thresh)) return 1;
    foreach (inflight[i]) if (!inflight[i].started) return 0;
    return 1;
  endfunction

  // ------------------------------------------------------------------
  // Stimulus knobs
  // ------------------------------------------------------------------

  int unsigned seed = 1;
  int unsigned ready_pct = 100;
  int unsigned write_pct = 100;
  int unsigned abort_per_100k = 0;
  int unsigned abort_offer_per_mille = 0;
  int unsigned abort_root_per_mille = 0;
  int unsigned resets_done = 0;
  int unsigned stall_per_mille = 0;
  int unsigned port_wait_pct = 0;
  int unsigned crc_hold_per_mille = 0;
  int unsigned resets = 0;
  bit serial = 0;
  bit print_cycles = 0;
  int unsigned abort_pass_per_mille = 0;
  int unsigned resets_second_pass = 0;
  int unsigned resets_first_pass = 0;
  int unsigned aborts_gate_wanted = 0;
  longint unsigned pass_abort_cycle = 0;

  // Counters
  longint unsigned cycle = 0;
  int unsigned checked_jobs = 0;
  int unsigned checked_matches = 0;
  int unsigned pbch_matches = 0;
  int unsigned checked_lists = 0;
  int unsigned early_jobs = 0;
  int unsigned aborts = 0;
  int unsigned aborts_with_offer = 0;
  int unsigned aborts_at_root = 0;
  int unsigned stall_cycles = 0;
  int unsigned stalled_events = 0;
  int unsigned crc_hold_cycles = 0;
  int unsigned crc_full_cycles = 0;
  int unsigned crc_queue_most = 0;
  int unsigned g_clip_high = 0;
  int unsigned g_clip_low = 0;
  int unsigned g_clip_shared_high = 0;
  int unsigned g_clip_shared_low = 0;
  int unsigned perf_jobs = 0;
  int unsigned budget_jobs = 0;
  int unsigned budget_over = 0;
  int unsigned budget_worst = 0;
  int unsigned budget_worst_k = 0;
  int unsigned budget_worst_e = 0;
  int unsigned res_beats = 0;
  int unsigned port_requests = 0;
  int unsigned port_waits = 0;
  int unsigned copies_behind = 0;
  int unsigned share_reads = 0;
  int unsigned share_root_reads = 0;
  int unsigned share_fwd_reads = 0;
  int unsigned share_fwd_b_reads = 0;
  int unsigned share_node_words = 0;
  int unsigned settings_changed = 0;
  int unsigned al_jobs = 0;
  int unsigned escalated_jobs = 0;
  int unsigned short_results = 0;
  int unsigned accepted_matches = 0;
  int unsigned refused_matches = 0;
  int unsigned second_pass_loads = 0;
  int unsigned aborts_short = 0;
  int unsigned aborts_second = 0;
  int unsigned resets_second = 0;
  int unsigned resets_first = 0;
  int unsigned aborts_gate = 0;
  int unsigned short_passes = 0;
  int unsigned short_over = 0;
  int unsigned short_worst = 0;
  int unsigned short_worst_k = 0;
  int unsigned full_passes = 0;
  int unsigned full_over = 0;
  int unsigned full_worst = 0;
  int unsigned full_worst_k = 0;
  job_c decoding_job;
  longint unsigned start_cycle = 0;
  bit first_launch = 0;
  int unsigned launch_gap_least = '1;
  longint unsigned abort_cycle = 0;
  longint unsigned last_progress = 0;

  // ------------------------------------------------------------------
  // Result and list checks
  // ------------------------------------------------------------------

  function automatic void check_beat(eng_res_t r);
    job_c j;
    if (inflight.size() == 0) $fatal(1, "result beat with no job loaded");
    j = inflight[0];
    if (r.job !== j.job) $fatal(1, "job %0d: result carries job %0d", j.id, r.job.job);
    res_beats++;
    if (r.kind == ResMatch) begin
      if (!j.perf) begin
        int unsigned m = j.beats;
        if (m >= j.nmatch)
          $fatal(1, "job %0d: unexpected match beat (RNTI index %0d)", j.id, r.rnti_idx);
        // Hypothesis 8 is the PBCH check, reported with RNTI index 0
        if ((r.match_kind !== ((j.m_idx[m] == PbchHyp) ? KindPbch : KindPdcch)) ||
            r.rnti_idx !== ((j.m_idx[m] == PbchHyp) ? '0 : RntiIdxW'(j.m_idx[m])) ||
            r.rnti !== j.m_rnti[m] ||
            r.metric !== PmW'(j.m_metric[m]) || r.margin !== PmW'(j.m_margin[m]) ||
            r.path !== SlotW'(j.m_path[m]) || r.payload !== j.m_payload[m]) begin
          // One format literal, because Verilator prints a concatenated format as a number
          $fatal(
              1,
              "job %0d match %0d: got kind %0d index %0d RNTI %h metric %0d margin %0d path %0d payload %h, expected hypothesis %0d %h %0d %0d %0d %h",
              j.id, m, r.match_kind, r.rnti_idx, r.rnti, r.metric, r.margin, r.path, r.payload,
              j.m_idx[m], j.m_rnti[m], j.m_metric[m], j.m_margin[m], j.m_path[m],
              j.m_payload[m]);
        end
        if (r.accept !== (j.m_margin[m] >= j.thresh)) begin
          $fatal(1, "job %0d match %0d: accept %0b with margin %0d and threshold %0d", j.id, m,
                 r.accept, j.m_margin[m], j.thresh);
        end
        if (r.accept) accepted_matches++;
        else refused_matches++;
        checked_matches++;
        if (r.match_kind == KindPbch) pbch_matches++;
      end
      check_passes(j, r);
      j.beats++;
    end else begin
      if (r.cycles == '0 || longint'(r.cycles) > cycle - j.load_cycle) begin
        $fatal(1, "job %0d: %0d decode cycles reported, %0d since its load", j.id, r.cycles,
               cycle - j.load_cycle);
      end
      check_passes(j, r);
      measure_passes(j, r);
      if (j.requests != (TableCopy ? 1 : 0)) begin
        $fatal(1, "job %0d: %0d table requests in its decode", j.id, j.requests);
      end
      if (!j.perf) begin
        if (j.beats != j.nmatch)
          $fatal(1, "job %0d: %0d matches, expected %0d", j.id, j.beats, j.nmatch);
        if (r.early !== j.early)
          $fatal(1, "job %0d: early %0b, expected %0b", j.id, r.early, j.early);
        checked_jobs++;
        if (print_cycles) begin
          $display("decode job=%0d N=%0d K=%0d early=%0b metric_stop=%0b cycles=%0d", j.id,
                   1 << j.n_log, j.k, j.early, j.metric_stop, r.cycles);
        end
        if (j.early) early_jobs++;
        if (j.al) al_jobs++;
        if (Adaptive && j.al && j.escalated) escalated_jobs++;
        if (Adaptive && j.al && !j.escalated) short_results++;
      end else begin
        perf_jobs++;
        $display("perf N=%0d E=%0d K=%0d cycles=%0d load-to-result=%0d", 1 << j.n_log, j.e, j.k,
                 r.cycles, cycle - j.load_cycle);
        if (j.n_log == BudgetNLog) begin
          budget_jobs++;
          if (int'(r.cycles) > int'(DecodeCycleLimit)) budget_over++;
          if (int'(r.cycles) > int'(budget_worst)) begin
            budget_worst   = int'(r.cycles);
            budget_worst_k = j.k;
            budget_worst_e = j.e;
          end
        end
      end
      void'(inflight.pop_front());
      done_jobs++;
      last_progress = cycle;
    end
  endfunction

  // Pass fields of every beat: the list size of the pass that reported and the job's flags
  function automatic void check_passes(job_c j, eng_res_t r);
    list_e want_list;
    bit    want_escalated;
    if (r.al_enabled !== j.al || r.et_enabled !== j.et) begin
      $fatal(1,
             "job %0d: beat with adaptive list %0b and early termination %0b, loaded with %0b %0b",
             j.id, r.al_enabled, r.et_enabled, j.al, j.et);
    end
    if (r.kind == ResDone && r.escalated !== j.restarted) begin
      $fatal(1, "job %0d: escalated %0b, second pass seen %0b", j.id, r.escalated, j.restarted);
    end
    if (j.perf) begin
      want_escalated = Adaptive && j.al && j.restarted;
      want_list = (Adaptive && j.al && !j.restarted) ? ListShort : ListFull;
    end else begin
      want_escalated = Adaptive && j.al && j.escalated;
      want_list = (Adaptive && j.al && !j.escalated) ? ListShort : ListFull;
      if (Adaptive && j.al && (j.last_list == ShortListSize) == j.escalated) begin
        $fatal(1, "job %0d: vector gives list %0d for escalated %0b", j.id, j.last_list,
               j.escalated);
      end
    end
    if (r.escalated !== want_escalated || r.list !== want_list) begin
      $fatal(1, "job %0d: escalated %0b list %s, expected %0b %s", j.id, r.escalated,
             r.list.name(), want_escalated, want_list.name());
    end
  endfunction

  // Cycles of each pass: the first up to the restart, gate and restart included
  function automatic void measure_passes(job_c j, eng_res_t r);
    int unsigned passes      [2];
    bit          short_first;
    int unsigned count;
    short_first = (r.list == ListShort) || r.escalated;
    count = r.escalated ? 2 : 1;
    passes[0] = r.escalated ? j.first_cycles : int'(r.cycles);
    passes[1] = int'(r.cycles) - j.first_cycles;
    if (r.escalated && (j.first_cycles == 0 || j.first_cycles >= int'(r.cycles))) begin
      $fatal(1, "job %0d: first pass of %0d cycles in a job of %0d", j.id, j.first_cycles,
             r.cycles);
    end
    if (print_cycles || j.perf) begin
      $display(
          "passes job=%0d N=%0d E=%0d K=%0d escalated=%0b first=%0d (L=%0d) second=%0d total=%0d",
          j.id, 1 << j.n_log, j.e, j.k, r.escalated, passes[0],
          short_first ? ShortListSize : ListSize, r.escalated ? passes[1] : 0, r.cycles);
    end
    if (!j.perf || j.n_log != BudgetNLog) return;
    for (int p = 0; p < int'(count); p++) begin
      if (p == 0 && short_first) begin
        short_passes++;
        if (passes[p] > ShortPassLimit) short_over++;
        if (passes[p] > short_worst) begin
          short_worst   = passes[p];
          short_worst_k = j.k;
        end
      end else begin
        full_passes++;
        if (passes[p] > FullPassLimit) full_over++;
        if (passes[p] > full_worst) begin
          full_worst   = passes[p];
          full_worst_k = j.k;
        end
      end
    end
  endfunction

  // The list after the last step, sampled when the decode hands over its result
  function automatic void check_list();
    job_c j;
    bit   compare;
    if (inflight.size() == 0 || res_valid) $fatal(1, "decode ended with no job waiting for it");
    j = inflight[0];
    if (j.perf) return;
    // A decode stopped by the CRC marks is seen late by the engine, so its list is not
    // the model's; a metric stop is exact.
    // A short pass with early termination waits for hnd_crc before each normalization, so
    // its list is exact at either stop.
    compare = !j.early || j.metric_stop || (Adaptive && j.al && !j.escalated);
    if (!compare) return;
    if (dut.u_list.active_q !== j.list_active || dut.u_list.normsum_q !== NormSumW'(j.normsum)) begin
      $fatal(1, "job %0d: list %h normalization sum %0d, expected %h %0d", j.id,
             dut.u_list.active_q, dut.u_list.normsum_q, j.list_active, j.normsum);
    end
    for (int s = 0; s < ListSize; s++) begin
      if (dut.u_list.pm_q[s] !== PmW'(j.list_metric[s])) begin
        $fatal(1, "job %0d: slot %0d metric %0d, expected %0d", j.id, s, dut.u_list.pm_q[s],
               j.list_metric[s]);
      end
    end
    checked_lists++;
  endfunction

  // ------------------------------------------------------------------
  // Main loop: inputs change at the falling edge, handshakes are read just after
  // ------------------------------------------------------------------

  typedef enum {
    LdIdle,
    LdWrite,
    LdDone
  } load_state_e;

  load_state_e     ld_state = LdIdle;
  job_c            ld_job;
  logic            ld_buf;
  int unsigned     ld_word;
  bit              stalled = 0;
  bit              at_root = 0;
  bit              crc_held = 0;
  bit              port_wait_q = 0;
  bit              rsp_due = 0;
  mstop_copy_t     rsp_next;
  int unsigned     reset_after       [$];
  longint unsigned reset_cycle = 0;
  int unsigned     done_jobs = 0;

  function automatic bit chance(int unsigned per_mille);
    return $urandom_range(0, 999) < per_mille;
  endfunction

  function automatic bit rare(int unsigned per_100k);
    return $urandom_range(0, 99_999) < per_100k;
  endfunction

  function automatic code_job_t make_code_job(job_c j);
    code_job_t c;
    c = '0;
    c.job = j.job;
    c.n_log = 4'(j.n_log);
    c.mode = rm_mode_e'($urandom_range(0, 2));
    c.info_mask = j.mask;
    return c;
  endfunction

  // Jobs in the engine go back to the front of the queue, oldest first
  function automatic void requeue(int unsigned keep);
    job_c back[$];
    while (inflight.size() > keep) back.push_front(inflight.pop_back());
    if (ld_state != LdIdle) back.push_back(ld_job);
    ld_state = LdIdle;
    for (int i = back.size() - 1; i >= 0; i--) begin
      back[i].beats = 0;
      back[i].requests = 0;
      back[i].started = 0;
      back[i].restarted = 0;
      pending.push_front(back[i]);
    end
  endfunction

  task automatic run();
    while (pending.size() != 0 || inflight.size() != 0 || ld_state != LdIdle) begin
      @(negedge clk);
      cycle++;
      abort = 1'b0;
      chbuf_wr_valid = 1'b0;
      load_done = 1'b0;
      mstop_gnt = 1'b0;
      mstop_rsp_valid = rsp_due;
      mstop_rsp = rsp_due ? rsp_next : {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                         $urandom};
      rsp_due = 1'b0;
      res_ready = ($urandom_range(0, 99) < ready_pct);

      // Reset in mid-traffic
      // A reset goes off a short random time after its share of the jobs has finished, or
      // now and then in a second pass
      if (reset_after.size() != 0 && reset_cycle == 0 && done_jobs >= reset_after[0]) begin
        reset_cycle = cycle + longint'($urandom_range(1, 600));
      end
      if (resets_second < resets_second_pass && dut.decoding_q && dut.u_ctrl.escalated_q && chance(
              5
          )) begin
        resets_second++;
        reset_cycle = cycle;
        reset_after.push_front(0);
      end
      if (resets_first < resets_first_pass && dut.decoding_q && dut.u_ctrl.list_q == ListShort &&
          chance(5)) begin
        resets_first++;
        reset_cycle = cycle;
        reset_after.push_front(0);
      end
      if (reset_cycle != 0 && cycle >= reset_cycle) begin
        void'(reset_after.pop_front());
        reset_cycle = 0;
        rst_n = 1'b0;
        resets_done++;
        requeue(0);
        port_wait_q = 1'b0;
        rsp_due = 1'b0;
        mstop_rsp_valid = 1'b0;
        if (stalled) begin
          release dut.crc_evt_valid;
          release dut.crc_evt_ready;
          stalled = 0;
        end
        if (crc_held) begin
          release dut.u_crc.u_fetch.queue_pop;
          crc_held = 0;
        end
        repeat (3) @(negedge clk);
        cycle += 3;
        rst_n = 1'b1;
        last_progress = cycle;
        continue;
      end

      // CRC queue held full: the engine and hnd_crc both see the stall
      if (stall_per_mille != 0) begin
        if (stalled && chance(50)) begin
          release dut.crc_evt_valid;
          release dut.crc_evt_ready;
          stalled = 0;
        end else if (!stalled && !dut.u_ctrl.u_evtq.evt_valid_q && chance(stall_per_mille)) begin
          force dut.crc_evt_valid = 1'b0;
          force dut.crc_evt_ready = 1'b0;
          stalled = 1;
        end
      end
      if (stalled) begin
        stall_cycles++;
        if (dut.u_ctrl.u_evtq.evt_valid_q) stalled_events++;
      end

      // Directed aborts while the root's LLRs are read from the channel buffer. The fast
      // build aims them at a fast node at the root, which captures the LLRs as they are read.
      at_root = dut.u_ctrl.rd_o && dut.u_ctrl.rd_root_o && (!FastNodes || dut.u_ctrl.root_cap);
      // hnd_crc's apply stage held, so its own queue fills and drops evt_ready. The
      // stall above forces the handshake pair instead, which hides it from the engine's
      // stall cover point.
      if (crc_hold_per_mille != 0) begin
        if (crc_held && chance(10)) begin
          release dut.u_crc.u_fetch.queue_pop;
          crc_held = 0;
        end else if (!crc_held && !stalled && chance(crc_hold_per_mille)) begin
          force dut.u_crc.u_fetch.queue_pop = 1'b0;
          crc_held = 1;
        end
      end
      if (crc_held) crc_hold_cycles++;
      if (int'(dut.u_crc.u_fetch.u_queue.count_q) > crc_queue_most) begin
        crc_queue_most = int'(dut.u_crc.u_fetch.u_queue.count_q);
      end

      if (dut.crc_evt_valid && !dut.crc_evt_ready && !dut.crc_flush) crc_full_cycles++;

      // Without the forced hold hnd_crc keeps up, so its queue never fills
      if (crc_hold_per_mille == 0 && dut.u_crc.u_fetch.queue_full) begin
        $fatal(1, "hnd_crc's queue full at cycle %0d with its apply stage free", cycle);
      end

      // Aborts aimed at either pass of a job: one a random time after a pass starts
      if (abort_pass_per_mille != 0 && pass_abort_cycle == 0 && dut.list_init && chance(
              abort_pass_per_mille
          )) begin
        pass_abort_cycle = cycle + longint'($urandom_range(1, 400));
      end
      if (pass_abort_cycle != 0 && cycle >= pass_abort_cycle) begin
        pass_abort_cycle = 0;
        if (dut.decoding_q) begin
          abort = 1'b1;
          if (dut.u_ctrl.escalated_q) aborts_second++;
          else if (dut.u_ctrl.list_q == ListShort) aborts_short++;
        end
      end

      // Aborts between the passes: while the gate decides, and in the restart cycles
      if (aborts_gate < aborts_gate_wanted && (dut.u_ctrl.state_q.name() == "StGate" ||
          dut.u_ctrl.state_q.name() == "StRestart") && chance(300)) begin
        abort = 1'b1;
        aborts_gate++;
      end

      if ((abort_per_100k != 0 && rare(
              abort_per_100k
          )) || (res_valid && abort_offer_per_mille != 0 && chance(
              abort_offer_per_mille
          )) || (at_root && abort_root_per_mille != 0 && chance(
              abort_root_per_mille
          ))) begin
        abort = 1'b1;
      end

      // Loads
      if (!abort) begin
        case (ld_state)
          LdIdle: begin
            if (pending.size() != 0 && free_bufs != 0) begin
              job_c                          j = pending[0];
              mstop_file_t                   next;
              logic        [            7:0] next_bounds    [MstopBounds];
              logic        [MstopEntryW-1:0] next_gates     [MstopTables];
              bit                            same;
              tables_for(j, next, next_bounds, next_gates);
              same = settings_fit(j) && tables_fit(next, next_bounds, next_gates);
              if ((same && !serial) || inflight.size() == 0) begin
                for (int t = 0; t < MstopTables; t++) begin
                  if (t != int'(table_of(
                          j.job.al, j.k, next_bounds
                      )) && next[t] != file_now[t]) begin
                    tables_scrambled++;
                  end
                end
                if (inflight.size() != 0 &&
                    (et_enable != j.et || al_enable != j.al || margin_thresh != PmW'(j.thresh))) begin
                  settings_changed++;
                end
                et_enable = j.et;
                al_enable = j.al;
                margin_thresh = PmW'(j.thresh);
                file_now = next;
                bounds_now = next_bounds;
                gate_now = next_gates;
                ld_job = pending.pop_front();
                ld_job.file = next;
                ld_job.bounds = next_bounds;
                if (ld_job.has_tables) level_jobs++;
                ld_buf   = load_buf;
                ld_word  = 0;
                ld_state = LdWrite;
              end
            end
          end
          LdWrite: begin
            if ($urandom_range(0, 99) < write_pct) begin
              chbuf_wr_valid  = 1'b1;
              chbuf_wr.buffer = ld_buf;
              chbuf_wr.word   = ChWordW'(ld_word);
              for (int l = 0; l < Lanes; l++) chbuf_wr.llr[l] = ld_job.ch[Lanes*ld_word+l];
              ld_word++;
              if (ld_word == (1 << ld_job.n_log) / Lanes) ld_state = LdDone;
            end
          end
          default: begin
            if ($urandom_range(0, 99) < write_pct) begin
              load_done = 1'b1;
              load_done_buf = ld_buf;
              load_job = make_code_job(ld_job);
              ld_job.beats = 0;
              ld_job.requests = 0;
              ld_job.started = 0;
              ld_job.restarted = 0;
              ld_job.load_cycle = cycle;
              // Loaded behind a decode that uses another table: the decoding job is the
              // last one that asked for its table
              if (dut.decoding_q) begin
                int n = -1;
                foreach (inflight[i]) if (inflight[i].requests != 0) n = i;
                if (n >= 0 && table_of(
                        inflight[n].job.al, inflight[n].k, inflight[n].bounds
                    ) != table_of(
                        ld_job.job.al, ld_job.k, ld_job.bounds
                    )) begin
                  copies_behind++;
                end
              end
              inflight.push_back(ld_job);
              ld_state = LdIdle;
            end
          end
        endcase
      end

      #1;

      // Table read port: a grant in the request's cycle or, now and then, one cycle later as
      // when the other engine asks first, and the table in the cycle after the grant
      mstop_gnt = 1'b0;
      if (mstop_req_valid) begin
        if (!TableCopy)
          $fatal(1, "table request from a build without early termination or adaptive list");
        if (!dut.dec_start && !port_wait_q) $fatal(1, "table request with no decode start");
        if (port_wait_q || $urandom_range(0, 99) >= port_wait_pct) begin
          mstop_gnt = 1'b1;
          port_requests++;
          port_wait_q = 1'b0;
          rsp_next.steps = file_now[table_of(mstop_req.al, mstop_req.k, bounds_now)];
          rsp_next.gate = gate_now[table_of(mstop_req.al, mstop_req.k, bounds_now)];
          rsp_due = 1'b1;
          // Jobs start in load order, once each. A request held across an abort belongs to
          // no job.
          if (cycle - abort_cycle > 2) begin
            int n = -1;
            foreach (inflight[i]) if (n < 0 && inflight[i].requests == 0) n = i;
            if (n < 0) $fatal(1, "table request with no job waiting for its decode");
            if (mstop_req.al !== inflight[n].job.al || mstop_req.k !== inflight[n].job.k) begin
              $fatal(1, "job %0d: table request for level %0d K %0d", inflight[n].id, mstop_req.al,
                     mstop_req.k);
            end
            inflight[n].requests++;
          end
        end else begin
          port_wait_q = 1'b1;
          port_waits++;
        end
      end else if (port_wait_q) begin
        $fatal(1, "table request withdrawn before its grant");
      end

      // Abort: a result on offer stays, every other job goes back to the queue
      if (abort) begin
        abort_cycle = cycle;
        aborts++;
        if (res_valid) aborts_with_offer++;
        if (at_root) aborts_at_root++;
        requeue(res_valid ? 1 : 0);
      end

      // Decode starts, where the job latches its settings, and second-pass restarts
      if (!abort && dut.dec_start) begin
        decoding_job = null;
        foreach (inflight[i]) begin
          if (decoding_job == null && !inflight[i].started) decoding_job = inflight[i];
        end
        if (decoding_job == null) $fatal(1, "decode start with no job waiting");
        decoding_job.started = 1;
      end
      if (!abort && dut.list_init && !dut.dec_start) begin
        if (decoding_job == null || !decoding_job.started || decoding_job.restarted) begin
          $fatal(1, "second pass with no first pass decoding");
        end
        if (!decoding_job.al)
          $fatal(1, "job %0d: second pass without the adaptive list", decoding_job.id);
        decoding_job.restarted = 1;
        decoding_job.first_cycles = int'(dut.u_ctrl.cycles_q);
      end
      if (dut.decoding_q && dut.u_ctrl.escalated_q && chbuf_wr_valid) second_pass_loads++;

      // Cycles from a decode start to its first list pass, the first use of a threshold
      if (dut.dec_start) begin
        start_cycle  = cycle;
        first_launch = 1;
      end else if (first_launch && dut.list_launch) begin
        first_launch = 0;
        if (cycle - start_cycle < launch_gap_least) launch_gap_least = int'(cycle - start_cycle);
      end
      if (abort) first_launch = 0;

      // Reads and node words on the PEs that the two paths of a list of 2 share
      if (dut.rd && dut.rd_share) begin
        share_reads++;
        if (dut.rd_root) share_root_reads++;
        if (dut.rd_fwd) share_fwd_reads++;
        if (dut.rd_fwd_b) share_fwd_b_reads++;
      end
      if (dut.wr_share && dut.node_cap) share_node_words++;

      if (dut.u_ctrl.res_load_o) check_list();
      if (res_valid && res_ready) check_beat(res);

      if (cycle - last_progress > JobTimeout) $fatal(1, "no result for %0d cycles", JobTimeout);
    end
  endtask

  // ------------------------------------------------------------------
  // Test
  // ------------------------------------------------------------------

  initial begin
    string vectors;
    string grid;
    int unsigned k_step;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("write_pct=%d", write_pct));
    void'($value$plusargs("abort=%d", abort_per_100k));
    void'($value$plusargs("stall=%d", stall_per_mille));
    void'($value$plusargs("crc_hold=%d", crc_hold_per_mille));
    void'($value$plusargs("abort_offer=%d", abort_offer_per_mille));
    void'($value$plusargs("abort_root=%d", abort_root_per_mille));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("port_wait=%d", port_wait_pct));
    void'($value$plusargs("abort_pass=%d", abort_pass_per_mille));
    void'($value$plusargs("resets_second=%d", resets_second_pass));
    void'($value$plusargs("resets_first=%d", resets_first_pass));
    void'($value$plusargs("abort_gate=%d", aborts_gate_wanted));
    serial = $test$plusargs("serial");
    print_cycles = $test$plusargs("print_cycles");

    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors= given");
    read_vectors(vectors, FastNodes);
    if (num_jobs == 0) $fatal(1, "no job of this build in %s", vectors);
    if ($value$plusargs("grid=%s", grid)) begin
      if (!$value$plusargs("k_step=%d", k_step)) k_step = 8;
      read_grid(grid, k_step, $test$plusargs("grid_al"));
    end

    // Resets spread over the run
    for (int i = 1; i <= int'(resets); i++) begin
      reset_after.push_back(i * num_jobs / (resets + 1));
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run();
    repeat (20) @(negedge clk);

    if (res_valid) $fatal(1, "result offered after the last job");
    if (checked_jobs == 0) $fatal(1, "nothing checked");
    if (resets_done != resets + resets_second_pass + resets_first_pass) begin
      $fatal(1, "%0d of %0d resets applied", resets_done,
             resets + resets_second_pass + resets_first_pass);
    end
    if (abort_offer_per_mille != 0 && aborts_with_offer == 0)
      $fatal(1, "no abort met a result on offer");
    if (abort_root_per_mille != 0 && aborts_at_root == 0) $fatal(1, "no abort met a root read");
    if (crc_hold_per_mille != 0 && crc_full_cycles == 0)
      $fatal(1, "hnd_crc's queue never filled in %0d held cycles", crc_hold_cycles);
    if ($test$plusargs("pbch") && pbch_matches == 0) $fatal(1, "no PBCH match checked");
    if ($test$plusargs("g_clip") && (g_clip_high == 0 || g_clip_low == 0))
      $fatal(1, "g never clipped both ways: %0d high, %0d low", g_clip_high, g_clip_low);
    if ($test$plusargs(
            "g_clip_shared"
        ) && (g_clip_shared_high == 0 || g_clip_shared_low == 0)) begin
      $fatal(1, "g never clipped both ways on shared PEs: %0d high, %0d low", g_clip_shared_high,
             g_clip_shared_low);
    end
    // Unused tables are scrambled only for jobs that bring no table file of their own
    if (level_jobs < level_read || (level_read < num_jobs && tables_scrambled == 0)) begin
      $fatal(1, "%0d of %0d jobs with their own table file loaded, %0d tables scrambled",
             level_jobs, level_read, tables_scrambled);
    end
    if (abort_pass_per_mille != 0 && (aborts_short == 0 || aborts_second == 0)) begin
      $fatal(1, "aborts in the first pass %0d, in the second %0d", aborts_short, aborts_second);
    end
    if (resets_second != resets_second_pass) begin
      $fatal(1, "%0d of %0d resets in a second pass", resets_second, resets_second_pass);
    end
    if (resets_first != resets_first_pass) begin
      $fatal(1, "%0d of %0d resets in a first pass", resets_first, resets_first_pass);
    end
    if (aborts_gate != aborts_gate_wanted) begin
      $fatal(1, "%0d of %0d aborts between the passes", aborts_gate, aborts_gate_wanted);
    end
    if ($test$plusargs("al_overlap") && second_pass_loads == 0) begin
      $fatal(1, "no load while a second pass decoded");
    end
    if ($test$plusargs(
            "al_mix"
        ) && (escalated_jobs == 0 || short_results == 0 || al_jobs == checked_jobs ||
              refused_matches == 0 || accepted_matches == 0 || settings_changed == 0)) begin
      $fatal(
          1,
          "adaptive-list mix not reached: %0d escalated, %0d first passes standing, %0d of %0d jobs with the adaptive list, %0d matches refused, %0d accepted, %0d setting changes",
          escalated_jobs, short_results, al_jobs, checked_jobs, refused_matches, accepted_matches,
          settings_changed);
    end
    $display(
        "engine: adaptive list on %0d jobs, %0d escalated, %0d first passes standing, matches %0d accepted %0d refused, %0d setting changes in mid-decode",
        al_jobs, escalated_jobs, short_results, accepted_matches, refused_matches,
        settings_changed);
    $display(
        "engine: %0d cycles loading behind a second pass, aborts %0d in a first pass, %0d between the passes and %0d in a second, resets %0d in a first pass and %0d in a second",
        second_pass_loads, aborts_short, aborts_gate, aborts_second, resets_first, resets_second);
    if (TableCopy && (port_requests == 0 || (port_wait_pct != 0 && port_waits == 0))) begin
      $fatal(1, "%0d table requests, %0d held a cycle", port_requests, port_waits);
    end
    if ($test$plusargs("table_copy") && copies_behind == 0) begin
      $fatal(1, "no job loaded behind a decode of another table");
    end
    $display(
        "engine: %0d loads of jobs with their own table file (%0d in the vectors), %0d unused tables scrambled",
        level_jobs, level_read, tables_scrambled);
    $display(
        "engine: %0d table requests (%0d held a cycle), %0d loads behind a decode of another table",
        port_requests, port_waits, copies_behind);
    $display("engine: first list pass at least %0d cycles after its decode start",
             launch_gap_least);
    $display(
        "engine: %0d cycles with hnd_crc's apply stage held, %0d with its queue full, queue peak %0d",
        crc_hold_cycles, crc_full_cycles, crc_queue_most);
    $display(
        "engine: g clipped %0d times high and %0d times low in written LLRs of live paths, %0d and %0d of them on shared PEs",
        g_clip_high, g_clip_low, g_clip_shared_high, g_clip_shared_low);
    $display(
        "engine: %0d jobs checked (%0d early), %0d matches, %0d lists, %0d aborts (%0d with a result on offer, %0d in a root read), %0d stall cycles (%0d with an event waiting), %0d measurement jobs, %0d resets, %0d cycles",
        checked_jobs, early_jobs, checked_matches, checked_lists, aborts, aborts_with_offer,
        aborts_at_root, stall_cycles, stalled_events, perf_jobs, resets_done, cycle);
    $display("engine: %0d PBCH matches", pbch_matches);
    $display(
        "engine: %0d shared reads (%0d at the root, %0d forwarded, %0d with the b half forwarded), %0d shared node words",
        share_reads, share_root_reads, share_fwd_reads, share_fwd_b_reads, share_node_words);
    if ($test$plusargs("shared_pes") && (share_reads == 0 || share_root_reads == 0 ||
                                         share_fwd_reads == 0 || share_fwd_b_reads == 0 ||
                                         share_node_words == 0)) begin
      $fatal(1, "the shared PEs were not exercised");
    end

    // Decode budget, judged after every other check
    if (grid != "") begin
      if (budget_jobs == 0) $fatal(1, "no N = 512 decode measured");
      $display("measure: %0d decodes of N = 512, worst %0d cycles (K = %0d, E = %0d), limit %0d",
               budget_jobs, budget_worst, budget_worst_k, budget_worst_e, DecodeCycleLimit);
      if (short_passes != 0) begin
        $display("measure: %0d L = %0d passes of N = 512, worst %0d cycles (K = %0d), limit %0d",
                 short_passes, ShortListSize, short_worst, short_worst_k, ShortPassLimit);
      end
      $display("measure: %0d L = %0d passes of N = 512, worst %0d cycles (K = %0d), limit %0d",
               full_passes, ListSize, full_worst, full_worst_k, FullPassLimit);
      if (budget_over != 0 && short_passes == 0) begin
        $fatal(1, "budget miss: %0d decodes of N = 512 over the limit of %0d cycles",
               budget_over, DecodeCycleLimit);
      end
      if (short_over != 0 || full_over != 0) begin
        $fatal(
            1,
            "budget miss: passes of N = 512 over their limit: %0d of L = %0d over %0d, %0d of L = %0d over %0d",
            short_over, ShortListSize, ShortPassLimit, full_over, ListSize, FullPassLimit);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(longint'(Period) * WatchdogCycles);
    $fatal(1, "watchdog");
  end

endmodule
