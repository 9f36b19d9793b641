// hnd_code testbench, checked against the descriptors of dv/unit/code/gen_vectors.py
`timescale 1ns / 1ps

module tb_code;
  import hnd_pkg::*;

  localparam int unsigned MaxCases = 4096;
  localparam int unsigned MissBound = 140;
  localparam int unsigned HitBound = 4;
  localparam int unsigned StallBound = 5000;
  localparam longint unsigned CycleBound = 3_000_000;

  logic      clk;
  logic      rst_n;
  logic      abort;
  logic      job_valid;
  logic      job_ready;
  job_t      job;
  logic      cjob_valid;
  logic      cjob_ready;
  code_job_t cjob;

  hnd_code dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .abort_i     (abort),
      .job_valid_i (job_valid),
      .job_ready_o (job_ready),
      .job_i       (job),
      .cjob_valid_o(cjob_valid),
      .cjob_ready_i(cjob_ready),
      .cjob_o      (cjob)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Expected descriptors
  int              num_cases;
  logic [  KW-1:0] case_k    [MaxCases];
  logic [  EW-1:0] case_e    [MaxCases];
  int              case_n    [MaxCases];
  int              case_mode [MaxCases];
  logic [NMax-1:0] case_mask [MaxCases];
  int              case_seen [MaxCases];

  task automatic load_cases();
    int    fd;
    int    k;
    int    e;
    int    n;
    int    mode;
    string header;
    logic [NMax-1:0] mask;
    fd = $fopen("dv/tests/cases/code_masks.txt", "r");
    if (fd == 0) $fatal(1, "cannot open dv/tests/cases/code_masks.txt");
    void'($fgets(header, fd));
    num_cases = 0;
    while ($fscanf(
        fd, "%d %d %d %d %h\n", k, e, n, mode, mask
    ) == 5) begin
      case_k[num_cases]    = KW'(k);
      case_e[num_cases]    = EW'(e);
      case_n[num_cases]    = n;
      case_mode[num_cases] = mode;
      case_mask[num_cases] = mask;
      case_seen[num_cases] = 0;
      num_cases++;
    end
    $fclose(fd);
    if (num_cases < 600) $fatal(1, "only %0d cases read", num_cases);
  endtask

  // Scoreboard
  typedef struct {
    int     index;
    job_t   job;
    longint taken;
  } sent_t;

  sent_t  expected      [$];
  longint cycle;
  longint last_progress;
  int     checked;
  int     aborts;
  longint last_latency;
  longint last_done;
  longint prev_done;
  int     last_index;
  int     miss_min;
  int     miss_max;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleBound) $fatal(1, "watchdog: %0d cycles", cycle);
    if (expected.size() != 0 && cycle - last_progress > StallBound) begin
      $fatal(1, "watchdog: no descriptor for %0d cycles", StallBound);
    end
    if (!rst_n) begin
      expected.delete();
      last_progress <= cycle;
    end else begin
      if (cjob_valid && cjob_ready) begin
        sent_t head;
        if (expected.size() == 0) $fatal(1, "descriptor without a job");
        head = expected.pop_front();
        if (cjob.job !== head.job) $fatal(1, "job fields differ for case %0d", head.index);
        if (int'(cjob.n_log) != case_n[head.index]) begin
          $fatal(1, "K %0d E %0d: n %0d, expected %0d", case_k[head.index], case_e[head.index],
                 cjob.n_log, case_n[head.index]);
        end
        if (int'(cjob.mode) != case_mode[head.index]) begin
          $fatal(1, "K %0d E %0d: mode %0d, expected %0d", case_k[head.index], case_e[head.index],
                 cjob.mode, case_mode[head.index]);
        end
        if (cjob.info_mask !== case_mask[head.index]) begin
          $fatal(1, "K %0d E %0d: info mask\n %h\nexpected\n %h", case_k[head.index],
                 case_e[head.index], cjob.info_mask, case_mask[head.index]);
        end
        case_seen[head.index]++;
        checked++;
        last_latency  <= cycle - head.taken;
        prev_done     <= last_done;
        last_done     <= cycle;
        last_index    <= head.index;
        last_progress <= cycle;
      end
      if (abort) begin
        if (expected.size() != 0) aborts++;
        expected.delete();
        last_progress <= cycle;
      end
      if (job_valid && job_ready) begin
        sent_t item;
        if (abort) $fatal(1, "job taken in the abort cycle");
        item.index = current_index;
        item.job   = job;
        item.taken = cycle;
        expected.push_back(item);
        if (expected.size() > 2) $fatal(1, "more than two jobs in hand");
      end
    end
  end

  // Stimulus
  int current_index;
  int bp_percent;
  int gap_percent;
  int abort_permille;
  int seed;

  function automatic job_t make_job(int index);
    job_t j;
    j           = '0;
    j.job       = JobW'($urandom());
    j.slot      = SlotNumW'($urandom());
    j.entry     = EntryW'($urandom());
    j.carrier   = CarrierW'($urandom());
    j.first_cce = CceW'($urandom());
    j.store_cce = CceW'($urandom());
    j.al        = 3'($urandom_range(0, 4));
    j.k         = case_k[index];
    j.a         = SizeW'(case_k[index] - 8'd24);
    j.e         = case_e[index];
    for (int r = 0; r < NumRntis; r++) j.rnti[r] = RntiW'($urandom());
    j.rnti_valid = NumRntis'($urandom());
    return j;
  endfunction

  // Offer one job and wait for its handshake
  task automatic send(int index);
    @(negedge clk);
    while ($urandom_range(0, 99) < gap_percent) @(negedge clk);
    current_index = index;
    job_valid <= 1'b1;
    job       <= make_job(index);
    do @(posedge clk); while (!(job_valid && job_ready));
    @(negedge clk);
    job_valid <= 1'b0;
  endtask

  task automatic wait_empty();
    while (expected.size() != 0 || cjob_valid) @(negedge clk);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n     <= 1'b0;
    job_valid <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // One job at a time with the output free; returns the cycles from its handshake
  task automatic timed(int index, output int latency);
    send(index);
    wait_empty();
    if (last_index != index) $fatal(1, "timed job %0d not seen", index);
    latency = int'(last_latency);
  endtask

  // Backpressure and aborts run on their own
  always @(negedge clk) begin
    cjob_ready <= ($urandom_range(0, 99) >= bp_percent);
    abort      <= rst_n && ($urandom_range(0, 999) < abort_permille);
  end

  initial begin
    int latency;
    int picks[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_cases();
    cycle          = 0;
    last_progress  = 0;
    checked        = 0;
    aborts         = 0;
    miss_min       = 1 << 30;
    miss_max       = 0;
    bp_percent     = 0;
    gap_percent    = 0;
    abort_permille = 0;
    rst_n          = 1'b0;
    job_valid      = 1'b0;
    job            = '0;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;

    // Every case once, one at a time, to measure the miss
    for (int i = 0; i < num_cases; i++) begin
      timed(i, latency);
      if (latency < miss_min) miss_min = latency;
      if (latency > miss_max) miss_max = latency;
    end
    $display("code miss cycles: min %0d max %0d over %0d cases", miss_min, miss_max, num_cases);

    // Eight keys fill the cache and hit afterwards
    do_reset();
    for (int i = 0; i < CodeCacheDepth; i++) begin
      timed(i * 7, latency);
      if (latency <= int'(HitBound)) $fatal(1, "first use of a key was a hit");
    end
    for (int i = 0; i < CodeCacheDepth; i++) begin
      timed(i * 7, latency);
      if (latency > int'(HitBound)) $fatal(1, "cached key took %0d cycles", latency);
    end

    // A held descriptor is not replaced, and the next job is built behind it
    bp_percent = 100;
    @(negedge clk);
    send(0);
    send(100);
    repeat (MissBound + 20) @(negedge clk);
    if (!cjob_valid || expected.size() != 2) $fatal(1, "lookahead job not held");
    bp_percent = 0;
    wait_empty();
    if (last_index != 100) $fatal(1, "lookahead order");
    if (last_done - prev_done > 2) begin
      $fatal(1, "lookahead job left %0d cycles after the held one", last_done - prev_done);
    end
    timed(0, latency);
    if (latency > int'(HitBound)) $fatal(1, "held entry was replaced");
    timed(7, latency);
    if (latency <= int'(HitBound)) $fatal(1, "replacement skipped the wrong entry");

    // Random order, repeats, backpressure and aborts
    for (int round = 0; round < 2; round++) begin
      bp_percent     = (round == 0) ? 30 : 60;
      gap_percent    = 20;
      abort_permille = (round == 0) ? 1 : 3;
      picks.delete();
      for (int i = 0; i < num_cases; i++) picks.push_back(i);
      picks.shuffle();
      foreach (picks[p]) begin
        int index;
        index = picks[p];
        if (p > 8 && $urandom_range(0, 99) < 30) index = picks[p-$urandom_range(1, 8)];
        if (round == 1 && p == num_cases / 2) begin
          do_reset();
        end
        send(index);
      end
      abort_permille = 0;
      bp_percent     = 0;
      wait_empty();
    end

    // Every case must have been checked
    for (int i = 0; i < num_cases; i++) begin
      if (case_seen[i] == 0) $fatal(1, "case %0d never checked", i);
    end
    if (checked == 0) $fatal(1, "nothing checked");
    if (aborts == 0) $fatal(1, "no abort met a job in hand");
    $display("%0d descriptors checked, %0d aborts with jobs in hand, %0d cycles", checked, aborts,
             cycle);

    // Miss budget, judged after every other check
    if (miss_max > MissBound) begin
      $fatal(1, "budget miss: a miss took %0d cycles, limit %0d", miss_max, MissBound);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
