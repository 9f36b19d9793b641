// Code construction with an eight-entry descriptor cache
//
// A job is looked up by (K, E) in eight cached descriptors. On a miss we pick a free
// entry that no job in hand uses, derive n and the rate-matching mode in three set-up
// cycles, and scan the reliability ROM from its most reliable end, eight entries a
// cycle, marking the first K positions that are below N and not pre-frozen. Since the
// ROM word of a scan cycle is known, each mask bit is wired to its own word and lane
// rather than decoded from a scanned position. One job waits at the output for
// hnd_ratercv while the next one is looked up or built.
`include "hnd_assert.svh"

module hnd_code
  import hnd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input  logic job_valid_i,
    output logic job_ready_o,
    input  job_t job_i,

    output logic      cjob_valid_o,
    input  logic      cjob_ready_i,
    output code_job_t cjob_o
);

  localparam int unsigned CacheW = $clog2(CodeCacheDepth);
  localparam int unsigned SubBlocks = hnd_tables_pkg::SubblockLen;
  localparam int unsigned SubBlockW = $clog2(SubBlocks);
  localparam int unsigned ShiftW = 3;
  localparam int unsigned OffsetW = NMaxLog - SubBlockW;
  localparam int unsigned RomLanes = hnd_tables_pkg::RelLanes;
  localparam int unsigned LaneCountW = $clog2(RomLanes + 1);
  localparam int unsigned RelW = hnd_tables_pkg::RelW;
  localparam int unsigned RelWords = hnd_tables_pkg::RelWords;
  localparam int unsigned RelWordW = hnd_tables_pkg::RelWordW;
  localparam int unsigned LogW = 4;
  localparam int unsigned BoundW = NMaxLog + 1;
  localparam int unsigned WideW = 16;

  typedef enum logic [2:0] {
    PendIdle,
    PendLookup,
    PendSize,
    PendMode,
    PendBlocks,
    PendScan,
    PendReady
  } pend_state_e;

  // ceil(log2 x) for x >= 1
  function automatic logic [LogW-1:0] ceil_log2(logic [EW-1:0] x);
    logic [  EW-1:0] below;
    logic [LogW-1:0] result;
    below  = x - EW'(1);
    result = '0;
    for (int b = 0; b < EW; b++) begin
      if (below[b]) begin
        result = LogW'(b + 1);
      end
    end
    return result;
  endfunction

  // Descriptor cache
  logic        [CodeCacheDepth-1:0]           entry_valid_q;
  logic        [CodeCacheDepth-1:0][  KW-1:0] entry_k_q;
  logic        [CodeCacheDepth-1:0][  EW-1:0] entry_e_q;
  logic        [CodeCacheDepth-1:0][LogW-1:0] entry_n_q;
  rm_mode_e    [CodeCacheDepth-1:0]           entry_mode_q;
  logic        [CodeCacheDepth-1:0][NMax-1:0] entry_mask_q;
  logic        [        CacheW-1:0]           repl_q;

  // Job in hand and job at the output
  pend_state_e                                pend_state_q;
  pend_state_e                                pend_state_d;
  job_t                                       pend_job_q;
  logic        [        CacheW-1:0]           pend_idx_q;
  logic                                       out_valid_q;
  job_t                                       out_job_q;
  logic        [        CacheW-1:0]           out_idx_q;

  // Set-up registers
  logic        [          LogW-1:0]           ceil_e_q;
  logic        [          LogW-1:0]           ceil_k_q;
  logic                                       low_rate_q;
  logic        [          LogW-1:0]           n_q;
  rm_mode_e                                   mode_q;
  logic        [        BoundW-1:0]           bound_q;
  logic        [        BoundW-1:0]           low_q;
  logic        [        ShiftW-1:0]           shift_q;
  logic        [     SubBlocks-1:0]           full_q;
  logic        [     SubBlocks-1:0]           part_q;
  logic        [       OffsetW-1:0]           part_off_q;

  // Scan pipeline
  logic                                       issue_q;
  logic        [      RelWordW-1:0]           word_q;
  logic                                       rom_valid_q;
  logic        [      RomLanes-1:0][RelW-1:0] rom_data;
  logic                                       class_valid_q;
  logic        [      RomLanes-1:0]           kept_q;
  logic                                       sel_valid_q;
  logic        [      RomLanes-1:0]           sel_q;
  logic        [            KW-1:0]           remaining_q;
  // Words with no position below NMax drive no mark
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      RelWords-1:0]           sel_word_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                       abort;
  logic                                       out_free;
  logic                                       move;
  logic                                       cjob_fire;
  logic                                       job_fire;
  logic        [CodeCacheDepth-1:0]           match;
  logic                                       hit;
  logic        [        CacheW-1:0]           hit_idx;
  logic        [CodeCacheDepth-1:0]           in_use;
  logic        [        CacheW-1:0]           victim;
  logic                                       miss;
  logic                                       scan_done;

  assign abort = abort_i;
  assign job_ready_o = (pend_state_q == PendIdle) && !abort;
  assign job_fire = job_valid_i && job_ready_o;
  assign cjob_fire = cjob_valid_o && cjob_ready_i;
  assign out_free = !out_valid_q || cjob_ready_i;
  assign move = (pend_state_q == PendReady) && out_free;

  // Lookup
  always_comb begin
    match   = '0;
    hit_idx = '0;
    for (int c = 0; c < CodeCacheDepth; c++) begin
      match[c] = entry_valid_q[c] && (entry_k_q[c] == pend_job_q.k)
                 && (entry_e_q[c] == pend_job_q.e);
      if (match[c]) begin
        hit_idx = CacheW'(c);
      end
    end
  end

  assign hit  = |match;
  assign miss = (pend_state_q == PendLookup) && !hit;

  // An entry is in use from its lookup until its job has left for rate recovery.
  always_comb begin
    for (int c = 0; c < CodeCacheDepth; c++) begin
      in_use[c] = (out_valid_q && (out_idx_q == CacheW'(c)))
                  || ((pend_state_q == PendReady) && (pend_idx_q == CacheW'(c)));
    end
  end

  // Victim: a free entry first, else the replacement pointer or the entry after it
  always_comb begin
    logic found;
    found = 1'b0;
    if (in_use[repl_q]) begin
      victim = repl_q + CacheW'(1);
    end else begin
      victim = repl_q;
    end
    for (int c = 0; c < CodeCacheDepth; c++) begin
      if (!entry_valid_q[c] && !found) begin
        victim = CacheW'(c);
        found  = 1'b1;
      end
    end
  end

  // Mother code size
  logic [LogW-1:0] ceil_e_d;
  logic [LogW-1:0] ceil_k_d;
  logic            low_rate_d;
  logic [LogW-1:0] n_d;

  always_comb begin
    ceil_e_d   = ceil_log2(pend_job_q.e);
    ceil_k_d   = ceil_log2(EW'(pend_job_q.k));
    low_rate_d = (WideW'(pend_job_q.k) << 4) < (WideW'(pend_job_q.e) * WideW'(9));
  end

  always_comb begin
    logic [WideW-1:0] e_times8;
    logic [WideW-1:0] half_limit;
    logic [ LogW-1:0] n1;
    logic [ LogW-1:0] n2;
    logic [ LogW-1:0] n_min;
    e_times8   = WideW'(pend_job_q.e) << 3;
    half_limit = (ceil_e_q == '0) ? '0 : (WideW'(9) << (ceil_e_q - LogW'(1)));
    if ((ceil_e_q != '0) && (e_times8 <= half_limit) && low_rate_q) begin
      n1 = ceil_e_q - LogW'(1);
    end else begin
      n1 = ceil_e_q;
    end
    n2    = ceil_k_q + LogW'(3);
    n_min = (n1 < n2) ? n1 : n2;
    if (n_min > LogW'(NMaxLog)) begin
      n_min = LogW'(NMaxLog);
    end
    n_d = (n_min < LogW'(NMinLog)) ? LogW'(NMinLog) : n_min;
  end

  // Mode and pre-frozen bounds
  rm_mode_e              mode_d;
  logic     [BoundW-1:0] bound_d;
  logic     [BoundW-1:0] low_d;

  always_comb begin
    logic [WideW-1:0] big_n;
    logic [WideW-1:0] e_wide;
    logic [WideW-1:0] k_wide;
    big_n   = WideW'(1) << n_q;
    e_wide  = WideW'(pend_job_q.e);
    k_wide  = WideW'(pend_job_q.k);
    bound_d = '0;
    low_d   = '0;
    if (e_wide >= big_n) begin
      mode_d = ModeRepeat;
    end else if ((k_wide << 4) <= ((e_wide << 3) - e_wide)) begin
      mode_d  = ModePuncture;
      bound_d = BoundW'(big_n - e_wide);
      if ((e_wide << 2) >= (big_n << 1) + big_n) begin
        low_d = BoundW'(((big_n << 1) + big_n - (e_wide << 1) + WideW'(3)) >> 2);
      end else begin
        low_d = BoundW'(((big_n << 3) + big_n - (e_wide << 2) + WideW'(15)) >> 4);
      end
    end else begin
      mode_d  = ModeShorten;
      bound_d = BoundW'(e_wide);
    end
  end

  // Pre-frozen sub-blocks in closed form: J maps sub-block b of m onto sub-block P(b).
  logic [SubBlocks-1:0] full_d;
  logic [SubBlocks-1:0] part_d;
  logic [  OffsetW-1:0] part_off_d;

  always_comb begin
    logic [SubBlockW-1:0] bound_block;
    bound_block = SubBlockW'(bound_q >> shift_q);
    part_off_d  = OffsetW'(bound_q & ((BoundW'(1) << shift_q) - BoundW'(1)));
    full_d      = '0;
    part_d      = '0;
    for (int b = 0; b < SubBlocks; b++) begin
      if (mode_q == ModePuncture) begin
        full_d[hnd_tables_pkg::subblock(SubBlockW'(b))] = SubBlockW'(b) < bound_block;
      end else if (mode_q == ModeShorten) begin
        full_d[hnd_tables_pkg::subblock(SubBlockW'(b))] = SubBlockW'(b) > bound_block;
      end
      if (mode_q != ModeRepeat) begin
        part_d[hnd_tables_pkg::subblock(SubBlockW'(b))] = SubBlockW'(b) == bound_block;
      end
    end
  end

  // Reliability ROM, most reliable word first
  logic rom_req;

  assign rom_req = issue_q && (pend_state_q == PendScan) && !abort;

  hnd_reliability_rom u_rom (
      .clk_i  (clk_i),
      .req_i  (rom_req),
      .addr_i (word_q),
      .rdata_o(rom_data)
  );

  // Classify: below N and not pre-frozen
  logic [RomLanes-1:0] kept_d;

  always_comb begin
    for (int j = 0; j < RomLanes; j++) begin
      logic [     RelW-1:0] value;
      logic [SubBlockW-1:0] block;
      logic [  OffsetW-1:0] offset;
      logic                 in_range;
      logic                 part_frozen;
      logic                 frozen;
      value       = rom_data[j];
      in_range    = (value >> n_q) == '0;
      block       = SubBlockW'(value >> shift_q);
      offset      = OffsetW'(value & ((RelW'(1) << shift_q) - RelW'(1)));
      part_frozen = (mode_q == ModePuncture) ? (offset < part_off_q) : (offset >= part_off_q);
      frozen      = full_q[block] || (part_q[block] && part_frozen) || (value < RelW'(low_q));
      kept_d[j]   = in_range && !frozen;
    end
  end

  // Select: the first K kept entries, lane 7 being the most reliable
  logic [RomLanes-1:0] sel_d;
  logic [KW-1:0]    remaining_d;

  always_comb begin
    logic [LaneCountW-1:0] ahead;
    ahead = '0;
    sel_d = '0;
    for (int j = RomLanes - 1; j >= 0; j--) begin
      if (kept_q[j]) begin
        sel_d[j] = KW'(ahead) < remaining_q;
        ahead = ahead + LaneCountW'(1);
      end
    end
    remaining_d = remaining_q - KW'($countones(sel_d));
  end

  // Mask bits set by the selected lanes
  //
  // Q is a permutation, so every position below NMax has exactly one (word, lane) and
  // its mark is a two-input AND of the one-hot word and the lane's select.
  logic [NMax-1:0] marks;

  for (genvar w = 0; w < RelWords; w++) begin : g_word
    localparam logic [RomLanes*RelW-1:0] Word = hnd_tables_pkg::reliability_word(RelWordW'(w));
    for (genvar j = 0; j < RomLanes; j++) begin : g_lane
      localparam logic [RelW-1:0] Position = Word[RelW*j+:RelW];
      if (Position < RelW'(NMax)) begin : g_mark
        assign marks[NMaxLog'(Position)] = sel_word_q[w] && sel_q[j];
      end
    end
  end

  assign scan_done = (pend_state_q == PendScan) && !issue_q && !rom_valid_q
                     && !class_valid_q && !sel_valid_q;

  // Job states
  always_comb begin
    pend_state_d = pend_state_q;
    unique case (pend_state_q)
      PendIdle: begin
        if (job_fire) begin
          pend_state_d = PendLookup;
        end
      end
      PendLookup: begin
        pend_state_d = hit ? PendReady : PendSize;
      end
      PendSize: pend_state_d = PendMode;
      PendMode: pend_state_d = PendBlocks;
      PendBlocks: pend_state_d = PendScan;
      PendScan: begin
        if (scan_done) begin
          pend_state_d = PendReady;
        end
      end
      PendReady: begin
        if (move) begin
          pend_state_d = PendIdle;
        end
      end
      default: pend_state_d = PendIdle;
    endcase
    if (abort) begin
      pend_state_d = PendIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_state_q  <= PendIdle;
      out_valid_q   <= 1'b0;
      entry_valid_q <= '0;
      repl_q        <= '0;
      issue_q       <= 1'b0;
      rom_valid_q   <= 1'b0;
      class_valid_q <= 1'b0;
      sel_valid_q   <= 1'b0;
      kept_q        <= '0;
      sel_q         <= '0;
      remaining_q   <= '0;
      word_q        <= '0;
      sel_word_q    <= '0;
      pend_idx_q    <= '0;
      out_idx_q     <= '0;
    end else begin
      pend_state_q <= pend_state_d;

      // Output register
      if (abort) begin
        out_valid_q <= 1'b0;
      end else if (move) begin
        out_valid_q <= 1'b1;
        out_idx_q   <= pend_idx_q;
      end else if (cjob_fire) begin
        out_valid_q <= 1'b0;
      end

      // Lookup result
      if (pend_state_q == PendLookup && !abort) begin
        if (hit) begin
          pend_idx_q <= hit_idx;
        end else begin
          pend_idx_q            <= victim;
          entry_valid_q[victim] <= 1'b0;
          if (entry_valid_q[victim]) begin
            repl_q <= victim + CacheW'(1);
          end
        end
      end

      // Scan issue
      if (abort) begin
        issue_q <= 1'b0;
      end else if (pend_state_q == PendBlocks) begin
        issue_q     <= 1'b1;
        word_q      <= RelWordW'(RelWords - 1);
        remaining_q <= pend_job_q.k;
      end else if (rom_req) begin
        word_q <= word_q - RelWordW'(1);
        if (word_q == '0 || remaining_q == '0) begin
          issue_q <= 1'b0;
        end
      end

      // Word at the select stage, one-hot. The scan issues words in descending
      // order with no gap, so one shift per selected word keeps it aligned.
      if (sel_valid_q) begin
        sel_word_q <= sel_word_q >> 1;
      end
      if (pend_state_q == PendBlocks) begin
        sel_word_q <= RelWords'(1) << (RelWords - 1);
      end

      // Scan pipeline
      rom_valid_q   <= rom_req;
      class_valid_q <= rom_valid_q && !abort;
      sel_valid_q   <= class_valid_q && !abort;
      kept_q        <= (rom_valid_q && !abort) ? kept_d : '0;
      sel_q         <= (class_valid_q && !abort) ? sel_d : '0;
      if (class_valid_q && !abort) begin
        remaining_q <= remaining_d;
      end

      // Finished descriptor
      if (scan_done && !abort) begin
        entry_valid_q[pend_idx_q] <= 1'b1;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (job_fire) begin
      pend_job_q <= job_i;
    end
    if (move) begin
      out_job_q <= pend_job_q;
    end

    if (pend_state_q == PendLookup) begin
      ceil_e_q   <= ceil_e_d;
      ceil_k_q   <= ceil_k_d;
      low_rate_q <= low_rate_d;
      // An abort in this cycle leaves the victim valid, so its contents must stay
      if (miss && !abort) begin
        entry_k_q[victim] <= pend_job_q.k;
        entry_e_q[victim] <= pend_job_q.e;
      end
    end
    if (pend_state_q == PendSize) begin
      n_q     <= n_d;
      shift_q <= ShiftW'(n_d - LogW'(NMinLog));
    end
    if (pend_state_q == PendMode) begin
      mode_q  <= mode_d;
      bound_q <= bound_d;
      low_q   <= low_d;
    end
    if (pend_state_q == PendBlocks) begin
      full_q                   <= full_d;
      part_q                   <= part_d;
      part_off_q               <= part_off_d;
      entry_n_q[pend_idx_q]    <= n_q;
      entry_mode_q[pend_idx_q] <= mode_q;
    end

    // Masks, entry by entry. Indexing the entry by pend_idx_q would read it back
    // through a second 512-bit mux.
    for (int c = 0; c < CodeCacheDepth; c++) begin
      if (miss && !abort && (victim == CacheW'(c))) begin
        entry_mask_q[c] <= '0;
      end else if (sel_valid_q && (pend_state_q == PendScan) && (pend_idx_q == CacheW'(c))) begin
        entry_mask_q[c] <= entry_mask_q[c] | marks;
      end
    end
  end

  // Output
  assign cjob_valid_o     = out_valid_q;
  assign cjob_o.job       = out_job_q;
  assign cjob_o.n_log     = entry_n_q[out_idx_q];
  assign cjob_o.mode      = entry_mode_q[out_idx_q];
  assign cjob_o.info_mask = entry_mask_q[out_idx_q];

  // Handshakes; an abort may drop either side
  `HND_ASSERT(JobHold_A, job_valid_i && !job_ready_o && !abort |=> abort || job_valid_i)
  `HND_ASSERT(JobStable_A, job_valid_i && !job_ready_o && !abort |=> abort || $stable(job_i))
  `HND_ASSERT(CjobHold_A, cjob_valid_o && !cjob_ready_i && !abort |=> cjob_valid_o)
  `HND_ASSERT(CjobStable_A, cjob_valid_o && !cjob_ready_i && !abort |=> $stable(cjob_o))
  `HND_ASSERT_KNOWN(JobReadyKnown_A, job_ready_o)
  `HND_ASSERT_KNOWN(CjobValidKnown_A, cjob_valid_o)
  `HND_ASSERT_KNOWN(StateKnown_A, pend_state_q)

  // Invariants
  `HND_ASSERT(OutEntryValid_A, cjob_valid_o |-> entry_valid_q[out_idx_q])
  `HND_ASSERT(OutMaskWeight_A, cjob_valid_o |-> $countones(cjob_o.info_mask) == int'(cjob_o.job.k))
  `HND_ASSERT(VictimFree_A, miss |-> !in_use[victim])
  `HND_ASSERT(ScanComplete_A, scan_done |-> remaining_q == '0)
  `HND_ASSERT(SelWordOne_A, sel_valid_q && (pend_state_q == PendScan) |-> $onehot(sel_word_q))
  `HND_ASSERT(LookupOne_A, pend_state_q == PendLookup |-> $onehot0(match))

  // Test plan cover points
  `HND_COVER(CacheHit_C, (pend_state_q == PendLookup) && hit)
  `HND_COVER(CacheMiss_C, miss)
  `HND_COVER(ModeRepeat_C, cjob_fire && (cjob_o.mode == ModeRepeat))
  `HND_COVER(ModePuncture_C, cjob_fire && (cjob_o.mode == ModePuncture))
  `HND_COVER(ModeShorten_C, cjob_fire && (cjob_o.mode == ModeShorten))

endmodule
