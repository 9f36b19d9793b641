// Testbench of the CRC unit: model traces, self-encoded codewords and random lists
`timescale 1ns / 100ps

module tb_crc;
  import hnd_pkg::*;

  localparam logic [CrcLen-1:0] Crc24cPoly = 24'hB2B117;
  localparam longint unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned WaitCycles = 20_000;
  localparam int unsigned PatternLen = 164;

  // Measured limits of the timing phase, judged at the end of the test
  localparam real MaxCyclesPerEvent = 1.05;
  localparam int unsigned MaxFinalLatency = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic et_enable = 1'b0;
  logic evt_valid = 1'b0;
  logic evt_ready;
  crc_evt_t evt;
  logic all_failed;
  logic [ListSize-1:0] failed;
  logic final_valid;
  logic final_ready = 1'b0;
  crc_final_t final_res;
  logic idle;

  always #1 clk = ~clk;

  hnd_crc #(
      .EarlyTerm(1'b1)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .et_enable_i  (et_enable),
      .evt_valid_i  (evt_valid),
      .evt_ready_o  (evt_ready),
      .evt_i        (evt),
      .all_failed_o (all_failed),
      .failed_o     (failed),
      .final_valid_o(final_valid),
      .final_ready_i(final_ready),
      .final_o      (final_res),
      .idle_o       (idle)
  );

  // ------------------------------------------------------------------
  // Cycle count and watchdog
  // ------------------------------------------------------------------

  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // ------------------------------------------------------------------
  // Jobs and expectations
  // ------------------------------------------------------------------

  class job_c;
    string tag;
    bit et;
    crc_evt_t evts[$];
    bit has_final;
    crc_final_t fin;
    logic [ListSize-1:0] marks;
    bit all_failed;
    logic [ListSize-1:0] step_marks[$];
    bit step_all_failed[$];
    int flush_at = -1;
    int reset_at = -1;
    bit flush_final;
  endclass

  job_c final_expect[$];
  int unsigned checks = 0;
  int unsigned finals_checked = 0;
  int unsigned matches_seen = 0;
  int unsigned early_seen = 0;
  int unsigned gap_pct = 20;
  int unsigned ready_pct = 70;
  bit hold_ready = 0;
  int unsigned finals_flushed = 0;
  int unsigned pbch_matches = 0;
  int unsigned pbch_jobs = 0;

  // ------------------------------------------------------------------
  // Independent CRC24C and interleaver
  // ------------------------------------------------------------------

  // x^d mod g(x) by repeated shifting
  function automatic logic [CrcLen-1:0] column(int d);
    logic [CrcLen-1:0] v;
    v = 24'h1;
    for (int i = 0; i < d; i++) begin
      v = v[CrcLen-1] ? ((v << 1) ^ Crc24cPoly) : (v << 1);
    end
    return v;
  endfunction

  // Input interleaver Pi_K(k), TS 38.212 section 5.3.1.1
  function automatic void interleaver(int k, ref int pi[$]);
    pi.delete();
    for (int t = 0; t < PatternLen; t++) begin
      int v;
      v = int'(hnd_tables_pkg::interleave(8'(t)));
      if (v >= PatternLen - k) begin
        pi.push_back(v - (PatternLen - k));
      end
    end
  endfunction

  // Codeword c[0..K-1]: payload, then CRC24C. A DCI takes the CRC over 24 ones and the payload
  // and scrambles the last 16 bits with the RNTI, a PBCH over the payload alone.
  function automatic void encode(int a, logic [AMax-1:0] payload, logic [RntiW-1:0] rnti,
                                 ref bit c[$], input bit pbch = 0);
    logic [CrcLen-1:0] reg24;
    reg24 = '0;
    c.delete();
    for (int i = 0; i < CrcLen + a; i++) begin
      bit b;
      bit fb;
      if (pbch && i < CrcLen) continue;
      b = (i < CrcLen) ? 1'b1 : payload[i-CrcLen];
      fb = b ^ reg24[CrcLen-1];
      reg24 = reg24 << 1;
      if (fb) reg24 = reg24 ^ Crc24cPoly;
    end
    for (int i = 0; i < a; i++) c.push_back(payload[i]);
    for (int j = 0; j < CrcLen; j++) begin
      bit p;
      p = reg24[CrcLen-1-j];
      if (!pbch && j >= CrcLen - RntiW) p = p ^ rnti[CrcLen-1-j];
      c.push_back(p);
    end
  endfunction

  // ------------------------------------------------------------------
  // Reference state of the list, one bit at a time
  // ------------------------------------------------------------------

  logic [CrcLen-1:0] ref_col[KMax+CrcLen];
  logic [ListSize-1:0][CrcLen-1:0] ref_syn;
  logic [ListSize-1:0][NumHyps-1:0] ref_mask;
  logic [ListSize-1:0] ref_fail;
  logic [ListSize-1:0][AMax-1:0] ref_pay;
  logic [ListSize-1:0] ref_active;
  int ref_k;
  int ref_bit;
  int ref_pi[$];
  bit ref_et;
  logic [NumRntis-1:0][RntiW-1:0] ref_rnti;
  logic [NumRntis-1:0] ref_valid;
  logic [NumHyps-1:0][CrcLen-1:0] ref_expect;
  bit ref_dci;
  bit ref_pbch;

  // Syndromes start at zero. RNTI hypothesis r expects the ones term xor the RNTI, the PBCH
  // hypothesis expects zero.
  function automatic void ref_start(int k, bit et, logic [NumRntis-1:0][RntiW-1:0] rnti,
                                    logic [NumRntis-1:0] valid, bit dci = 1, bit pbch = 0);
    logic [CrcLen-1:0] ones;
    ref_k = k;
    ref_et = et;
    ref_rnti = rnti;
    ref_valid = valid;
    ref_dci = dci;
    ref_pbch = pbch;
    ref_bit = 0;
    interleaver(k, ref_pi);
    ones = '0;
    for (int d = k; d < k + CrcLen; d++) ones = ones ^ ref_col[d];
    for (int r = 0; r < NumRntis; r++) ref_expect[r] = ones ^ {8'h00, rnti[r]};
    ref_expect[PbchHyp] = '0;
    ref_active = 8'h01;
    ref_fail = '0;
    ref_syn[0] = '0;
    ref_mask[0] = {pbch, dci ? valid : 8'h00};
    ref_pay[0] = '0;
  endfunction

  function automatic void ref_apply(int s, bit b);
    int p;
    int a;
    p = ref_pi[ref_bit];
    a = ref_k - CrcLen;
    if (b) begin
      ref_syn[s] = ref_syn[s] ^ ref_col[ref_k-1-p];
      if (p < a) ref_pay[s][p] = 1'b1;
    end
    if (ref_et && p >= a) begin
      int d;
      d = CrcLen - 1 - (p - a);
      for (int h = 0; h < NumHyps; h++) begin
        if (ref_expect[h][d] != ref_syn[s][d]) ref_mask[s][h] = 1'b0;
      end
      if (ref_mask[s] == '0) ref_fail[s] = 1'b1;
    end
  endfunction

  function automatic void ref_fork(logic [ListSize-1:0] active,
                                   logic [ListSize-1:0][SlotW-1:0] parent,
                                   logic [ListSize-1:0] bits, bit count);
    logic [ListSize-1:0][CrcLen-1:0] syn;
    logic [ListSize-1:0][NumHyps-1:0] mask;
    logic [ListSize-1:0] fail;
    logic [ListSize-1:0][AMax-1:0] pay;
    syn  = ref_syn;
    mask = ref_mask;
    fail = ref_fail;
    pay  = ref_pay;
    for (int s = 0; s < ListSize; s++) begin
      ref_syn[s]  = syn[parent[s]];
      ref_mask[s] = mask[parent[s]];
      ref_fail[s] = active[s] && fail[parent[s]];
      ref_pay[s]  = pay[parent[s]];
    end
    ref_active = active;
    if (count) begin
      for (int s = 0; s < ListSize; s++) if (active[s]) ref_apply(s, bits[s]);
      ref_bit++;
    end
  endfunction

  function automatic void ref_bits(logic [ListSize-1:0][ListSize-1:0] bits, int count);
    for (int t = 0; t < count; t++) begin
      for (int s = 0; s < ListSize; s++) if (ref_active[s]) ref_apply(s, bits[s][t]);
      ref_bit++;
    end
  endfunction

  function automatic bit ref_all_failed();
    return (ref_active != '0) && ((ref_active & ~ref_fail) == '0);
  endfunction

  function automatic crc_final_t ref_final(logic [ListSize-1:0][PmW-1:0] metric);
    crc_final_t f;
    f = '0;
    for (int r = 0; r < NumHyps; r++) begin
      bit first;
      int win;
      if (r == PbchHyp) begin
        first = ref_pbch;
      end else begin
        first = ref_dci && ref_valid[r];
        for (int q = 0; q < r; q++) begin
          if (ref_valid[q] && ref_rnti[q] == ref_rnti[r]) first = 0;
        end
      end
      if (!first) continue;
      win = -1;
      for (int s = 0; s < ListSize; s++) begin
        if (ref_active[s] && !ref_fail[s] && ref_syn[s] == ref_expect[r]) begin
          if (win < 0 || metric[s] < metric[win]) win = s;
        end
      end
      if (win < 0) continue;
      f.match[r] = 1'b1;
      f.path[r] = SlotW'(win);
      f.metric[r] = metric[win];
      f.payload[r] = ref_pay[win];
      begin
        int best;
        best = -1;
        for (int s = 0; s < ListSize; s++) begin
          if (s != win && ref_active[s] && (best < 0 || metric[s] < best)) best = metric[s];
        end
        if (best < 0) f.margin[r] = PmW'(PmMax);
        else if (best < metric[win]) f.margin[r] = '0;
        else f.margin[r] = PmW'(best - metric[win]);
      end
    end
    return f;
  endfunction

  // ------------------------------------------------------------------
  // Event driver
  // ------------------------------------------------------------------

  // Driver tasks start and end half a cycle after a falling edge, where the unit's
  // outputs are settled and a drive lands before the next rising edge
  task automatic next_cycle();
    @(negedge clk);
    #0.5;
  endtask

  task automatic send(crc_evt_t e, output longint unsigned accepted_at);
    int unsigned waited;
    if ($urandom_range(99) < gap_pct) begin
      repeat ($urandom_range(1, 4)) next_cycle();
    end
    evt = e;
    evt_valid = 1'b1;
    waited = 0;
    while (!evt_ready) begin
      next_cycle();
      waited++;
      if (waited > WaitCycles) $fatal(1, "event not accepted within %0d cycles", WaitCycles);
    end
    @(posedge clk);
    accepted_at = cycle;
    next_cycle();
    evt_valid = 1'b0;
    evt = crc_evt_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
  endtask

  task automatic wait_idle(string what);
    int unsigned waited;
    waited = 0;
    while (!(idle && !final_valid && final_expect.size() == 0)) begin
      next_cycle();
      waited++;
      if (waited > WaitCycles) $fatal(1, "%s: unit not idle within %0d cycles", what, WaitCycles);
    end
  endtask

  // Unit empty after a flush or a reset
  task automatic check_cleared(string what);
    if (!idle || final_valid || failed !== '0 || all_failed !== 1'b0) begin
      $fatal(1, "%s: state left behind (idle %0b final_valid %0b failed %02h all_failed %0b)",
             what, idle, final_valid, failed, all_failed);
    end
    checks++;
  endtask

  task automatic do_flush();
    wait_final_drained();
    flush = 1'b1;
    next_cycle();
    flush = 1'b0;
    check_cleared("flush");
  endtask

  // Reset in mid-job; the next job starts in the first cycle after it
  task automatic do_reset();
    wait_final_drained();
    rst_n = 1'b0;
    repeat ($urandom_range(1, 3)) next_cycle();
    rst_n = 1'b1;
    check_cleared("reset");
    if (!evt_ready) $fatal(1, "reset: event port not ready in the first cycle");
  endtask

  task automatic wait_final_drained();
    int unsigned waited;
    waited = 0;
    while (final_expect.size() != 0 || final_valid) begin
      next_cycle();
      waited++;
      if (waited > WaitCycles)
        $fatal(1, "final result not delivered within %0d cycles", WaitCycles);
    end
  endtask

  // Sends one job; returns the cycles of its first and last accepted events
  task automatic run_job(job_c job, output longint unsigned first_at,
                         output longint unsigned last_at);
    longint unsigned at;
    first_at = 0;
    last_at  = 0;
    if (et_enable !== job.et) begin
      wait_idle({job.tag, " (et switch)"});
      et_enable = job.et;
    end
    if (job.flush_final) begin
      wait_final_drained();
      hold_ready = 1'b1;
    end
    if (job.has_final) final_expect.push_back(job);
    foreach (job.evts[i]) begin
      if (i == job.flush_at) begin
        if (job.has_final) void'(final_expect.pop_back());
        do_flush();
        return;
      end
      if (i == job.reset_at) begin
        if (job.has_final) void'(final_expect.pop_back());
        do_reset();
        return;
      end
      send(job.evts[i], at);
      if (i == 0) first_at = at;
      last_at = at;

      // Marks in mid-job, once the event has been applied
      if (i < job.step_marks.size() && $urandom_range(7) == 0) begin
        int unsigned waited;
        waited = 0;
        while (!idle) begin
          next_cycle();
          waited++;
          if (waited > WaitCycles) $fatal(1, "%s: unit not idle in mid-job", job.tag);
        end
        if (failed !== job.step_marks[i] || all_failed !== job.step_all_failed[i]) begin
          $fatal(1, "%s: after event %0d marks %02h all_failed %0b, expected %02h %0b", job.tag, i,
                 failed, all_failed, job.step_marks[i], job.step_all_failed[i]);
        end
        checks++;
      end
    end
    // A flush drops a result that is waiting for its ready
    if (job.flush_final) begin
      int unsigned waited;
      waited = 0;
      while (!final_valid) begin
        next_cycle();
        waited++;
        if (waited > WaitCycles) $fatal(1, "%s: no final result to flush", job.tag);
      end
      repeat ($urandom_range(3)) next_cycle();
      void'(final_expect.pop_back());
      flush = 1'b1;
      next_cycle();
      flush = 1'b0;
      hold_ready = 1'b0;
      check_cleared("flush of a final result");
      finals_flushed++;
    end
    if (!job.has_final) begin
      wait_idle(job.tag);
      if (failed !== job.marks || all_failed !== job.all_failed) begin
        $fatal(1, "%s: marks %02h all_failed %0b, expected %02h %0b", job.tag, failed, all_failed,
               job.marks, job.all_failed);
      end
      checks++;
      early_seen++;
      if ($urandom_range(1)) do_flush();
    end
  endtask

  // ------------------------------------------------------------------
  // Final result checker with random ready delays
  // ------------------------------------------------------------------

  initial begin
    int unsigned delay;
    delay = 0;
    forever begin
      @(negedge clk);
      #0.5;
      if (!rst_n) begin
        final_ready = 1'b0;
      end else if (final_valid) begin
        if (hold_ready) begin
          final_ready = 1'b0;
        end else if (delay == 0) begin
          job_c job;
          if (final_expect.size() == 0) $fatal(1, "unexpected final result at cycle %0d", cycle);
          job = final_expect.pop_front();
          if (final_res !== job.fin) begin
            for (int r = 0; r < NumHyps; r++) begin
              $display("r%0d got match %0b path %0d metric %0d margin %0d payload %035h", r,
                       final_res.match[r], final_res.path[r], final_res.metric[r],
                       final_res.margin[r], final_res.payload[r]);
              $display("r%0d exp match %0b path %0d metric %0d margin %0d payload %035h", r,
                       job.fin.match[r], job.fin.path[r], job.fin.metric[r], job.fin.margin[r],
                       job.fin.payload[r]);
            end
            $fatal(1, "%s: final result differs", job.tag);
          end
          if (failed !== job.marks || all_failed !== job.all_failed) begin
            $fatal(1, "%s: marks %02h all_failed %0b at the final, expected %02h %0b", job.tag,
                   failed, all_failed, job.marks, job.all_failed);
          end
          checks++;
          finals_checked++;
          matches_seen += $countones(job.fin.match);
          pbch_matches += int'(job.fin.match[PbchHyp]);
          final_ready = 1'b1;
          delay = ($urandom_range(99) < ready_pct) ? 0 : $urandom_range(1, 12);
        end else begin
          final_ready = 1'b0;
          delay--;
        end
      end else begin
        final_ready = $urandom_range(1);
      end
    end
  end

  // ------------------------------------------------------------------
  // Job builders
  // ------------------------------------------------------------------

  function automatic crc_evt_t make_start(int k, logic [NumRntis-1:0][RntiW-1:0] rnti,
                                          logic [NumRntis-1:0] valid, bit dci = 1,
                                          bit pbch = 0);
    crc_evt_t e;
    e = crc_evt_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    e.kind = EvtStart;
    e.k = KW'(k);
    e.a = KW'(k - CrcLen);
    e.rnti = rnti;
    e.rnti_valid = valid;
    e.dci = dci;
    e.pbch = pbch;
    return e;
  endfunction

  function automatic crc_evt_t make_fork(bit count, logic [ListSize-1:0] active,
                                         logic [ListSize-1:0][SlotW-1:0] parent,
                                         logic [ListSize-1:0] bits);
    crc_evt_t e;
    e = crc_evt_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    e.kind = EvtFork;
    e.count = 4'(count);
    e.active = active;
    e.parent = parent;
    for (int s = 0; s < ListSize; s++) e.bits[s][0] = bits[s];
    return e;
  endfunction

  function automatic crc_evt_t make_bits(int count, logic [ListSize-1:0] active,
                                         logic [ListSize-1:0][ListSize-1:0] bits);
    crc_evt_t e;
    e = crc_evt_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    e.kind = EvtBits;
    e.count = 4'(count);
    e.active = active;
    e.bits = bits;
    return e;
  endfunction

  function automatic crc_evt_t make_end(logic [ListSize-1:0] active,
                                        logic [ListSize-1:0][PmW-1:0] metric);
    crc_evt_t e;
    e = crc_evt_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    e.kind = EvtEnd;
    e.active = active;
    e.metric = metric;
    return e;
  endfunction

  function automatic logic [AMax-1:0] random_payload(int a);
    logic [AMax-1:0] p;
    p = {$urandom, $urandom, $urandom, $urandom, $urandom};
    for (int i = a; i < AMax; i++) p[i] = 1'b0;
    return p;
  endfunction

  // One path carrying a codeword encoded here, as FORK count-1 events or BITS events.
  // A flipped bit must give no match and, with early termination, a failed mark. A PBCH
  // codeword (kind 1) or a job named by both kinds (kind 2 and 3) tests the PBCH hypothesis.
  function automatic job_c self_job(bit et, bit flip, bit use_bits, int k, int kind = 0);
    job_c job;
    int a;
    int pi[$];
    bit c[$];
    bit seq[$];
    logic [AMax-1:0] payload;
    logic [NumRntis-1:0][RntiW-1:0] rnti;
    logic [NumRntis-1:0] valid;
    int rt;
    int first;
    logic [PmW-1:0] metric;
    bit pbch_word;
    bit dci;
    bit pbch;
    logic [CrcLen-1:0] ones;

    job = new();
    a = k - CrcLen;
    payload = random_payload(a);
    pbch_word = (kind == 1) || (kind == 3);
    dci = (kind != 1) && !(flip && pbch_word);
    pbch = (kind != 0) && !(flip && !pbch_word);
    for (int r = 0; r < NumRntis; r++) rnti[r] = RntiW'($urandom);
    rt = $urandom_range(NumRntis - 1);
    valid = flip ? (NumRntis'(1) << rt) : (NumRntis'($urandom) | (NumRntis'(1) << rt));
    // A copy of the RNTI at another index is reported at the lowest valid one only
    if (!flip && $urandom_range(3) == 0) begin
      int dup;
      dup = $urandom_range(NumRntis - 1);
      rnti[dup] = rnti[rt];
    end
    for (int r = 0; r < NumRntis; r++) begin
      for (int q = 0; q < r; q++) begin
        if (rnti[q] == rnti[r] && rnti[r] != rnti[rt]) rnti[r] = rnti[r] ^ RntiW'(r);
      end
    end
    // No RNTI may expect the all-zero syndrome of the PBCH check
    ones = '0;
    for (int d = k; d < k + CrcLen; d++) ones = ones ^ column(d);
    for (int r = 0; r < NumRntis; r++) begin
      if ((ones ^ {8'h00, rnti[r]}) == '0) rnti[r] = rnti[r] ^ RntiW'(1);
    end
    first = rt;
    for (int r = NumRntis - 1; r >= 0; r--) begin
      if (valid[r] && rnti[r] == rnti[rt]) first = r;
    end

    encode(a, payload, rnti[rt], c, pbch_word);
    interleaver(k, pi);
    foreach (pi[i]) seq.push_back(c[pi[i]]);
    if (flip) begin
      int at;
      at = $urandom_range(k - 1);
      seq[at] = !seq[at];
    end

    job.tag = $sformatf("self K=%0d et=%0b flip=%0b bits=%0b kind=%0d", k, et, flip, use_bits,
                        kind);
    job.et  = et;
    job.evts.push_back(make_start(k, rnti, valid, dci, pbch));
    if (use_bits) begin
      int i;
      i = 0;
      while (i < k) begin
        int n;
        logic [ListSize-1:0][ListSize-1:0] bits;
        n = $urandom_range(1, ListSize);
        if (n > k - i) n = k - i;
        bits = {$urandom, $urandom};
        for (int t = 0; t < n; t++) bits[0][t] = seq[i+t];
        job.evts.push_back(make_bits(n, 8'h01, bits));
        i += n;
      end
    end else begin
      for (int i = 0; i < k; i++) begin
        logic [ListSize-1:0] bits;
        bits = 8'($urandom);
        bits[0] = seq[i];
        job.evts.push_back(make_fork(1'b1, 8'h01, '0, bits));
      end
    end
    metric = PmW'($urandom);
    job.evts.push_back(make_end(8'h01, {{(ListSize - 1) * PmW{1'b0}}, metric}));

    job.has_final = 1;
    job.fin = '0;
    if (!flip && pbch_word) begin
      job.fin.match[PbchHyp]   = 1'b1;
      job.fin.metric[PbchHyp]  = metric;
      job.fin.margin[PbchHyp]  = PmW'(PmMax);
      job.fin.payload[PbchHyp] = payload;
    end else if (!flip) begin
      job.fin.match[first]   = 1'b1;
      job.fin.metric[first]  = metric;
      job.fin.margin[first]  = PmW'(PmMax);
      job.fin.payload[first] = payload;
    end
    if (pbch) pbch_jobs++;
    job.marks = (flip && et) ? 8'h01 : 8'h00;
    job.all_failed = flip && et;
    return job;
  endfunction

  // A random list around one codeword, checked against the reference state above
  function automatic job_c random_job(bit et);
    job_c job;
    int k;
    int a;
    int pi[$];
    bit c[$];
    bit seq[$];
    logic [NumRntis-1:0][RntiW-1:0] rnti;
    logic [NumRntis-1:0] valid;
    logic [ListSize-1:0] truth;
    int rt;
    bit stopped;
    bit dci;
    bit pbch;
    bit pbch_word;

    job = new();
    k   = $urandom_range(4) == 0 ? KMax : $urandom_range(AMin + CrcLen, KMax);
    if ($urandom_range(4) == 0) k = PbchA + CrcLen;
    a   = k - CrcLen;
    // Named by DCI entries, PBCH entries or both, and now and then by neither
    case ($urandom_range(9))
      0, 1: {dci, pbch} = 2'b01;
      2, 3: {dci, pbch} = 2'b11;
      4: {dci, pbch} = 2'b00;
      default: {dci, pbch} = 2'b10;
    endcase
    pbch_word = pbch ? ($urandom_range(3) != 0) : ($urandom_range(9) == 0);
    if (pbch) pbch_jobs++;
    for (int r = 0; r < NumRntis; r++) rnti[r] = RntiW'($urandom);
    rt = $urandom_range(NumRntis - 1);
    valid = NumRntis'($urandom) | (NumRntis'(1) << rt);
    if ($urandom_range(4) == 0) rnti[$urandom_range(NumRntis-1)] = rnti[rt];
    if ($urandom_range(19) == 0) valid = '0;
    encode(a, random_payload(a), rnti[rt], c, pbch_word);
    interleaver(k, pi);
    foreach (pi[i]) seq.push_back(c[pi[i]]);

    job.tag = $sformatf("random K=%0d et=%0b dci=%0b pbch=%0b", k, et, dci, pbch);
    job.et  = et;
    job.evts.push_back(make_start(k, rnti, valid, dci, pbch));
    ref_start(k, et, rnti, valid, dci, pbch);
    job.step_marks.push_back('0);
    job.step_all_failed.push_back(1'b0);
    truth   = 8'h01;
    stopped = 0;

    while (ref_bit < k && !stopped) begin
      int kind;
      kind = $urandom_range(99);
      if (kind < 70) begin
        // Fork with or without a bit
        bit count;
        int old_n;
        int new_n;
        logic [ListSize-1:0] active;
        logic [ListSize-1:0][SlotW-1:0] parent;
        logic [ListSize-1:0] bits;
        logic [ListSize-1:0] new_truth;
        int olds[$];
        count = (kind < 60);
        for (int s = 0; s < ListSize; s++) if (ref_active[s]) olds.push_back(s);
        old_n  = olds.size();
        new_n  = $urandom_range(1, (2 * old_n > ListSize) ? ListSize : 2 * old_n);
        active = '0;
        while ($countones(active) < new_n) active[$urandom_range(ListSize-1)] = 1'b1;
        parent = {$urandom, $urandom};
        bits = 8'($urandom);
        new_truth = '0;
        for (int s = 0; s < ListSize; s++) begin
          if (active[s]) begin
            parent[s] = SlotW'(olds[$urandom_range(old_n-1)]);
            if (truth[parent[s]] && (!count || bits[s] == seq[ref_bit])) new_truth[s] = 1'b1;
          end
        end
        // Keep the transmitted path alive most of the time
        if (truth != '0 && $urandom_range(99) < 97) begin
          int s;
          int p;
          do s = $urandom_range(ListSize - 1); while (!active[s]);
          do p = $urandom_range(ListSize - 1); while (!truth[p]);
          parent[s] = SlotW'(p);
          if (count) bits[s] = seq[ref_bit];
          new_truth[s] = 1'b1;
        end
        job.evts.push_back(make_fork(count, active, parent, bits));
        ref_fork(active, parent, bits, count);
        truth = new_truth;
      end else begin
        int n;
        logic [ListSize-1:0][ListSize-1:0] bits;
        n = $urandom_range(1, ListSize);
        if (n > k - ref_bit) n = k - ref_bit;
        bits = {$urandom, $urandom};
        for (int s = 0; s < ListSize; s++) begin
          if (truth[s]) begin
            for (int t = 0; t < n; t++) begin
              if ($urandom_range(99) < 98) bits[s][t] = seq[ref_bit+t];
              else if (bits[s][t] != seq[ref_bit+t]) truth[s] = 1'b0;
            end
          end
        end
        job.evts.push_back(make_bits(n, ref_active, bits));
        ref_bits(bits, n);
      end
      job.step_marks.push_back(ref_fail);
      job.step_all_failed.push_back(ref_all_failed());
      if (et && ref_all_failed()) stopped = 1;
    end

    job.marks = ref_fail;
    job.all_failed = ref_all_failed();
    job.has_final = !stopped;
    if (!stopped) begin
      logic [ListSize-1:0][PmW-1:0] metric;
      int span;
      span = $urandom_range(2) == 0 ? PmMax : $urandom_range(1, 8);
      for (int s = 0; s < ListSize; s++)
      metric[s] = ref_active[s] ? PmW'($urandom_range(span)) : '0;
      job.evts.push_back(make_end(ref_active, metric));
      job.fin = ref_final(metric);
    end
    return job;
  endfunction

  // ------------------------------------------------------------------
  // Trace files of the reference model
  // ------------------------------------------------------------------

  function automatic void split(string line, ref string tokens[$]);
    string word;
    tokens.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      byte ch;
      ch = line[i];
      if (ch == " " || ch == "\n" || ch == "\r" || ch == "\t") begin
        if (word.len() != 0) tokens.push_back(word);
        word = "";
      end else begin
        word = {word, string'(ch)};
      end
    end
    if (word.len() != 0) tokens.push_back(word);
  endfunction

  function automatic logic [AMax-1:0] hex140(string s);
    logic [AMax-1:0] v;
    v = '0;
    if ($sscanf(s, "%h", v) != 1) $fatal(1, "bad payload token %s", s);
    return v;
  endfunction

  // Reads every job; with et_off the jobs run with early termination disabled
  task automatic load_trace(string path, bit et_off, ref job_c jobs[$]);
    int fd;
    string line;
    string tok[$];
    job_c job;
    logic [ListSize-1:0] last_active;
    int lineno;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    lineno = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      lineno++;
      if (line.len() == 0 || line[0] == "#") continue;
      split(line, tok);
      if (tok.size() == 0) continue;
      if (tok[0] == "JOB") begin
        int k;
        logic [NumRntis-1:0][RntiW-1:0] rnti;
        job = new();
        k   = tok[1].atoi();
        for (int r = 0; r < NumRntis; r++) rnti[r] = RntiW'(tok[4+r].atohex());
        job.et  = et_off ? 1'b0 : 1'(tok[12].atoi());
        job.tag = $sformatf("%s line %0d", path, lineno);
        // A job named by PBCH entries carries its DCI and PBCH flags after the et flag
        if (tok.size() > 13) begin
          job.evts.push_back(make_start(k, rnti, NumRntis'(tok[3].atohex()), 1'(tok[13].atoi()),
                                        1'(tok[14].atoi())));
          if (tok[14].atoi() != 0) pbch_jobs++;
        end else begin
          job.evts.push_back(make_start(k, rnti, NumRntis'(tok[3].atohex())));
        end
        job.has_final = 0;
        job.fin = '0;
        last_active = 8'h01;
      end else if (tok[0] == "FORK") begin
        logic [ListSize-1:0][SlotW-1:0] parent;
        last_active = ListSize'(tok[2].atohex());
        for (int s = 0; s < ListSize; s++) parent[s] = SlotW'(tok[3+s].atoi());
        job.evts.push_back(make_fork(
                           1'(tok[1].atoi()), last_active, parent, ListSize'(tok[11].atohex())));
      end else if (tok[0] == "BITS") begin
        logic [ListSize-1:0][ListSize-1:0] bits;
        last_active = ListSize'(tok[2].atohex());
        for (int s = 0; s < ListSize; s++) bits[s] = ListSize'(tok[3+s].atohex());
        job.evts.push_back(make_bits(tok[1].atoi(), last_active, bits));
      end else if (tok[0] == "ENDEVT") begin
        logic [ListSize-1:0][PmW-1:0] metric;
        for (int s = 0; s < ListSize; s++) metric[s] = PmW'(tok[2+s].atoi());
        job.evts.push_back(make_end(ListSize'(tok[1].atohex()), metric));
      end else if (tok[0] == "FAILED") begin
        job.marks = et_off ? '0 : ListSize'(tok[1].atohex());
        job.all_failed = et_off ? 1'b0 : 1'(tok[2].atoi());
      end else if (tok[0] == "FINAL") begin
        job.has_final = 1;
        job.fin.match = NumRntis'(tok[1].atohex());
        for (int r = 0; r < NumRntis; r++) begin
          job.fin.path[r] = SlotW'(tok[2+4*r].atoi());
          job.fin.metric[r] = PmW'(tok[3+4*r].atoi());
          job.fin.margin[r] = PmW'(tok[4+4*r].atoi());
          job.fin.payload[r] = hex140(tok[5+4*r]);
        end
      end else if (tok[0] == "PBCH") begin
        job.fin.match[PbchHyp] = 1'(tok[1].atoi());
        job.fin.path[PbchHyp] = SlotW'(tok[2].atoi());
        job.fin.metric[PbchHyp] = PmW'(tok[3].atoi());
        job.fin.margin[PbchHyp] = PmW'(tok[4].atoi());
        job.fin.payload[PbchHyp] = hex140(tok[5]);
      end else if (tok[0] == "END") begin
        // A trace cut short by early termination ends with every path failed. Without early
        // termination we close it with EvtEnd, and no failed path can match.
        if (!job.has_final && et_off) begin
          logic [ListSize-1:0][PmW-1:0] metric;
          for (int s = 0; s < ListSize; s++) metric[s] = PmW'($urandom);
          job.evts.push_back(make_end(last_active, metric));
          job.has_final = 1;
        end
        jobs.push_back(job);
      end else begin
        $fatal(1, "%s line %0d: unknown record %s", path, lineno, tok[0]);
      end
    end
    $fclose(fd);
  endtask

  // ------------------------------------------------------------------
  // Timing: one event a cycle and the final-check latency
  // ------------------------------------------------------------------

  longint unsigned final_rise_at = 0;
  logic final_valid_seen = 1'b0;
  string budget_miss = "";

  always @(posedge clk) begin
    final_valid_seen <= final_valid;
    if (final_valid && !final_valid_seen) final_rise_at <= cycle;
  end

  task automatic measure(bit use_bits);
    job_c job;
    crc_evt_t last;
    longint unsigned first_at;
    longint unsigned last_at;
    longint unsigned end_at;
    real per_event;
    int unsigned latency;
    int unsigned saved_gap;
    int unsigned waited;
    saved_gap = gap_pct;
    gap_pct   = 0;
    wait_idle("timing");
    job  = self_job(1'b1, 1'b0, use_bits, KMax);
    last = job.evts.pop_back();
    run_job(job, first_at, last_at);
    per_event = real'(last_at - first_at) / real'(job.evts.size() - 1);

    // EvtEnd into an empty queue
    waited = 0;
    while (!idle) begin
      next_cycle();
      waited++;
      if (waited > WaitCycles) $fatal(1, "timing: unit not idle");
    end
    send(last, end_at);
    wait_final_drained();
    latency = int'(final_rise_at - end_at);
    $display(
        "timing %s: %0d events in %0d cycles (%.3f cycles/event), final valid %0d cycles after EvtEnd",
        use_bits ? "BITS" : "FORK", job.evts.size(), last_at - first_at, per_event, latency);
    if (per_event > MaxCyclesPerEvent && budget_miss == "") begin
      budget_miss = $sformatf("%s event rate below one a cycle (%.3f cycles/event)",
                              use_bits ? "BITS" : "FORK", per_event);
    end
    if (latency > MaxFinalLatency && budget_miss == "") begin
      budget_miss = $sformatf("%s final check took %0d cycles, limit %0d",
                              use_bits ? "BITS" : "FORK", latency, MaxFinalLatency);
    end
    checks++;
    gap_pct = saved_gap;
  endtask

  // ------------------------------------------------------------------
  // Test sequence
  // ------------------------------------------------------------------

  initial begin
    int unsigned seed;
    int unsigned self_count;
    int unsigned random_count;
    bit et_off;
    string trace;
    job_c jobs[$];
    longint unsigned first_at;
    longint unsigned last_at;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("self=%d", self_count)) self_count = 0;
    if (!$value$plusargs("random=%d", random_count)) random_count = 0;
    et_off = $test$plusargs("et_off");
    void'($urandom(seed));
    for (int d = 0; d < KMax + CrcLen; d++) ref_col[d] = column(d);

    repeat (3) next_cycle();
    rst_n = 1'b1;
    check_cleared("first reset");

    // Timing with no gaps and the result taken at once
    if ($test$plusargs("timing")) begin
      ready_pct = 100;
      measure(1'b0);
      measure(1'b1);
      ready_pct = 70;
    end

    // Codewords encoded here
    for (int i = 0; i < self_count; i++) begin
      job_c job;
      bit   flip;
      flip = ($urandom_range(3) == 0);
      gap_pct = $urandom_range(60);
      job = self_job(
          et_off ? 1'b0 : 1'($urandom_range(
              3
          ) != 0),
          flip,
          1'($urandom_range(
              1
          )),
          (i < 2) ? AMin + CrcLen + i * (KMax - AMin - CrcLen) :
              ((i % 3 == 0) ? PbchA + CrcLen : $urandom_range(AMin + CrcLen, KMax)),
          (i < 2) ? 0 : int'($urandom_range(3))
      );
      run_job(job, first_at, last_at);
    end

    // Random lists against the reference state, with flushes and one reset in mid-job
    for (int i = 0; i < random_count; i++) begin
      job_c job;
      gap_pct = ($urandom_range(3) == 0) ? 0 : $urandom_range(50);
      ready_pct = ($urandom_range(3) == 0) ? 10 : 70;
      job = random_job(et_off ? 1'b0 : 1'($urandom_range(3) != 0));
      if ($urandom_range(19) == 0) job.flush_at = $urandom_range(1, job.evts.size() - 1);
      else if (job.has_final && $urandom_range(19) == 0) job.flush_final = 1;
      if (i == random_count / 2) job.reset_at = $urandom_range(1, job.evts.size() - 1);
      run_job(job, first_at, last_at);
    end

    // Model traces
    if ($value$plusargs("trace=%s", trace)) begin
      load_trace(trace, et_off, jobs);
      if (jobs.size() == 0) $fatal(1, "%s holds no job", trace);
      foreach (jobs[i]) begin
        gap_pct   = ($urandom_range(3) == 0) ? 0 : $urandom_range(60);
        ready_pct = ($urandom_range(3) == 0) ? 10 : 70;
        run_job(jobs[i], first_at, last_at);
      end
      $display("%s: %0d jobs replayed", trace, jobs.size());
    end

    wait_idle("end of test");
    if (checks == 0 || finals_checked == 0) $fatal(1, "nothing was checked");
    $display(
        "checks %0d, final results %0d, matches %0d, early-terminated jobs %0d, flushed results %0d",
        checks, finals_checked, matches_seen, early_seen, finals_flushed);
    $display("jobs with the PBCH flag %0d, PBCH matches %0d", pbch_jobs, pbch_matches);
    if ($test$plusargs("pbch") && (pbch_jobs == 0 || pbch_matches == 0)) begin
      $fatal(1, "no PBCH hypothesis was checked");
    end

    // Timing verdict
    if (budget_miss != "") $fatal(1, "budget miss: %s", budget_miss);
    $display("TEST PASSED");
    $finish;
  end

endmodule
