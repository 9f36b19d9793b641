// Reliability order testbench: every node size against a selection and against rank counting
module tb_rank;
  import hnd_pkg::*;

  localparam int unsigned MagW = LlrW - 1;
  localparam int unsigned KeyW = MagW + 1;
  localparam int unsigned NumModes = 8;
  localparam int unsigned SweepBits = 16;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                                    step;
  logic        [FastNodeMax-1:0]           valid;
  logic        [FastNodeMax-1:0][LlrW-1:0] llr;
  fast_entry_t [   ListSize-1:0]           order;

  hnd_scl_rank u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .step_i (step),
      .valid_i(valid),
      .llr_i  (llr),
      .order_o(order)
  );

  // Expected order: node positions by magnitude, then index, and lanes past the node
  // after them by index
  function automatic int unsigned llr_magnitude(logic [LlrW-1:0] value);
    int signed v;
    v = int'($signed(value));
    return (v < 0) ? -v : v;
  endfunction

  function automatic void expected(output fast_entry_t e[ListSize]);
    bit taken[FastNodeMax];
    for (int i = 0; i < FastNodeMax; i++) taken[i] = 0;
    for (int r = 0; r < int'(ListSize); r++) begin
      int best = -1;
      for (int i = 0; i < FastNodeMax; i++) begin
        if (taken[i]) continue;
        if (best < 0) begin
          best = i;
        end else if (valid[i] && !valid[best]) begin
          best = i;
        end else if (valid[i] && valid[best]) begin
          if (llr_magnitude(llr[i]) < llr_magnitude(llr[best])) best = i;
        end
      end
      taken[best] = 1;
      e[r].pos = FastPosW'(best);
      e[r].mag = MagW'(llr_magnitude(llr[best]));
      e[r].hard = llr[best][LlrW-1];
    end
  endfunction

  // Second reference: a position's rank counts the positions before it (a smaller key, or
  // an equal one at a lower index), and rank r goes out as entry r
  function automatic logic [KeyW-1:0] rank_key(logic lane_valid, logic [LlrW-1:0] value);
    return lane_valid ? KeyW'(llr_magnitude(value)) : {1'b1, {MagW{1'b0}}};
  endfunction

  function automatic void all_pairs(output fast_entry_t e[ListSize]);
    int unsigned rank[FastNodeMax];
    for (int i = 0; i < FastNodeMax; i++) begin
      rank[i] = 0;
      for (int j = 0; j < FastNodeMax; j++) begin
        if (j < i && rank_key(valid[j], llr[j]) <= rank_key(valid[i], llr[i])) rank[i]++;
        if (j > i && rank_key(valid[j], llr[j]) < rank_key(valid[i], llr[i])) rank[i]++;
      end
    end
    for (int r = 0; r < int'(ListSize); r++) begin
      e[r] = '0;
      for (int i = 0; i < FastNodeMax; i++) begin
        if (rank[i] == r) begin
          e[r].pos  = e[r].pos | FastPosW'(i);
          e[r].mag  = e[r].mag | MagW'(llr_magnitude(llr[i]));
          e[r].hard = e[r].hard | llr[i][LlrW-1];
        end
      end
    end
  endfunction

  // What the checks saw
  int unsigned checks;
  int unsigned tie_checks;
  int unsigned small_checks;
  int unsigned top_checks;
  int unsigned mode_seen[NumModes];

  task automatic check(string what);
    fast_entry_t e[ListSize];
    fast_entry_t counted[ListSize];
    int unsigned ties;
    expected(e);
    all_pairs(counted);
    for (int r = 0; r < int'(ListSize); r++) begin
      if (order[r] !== e[r]) begin
        $fatal(1, "%s: rank %0d got pos %0d mag %0d hard %0b, expected %0d %0d %0b (valid %h)",
               what, r, order[r].pos, order[r].mag, order[r].hard, e[r].pos, e[r].mag, e[r].hard,
               valid);
      end
      if (order[r] !== counted[r]) begin
        $fatal(1, "%s: rank %0d got pos %0d mag %0d hard %0b, rank counting gives %0d %0d %0b",
               what, r, order[r].pos, order[r].mag, order[r].hard, counted[r].pos, counted[r].mag,
               counted[r].hard);
      end
    end

    // A tie inside the node among the ranks that go out
    ties = 0;
    for (int r = 1; r < int'(ListSize); r++) begin
      if (valid[e[r].pos] && e[r].mag == e[r-1].mag) ties++;
    end
    checks++;
    if (ties != 0) tie_checks++;
    if (valid != '1) small_checks++;
    for (int r = 0; r < int'(ListSize); r++) begin
      if (valid != '1 && valid[e[r].pos] && e[r].mag == MagW'(LlrMax)) begin
        top_checks++;
        break;
      end
    end
  endtask

  // One ranking: step, check, then check again with the register held
  task automatic rank_once(string what);
    @(negedge clk);
    step = 1'b1;
    @(negedge clk);
    step = 1'b0;
    check(what);
    repeat ($urandom_range(
        0, 2
    )) begin
      @(negedge clk);
      check({what, ", held"});
    end
  endtask

  function automatic logic [LlrW-1:0] signed_llr(int unsigned mag);
    return ($urandom_range(0, 1) == 1) ? LlrW'(-int'(mag)) : LlrW'(mag);
  endfunction

  // Node size from the stage, lanes past it keep stale values as in the node datapath
  task automatic draw_valid();
    int unsigned stage;
    stage = ($urandom_range(0, 3) == 0) ? $urandom_range(0, FastPosW - 1) : FastPosW;
    valid = '0;
    for (int i = 0; i < (1 << stage); i++) valid[i] = 1'b1;
  endtask

  task automatic draw_llr(int unsigned mode);
    int unsigned base;
    base = $urandom_range(0, LlrMax);
    for (int i = 0; i < FastNodeMax; i++) begin
      case (mode)
        0: llr[i] = signed_llr($urandom_range(0, 1));
        1: llr[i] = signed_llr($urandom_range(0, 3));
        2: llr[i] = signed_llr(base);
        3: llr[i] = signed_llr(LlrMax - $urandom_range(0, 1));
        4: llr[i] = signed_llr(i % 8);
        5: llr[i] = signed_llr(FastNodeMax - 1 - i);
        6: llr[i] = signed_llr((i % 4 == 0) ? $urandom_range(0, 2) : $urandom_range(0, LlrMax));
        default: llr[i] = signed_llr($urandom_range(0, LlrMax));
      endcase
    end
  endtask

  int unsigned seed;
  int unsigned count;
  bit sweep;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 20000;
    sweep = $test$plusargs("sweep");
    void'($urandom(seed));
    checks = 0;
    tie_checks = 0;
    small_checks = 0;
    top_checks = 0;
    for (int m = 0; m < NumModes; m++) mode_seen[m] = 0;
    rst_n = 1'b0;
    step  = 1'b0;
    valid = '1;
    llr   = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // The lane mask register keeps its reset value up to the first edge after reset, so
    // the first mask is drawn on a falling edge like every later one
    @(negedge clk);

    if (sweep) begin
      // Every pattern of magnitudes 0 and 1 over 16 lanes, each bit shared by two lanes
      // that sit in different groups of eight, at full size and with random signs
      valid = '1;
      for (int unsigned p = 0; p < (1 << SweepBits); p++) begin
        for (int i = 0; i < FastNodeMax; i++) begin
          llr[i] = signed_llr(int'(p[(i+(i/SweepBits)*5)%SweepBits]));
        end
        rank_once($sformatf("pattern %04h", p));
      end
      if (checks < (1 << SweepBits)) $fatal(1, "only %0d checks", checks);
    end else begin
      for (int unsigned n = 0; n < count; n++) begin
        int unsigned mode;
        mode = $urandom_range(0, NumModes - 1);
        draw_valid();
        draw_llr(mode);
        mode_seen[mode]++;
        rank_once($sformatf("draw %0d, mode %0d", n, mode));
      end
      for (int m = 0; m < NumModes; m++) begin
        if (mode_seen[m] == 0) $fatal(1, "mode %0d never drawn", m);
      end
      if (top_checks == 0) $fatal(1, "no small node with the largest magnitude among its ranks");
      if (small_checks == 0) $fatal(1, "no node below 32 lanes");
    end
    if (tie_checks == 0) $fatal(1, "no ties among the ranks that go out");

    $display("rank: %0d checks, %0d with ties, %0d below 32 lanes, %0d of them with magnitude %0d",
             checks, tie_checks, small_checks, top_checks, LlrMax);
    $display("TEST PASSED");
    $finish;
  end

endmodule
