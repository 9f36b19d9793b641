// hnd_ratercv testbench with a store model, two engine buffer models and a rate-recovery model
`timescale 1ns / 1ps

module tb_ratercv;
  import hnd_pkg::*;

  localparam int unsigned NumEngines = 2;
  localparam int unsigned StallBound = 4000;
  localparam longint unsigned CycleBound = 2_000_000;
  localparam int unsigned IdleBound = 1;

  logic                            clk;
  logic                            rst_n;
  logic                            abort;
  logic                            cjob_valid;
  logic                            cjob_ready;
  code_job_t                       cjob;
  logic                            rd_en;
  logic      [StoreAddrW-1:0]      rd_addr;
  logic      [   StreamW-1:0]      rd_data;
  logic      [NumEngines-1:0][1:0] free_bufs;
  logic      [NumEngines-1:0]      load_buf;
  logic      [NumEngines-1:0]      wr_valid;
  chbuf_wr_t                       wr;
  logic      [NumEngines-1:0]      load_done;
  logic                            done_buf;
  code_job_t                       done_job;
  logic                            idle;

  hnd_ratercv #(
      .NumEngines(NumEngines)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .abort_i         (abort),
      .cjob_valid_i    (cjob_valid),
      .cjob_ready_o    (cjob_ready),
      .cjob_i          (cjob),
      .store_rd_en_o   (rd_en),
      .store_rd_addr_o (rd_addr),
      .store_rd_data_i (rd_data),
      .eng_free_bufs_i (free_bufs),
      .eng_load_buf_i  (load_buf),
      .chbuf_wr_valid_o(wr_valid),
      .chbuf_wr_o      (wr),
      .load_done_o     (load_done),
      .load_buf_o      (done_buf),
      .load_job_o      (done_job),
      .idle_o          (idle)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Store model, read data one cycle after the address
  logic [StreamW-1:0] store[StoreWords];

  always @(posedge clk) begin
    if (rd_en) rd_data <= store[rd_addr];
  end

  // Rate-recovery model
  function automatic int llr_in(int cce, int j);
    logic [StreamW-1:0] word;
    logic signed [LlrInW-1:0] raw;
    word = store[{CceW'(cce), BeatW'(j/Lanes)}];
    raw  = $signed(word[(j%Lanes)*LlrInW+:LlrInW]);
    return (int'(raw) == -32) ? -31 : int'(raw);
  endfunction

  function automatic void model(input code_job_t job, output int ch[NMax], output int clip_high,
                               output int clip_low);
    int big_n;
    int e_len;
    int e[];
    int y[];
    big_n = 1 << job.n_log;
    e_len = CceLlrs << job.job.al;
    e     = new[e_len];
    y     = new[big_n];
    for (int k = 0; k < e_len; k++)
    e[k] = llr_in(int'(job.job.store_cce) + k / CceLlrs, k % CceLlrs);
    for (int m = 0; m < big_n; m++) y[m] = (job.mode == ModeShorten) ? 127 : 0;
    clip_high = 0;
    clip_low  = 0;
    if (job.mode == ModeRepeat) begin
      for (int k = 0; k < e_len; k++) begin
        int sum;
        sum = y[k%big_n] + e[k];
        if (sum > 127) clip_high++;
        if (sum < -127) clip_low++;
        y[k%big_n] = (sum > 127) ? 127 : (sum < -127) ? -127 : sum;
      end
    end else if (job.mode == ModePuncture) begin
      for (int m = big_n - e_len; m < big_n; m++) y[m] = e[m-(big_n-e_len)];
    end else begin
      for (int m = 0; m < e_len; m++) y[m] = e[m];
    end
    for (int m = 0; m < NMax; m++) ch[m] = 0;
    for (int m = 0; m < big_n; m++) begin
      int position;
      position = int'(hnd_tables_pkg::subblock(5'((32 * m) / big_n))) * (big_n / 32) +
          m % (big_n / 32);
      ch[position] = y[m];
    end
  endfunction

  // Engine buffer models
  logic [NumEngines-1:0][1:0] buf_full;
  logic [NumEngines-1:0][1:0] mark_full;
  int                         buf_free_at[NumEngines][2];

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      free_bufs[e] = 2'(!buf_full[e][0]) + 2'(!buf_full[e][1]);
    end
  end

  // Scoreboard
  longint    cycle;
  longint    last_progress;
  logic      active;
  code_job_t cur_job;
  int        cur_ch        [      NMax];
  int        cur_clip_high;
  int        cur_clip_low;
  int        clip_high;
  int        clip_low;
  longint    cur_fire;
  int        cur_reads;
  int        cur_writes;
  int        cur_eng;
  int        cur_buf;
  logic      cur_stalled;
  int        img           [      NMax];
  int        loads;
  int        aborts;
  int        sat_loads;
  int        ties;
  int        picks         [NumEngines];
  int        max_cycles    [         5] [NMaxLog+1];
  string     budget_miss;
  longint    abort_at;

  // Load budget, 7 x AL + N/16 + 30 cycles
  function automatic int load_limit(int al, int big_n);
    return (CceBeats << al) + big_n / Lanes + 30;
  endfunction

  function automatic int expected_engine();
    int best;
    int pick;
    best = 0;
    pick = -1;
    for (int e = 0; e < NumEngines; e++) begin
      if (int'(free_bufs[e]) > best) begin
        best = int'(free_bufs[e]);
        pick = e;
      end
    end
    return pick;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleBound) $fatal(1, "watchdog: %0d cycles", cycle);
    if (active && cycle - last_progress > StallBound) $fatal(1, "watchdog: job stuck");
    if (!rst_n) begin
      active        <= 1'b0;
      last_progress <= cycle;
    end else begin
      // Idle flag
      if (active && idle) $fatal(1, "idle with a job in progress");
      if (!active && !idle && cycle - abort_at > IdleBound) $fatal(1, "not idle with no job");
      if (active && free_bufs == '0) cur_stalled <= 1'b1;

      // Reads
      if (rd_en) begin
        if (!active) $fatal(1, "read with no job");
        if (rd_addr[BeatW-1:0] >= BeatW'(CceBeats)
            || int'(rd_addr[StoreAddrW-1:BeatW]) - int'(cur_job.job.store_cce) < 0
            || int'(rd_addr[StoreAddrW-1:BeatW]) - int'(cur_job.job.store_cce)
               >= (1 << cur_job.job.al)) begin
          $fatal(1, "read address %h outside the job", rd_addr);
        end
        cur_reads++;
      end

      // Channel-buffer writes
      if (wr_valid != '0) begin
        int e;
        e = (wr_valid == 2'b10) ? 1 : 0;
        if (!$onehot(wr_valid)) $fatal(1, "write to two engines");
        if (!active) $fatal(1, "write with no job");
        if (buf_full[e][wr.buffer])
          $fatal(
              1,
              "write into a full buffer: engine %0d buffer %0d full %b load_buf %b writes %0d",
              e,
              wr.buffer,
              buf_full,
              load_buf,
              cur_writes
          );
        if (cur_writes == 0) begin
          int want;
          want = expected_engine();
          if (e != want) begin
            $fatal(1, "engine %0d chosen with free %0d/%0d, expected %0d", e, free_bufs[0],
                   free_bufs[1], want);
          end
          if (wr.buffer != load_buf[e]) $fatal(1, "buffer is not the engine's load buffer");
          if (free_bufs[0] == free_bufs[1]) ties++;
          picks[e]++;
          cur_eng = e;
          cur_buf = int'(wr.buffer);
        end else if (e != cur_eng || int'(wr.buffer) != cur_buf) begin
          $fatal(1, "writes of one job went to two buffers");
        end
        if (int'(wr.word) != cur_writes) $fatal(1, "word %0d written as %0d", cur_writes, wr.word);
        for (int l = 0; l < Lanes; l++) img[int'(wr.word)*Lanes+l] = int'($signed(wr.llr[l]));
        cur_writes++;
        last_progress <= cycle;
      end

      // Load done
      if (load_done != '0) begin
        int cycles;
        int al;
        int big_n;
        if (!$onehot(load_done)) $fatal(1, "load done to two engines");
        if (!active) $fatal(1, "load done with no job");
        if (load_done[cur_eng] != 1'b1 || int'(done_buf) != cur_buf) begin
          $fatal(1, "load done names another buffer");
        end
        if (done_job !== cur_job) $fatal(1, "load_job differs from the job taken");
        big_n = 1 << cur_job.n_log;
        al    = int'(cur_job.job.al);
        if (cur_writes != big_n / Lanes)
          $fatal(1, "%0d words written for N %0d", cur_writes, big_n);
        if (cur_reads != CceBeats << al) $fatal(1, "%0d reads for AL code %0d", cur_reads, al);
        for (int q = 0; q < big_n; q++) begin
          if (img[q] != cur_ch[q]) begin
            $fatal(1, "AL %0d N %0d mode %0d: ch[%0d] = %0d, expected %0d", 1 << al, big_n,
                   cur_job.mode, q, img[q], cur_ch[q]);
          end
        end
        cycles = int'(cycle - cur_fire);
        if (!cur_stalled && cycles > max_cycles[al][cur_job.n_log]) begin
          max_cycles[al][cur_job.n_log] = cycles;
        end
        mark_full[cur_eng][cur_buf]   = 1'b1;
        buf_free_at[cur_eng][cur_buf] = int'(cycle) + $urandom_range(10, 300);
        if (cur_job.mode == ModeRepeat && big_n <= 64) sat_loads++;
        clip_high += cur_clip_high;
        clip_low += cur_clip_low;
        loads++;
        active        <= 1'b0;
        last_progress <= cycle;
      end

      // Abort drops the job in hand
      if (abort) begin
        if (active) aborts++;
        active   <= 1'b0;
        abort_at <= cycle;
      end

      // New job
      if (cjob_valid && cjob_ready) begin
        if (abort) $fatal(1, "job taken in the abort cycle");
        active  <= 1'b1;
        cur_job <= cjob;
        model(cjob, cur_ch, cur_clip_high, cur_clip_low);
        cur_fire <= cycle;
        cur_reads  = 0;
        cur_writes = 0;
        cur_stalled   <= (free_bufs == '0);
        last_progress <= cycle;
      end
    end
  end

  // Engines free their buffers during reads, or when every buffer is full
  logic free_allowed;

  always @(negedge clk) begin
    if (!rst_n) begin
      buf_full <= '0;
      mark_full = '0;
    end else begin
      free_allowed = rd_en || (free_bufs == '0);
      for (int e = 0; e < NumEngines; e++) begin
        for (int b = 0; b < 2; b++) begin
          if (buf_full[e][b] && free_allowed && int'(cycle) >= buf_free_at[e][b] && $urandom_range(
                  0, 3
              ) == 0) begin
            buf_full[e][b] <= 1'b0;
          end
          if (mark_full[e][b]) buf_full[e][b] <= 1'b1;
        end
      end
      mark_full = '0;
    end
  end

  // Load buffer: the free one, or a random choice when both are free
  logic [NumEngines-1:0] prefer;

  always @(negedge clk) begin
    if (!active && !cjob_valid) prefer <= NumEngines'($urandom());
  end

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      load_buf[e] = buf_full[e][0] ? 1'b1 : buf_full[e][1] ? 1'b0 : prefer[e];
    end
  end

  // Stimulus
  int seed;
  int gap_percent;
  int abort_per_10k;
  int region;

  always @(negedge clk) begin
    abort <= rst_n && ($urandom_range(0, 9999) < abort_per_10k);
  end

  typedef enum int {
    FillRandom,
    FillPlus,
    FillMinus,
    FillMin,
    FillExtreme
  } fill_e;

  // A job on fresh CCEs, in the store half that the previous job did not use
  function automatic code_job_t make_job(int al, int n, rm_mode_e mode, fill_e fill);
    code_job_t j;
    int        first;
    j               = '0;
    j.job.job       = JobW'($urandom());
    j.job.slot      = SlotNumW'($urandom());
    j.job.entry     = EntryW'($urandom());
    j.job.carrier   = CarrierW'($urandom());
    j.job.first_cce = CceW'($urandom());
    first           = region * 128 + $urandom_range(0, 128 - (1 << al));
    region          = 1 - region;
    j.job.store_cce = CceW'(first);
    j.job.al        = 3'(al);
    j.job.e         = al_e_bits(3'(al));
    j.job.a         = SizeW'($urandom_range(AMin, AMax));
    j.job.k         = KW'(j.job.a + 24);
    for (int r = 0; r < NumRntis; r++) j.job.rnti[r] = RntiW'($urandom());
    j.job.rnti_valid = NumRntis'($urandom());
    j.n_log          = 4'(n);
    j.mode           = mode;
    for (int w = 0; w < NMax / 32; w++) j.info_mask[w*32+:32] = $urandom();
    for (int c = first; c < first + (1 << al); c++) begin
      for (int b = 0; b < 8; b++) begin
        logic [StreamW-1:0] word;
        for (int l = 0; l < Lanes; l++) begin
          unique case (fill)
            FillPlus:  word[l*LlrInW+:LlrInW] = LlrInW'(31);
            FillMinus: word[l*LlrInW+:LlrInW] = LlrInW'(-31);
            FillMin:   word[l*LlrInW+:LlrInW] = LlrInW'(-32);
            FillExtreme: begin
              unique case ($urandom_range(0, 2))
                0: word[l*LlrInW+:LlrInW] = LlrInW'(31);
                1: word[l*LlrInW+:LlrInW] = LlrInW'(-31);
                default: word[l*LlrInW+:LlrInW] = LlrInW'(-32);
              endcase
            end
            default:   word[l*LlrInW+:LlrInW] = LlrInW'($urandom());
          endcase
        end
        store[{CceW'(c), BeatW'(b)}] = word;
      end
    end
    return j;
  endfunction

  // A mode that fits E and N
  function automatic rm_mode_e pick_mode(int al, int n);
    if ((CceLlrs << al) >= (1 << n)) return ModeRepeat;
    return ($urandom_range(0, 1) == 0) ? ModePuncture : ModeShorten;
  endfunction

  task automatic send(code_job_t j);
    @(negedge clk);
    while ($urandom_range(0, 99) < gap_percent) @(negedge clk);
    cjob_valid <= 1'b1;
    cjob       <= j;
    do @(posedge clk); while (!(cjob_valid && cjob_ready));
    @(negedge clk);
    cjob_valid <= 1'b0;
  endtask

  task automatic wait_idle();
    @(negedge clk);
    while (active || cjob_valid) @(negedge clk);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle         = 0;
    last_progress = 0;
    loads         = 0;
    aborts        = 0;
    sat_loads     = 0;
    clip_high     = 0;
    clip_low      = 0;
    ties          = 0;
    abort_at      = 0;
    region        = 0;
    gap_percent   = 0;
    abort_per_10k = 0;
    foreach (picks[e]) picks[e] = 0;
    foreach (max_cycles[a, n]) max_cycles[a][n] = 0;
    foreach (buf_free_at[e, b]) buf_free_at[e][b] = 0;
    mark_full  = '0;
    rst_n      = 1'b0;
    cjob_valid = 1'b0;
    cjob       = '0;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;

    // DCI grid: AL1 at N = 128, AL2 at 256, AL4 to AL16 at 512, every mode that fits
    for (int al = 0; al <= 4; al++) begin
      int n;
      n = (al == 0) ? 7 : (al == 1) ? 8 : 9;
      for (int rep = 0; rep < 4; rep++) begin
        if (al >= 3) begin
          send(make_job(al, n, ModeRepeat, FillRandom));
        end else begin
          send(make_job(al, n, ModePuncture, FillRandom));
          send(make_job(al, n, ModeShorten, FillRandom));
        end
      end
    end

    // Saturating repetition at N = 32 and 64
    for (int n = 5; n <= 6; n++) begin
      send(make_job(4, n, ModeRepeat, FillPlus));
      send(make_job(4, n, ModeRepeat, FillMinus));
      send(make_job(4, n, ModeRepeat, FillMin));
      send(make_job(4, n, ModeRepeat, FillRandom));
      send(make_job(3, n, ModeRepeat, FillMinus));
      // Random signs at full scale: sums clip, then leave the clip again
      for (int rep = 0; rep < 4; rep++) begin
        send(make_job(4, n, ModeRepeat, FillExtreme));
        send(make_job(3, n, ModeRepeat, FillExtreme));
      end
    end
    wait_idle();

    // Every AL and N, random gaps
    gap_percent = 30;
    for (int al = 0; al <= 4; al++) begin
      for (int n = 5; n <= 9; n++) begin
        for (int rep = 0; rep < 3; rep++) send(make_job(al, n, pick_mode(al, n), FillRandom));
      end
    end
    wait_idle();

    // Random jobs with aborts and a reset in mid-traffic
    abort_per_10k = 40;
    for (int i = 0; i < 600; i++) begin
      int al;
      int n;
      al = $urandom_range(0, 4);
      n  = $urandom_range(5, 9);
      if (i == 300) begin
        @(negedge clk);
        rst_n <= 1'b0;
        repeat (3) @(negedge clk);
        rst_n <= 1'b1;
      end
      send(make_job(al, n, pick_mode(al, n), FillRandom));
    end
    abort_per_10k = 0;
    wait_idle();

    if (loads == 0 || aborts == 0 || sat_loads == 0) begin
      $fatal(1, "coverage: %0d loads, %0d aborts, %0d saturating loads", loads, aborts, sat_loads);
    end
    // Both clipping arms of the combining add, in checked loads
    if (clip_high == 0 || clip_low == 0) begin
      $fatal(1, "combining never clipped both ways: %0d high, %0d low", clip_high, clip_low);
    end
    if (ties == 0 || picks[0] == 0 || picks[1] == 0) begin
      $fatal(1, "engine choice not covered: %0d ties, picks %0d/%0d", ties, picks[0], picks[1]);
    end
    for (int a = 0; a <= 4; a++) begin
      for (int n = NMinLog; n <= NMaxLog; n++) begin
        if (max_cycles[a][n] == 0) $fatal(1, "AL %0d N %0d never measured", 1 << a, 1 << n);
        $display("ratercv cycles AL%0d N %0d: max %0d, bound %0d", 1 << a, 1 << n,
                 max_cycles[a][n], load_limit(a, 1 << n));
        if (max_cycles[a][n] > load_limit(a, 1 << n) && budget_miss == "") begin
          budget_miss = $sformatf("AL %0d N %0d took %0d cycles, limit %0d", 1 << a, 1 << n,
                                  max_cycles[a][n], load_limit(a, 1 << n));
        end
      end
    end
    $display("%0d loads checked, %0d aborts with a job in hand, %0d ties, picks %0d/%0d", loads,
             aborts, ties, picks[0], picks[1]);
    $display("%0d saturating loads, combining clipped %0d times high and %0d times low", sat_loads,
             clip_high, clip_low);
    if (budget_miss != "") $fatal(1, "budget miss: %s", budget_miss);
    $display("TEST PASSED");
    $finish;
  end

endmodule
