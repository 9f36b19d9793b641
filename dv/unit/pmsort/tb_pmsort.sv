// Sorter testbench: both widths against a selection sort, random and corner metric sets, full and
// short sorts
module tb_pmsort;
  import hnd_pkg::*;

  localparam int unsigned Latency = 3;
  localparam int unsigned NumCycles = 20000;

  logic clk;
  logic rst_n;
  logic flush;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stimulus shared by both widths; the narrow sorter sees the first 8 candidates
  logic                 in_valid;
  logic                 in_short;
  logic [15:0]          in_active;
  logic [15:0][PmW-1:0] in_metric;

  logic                 big_valid;
  logic [ 7:0]          big_out_active;
  logic [ 7:0][    3:0] big_out_index;
  logic [ 7:0][PmW-1:0] big_out_metric;
  logic [15:0]          big_survive;

  logic                 small_valid;
  logic [ 3:0]          small_out_active;
  logic [ 3:0][    2:0] small_out_index;
  logic [ 3:0][PmW-1:0] small_out_metric;
  logic [ 7:0]          small_survive;

  hnd_pmsort #(
      .NumOut(8)
  ) u_big (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .valid_i     (in_valid),
      .short_i     (in_short),
      .active_i    (in_active),
      .metric_i    (in_metric),
      .valid_o     (big_valid),
      .out_active_o(big_out_active),
      .out_index_o (big_out_index),
      .out_metric_o(big_out_metric),
      .survive_o   (big_survive)
  );

  hnd_pmsort #(
      .NumOut(4)
  ) u_small (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .valid_i     (in_valid),
      .short_i     (in_short),
      .active_i    (in_active[7:0]),
      .metric_i    (in_metric[7:0]),
      .valid_o     (small_valid),
      .out_active_o(small_out_active),
      .out_index_o (small_out_index),
      .out_metric_o(small_out_metric),
      .survive_o   (small_survive)
  );

  // Expected outcome of one sort
  typedef struct {
    int unsigned order[16];
    bit          active[16];
    int unsigned metric[16];
    bit          survive[16];
  } expect_t;

  // Selection sort: repeatedly take the best remaining candidate
  function automatic expect_t reference(int unsigned n, int unsigned keep, logic [15:0] active,
                                        logic [15:0][PmW-1:0] metric);
    expect_t e;
    bit taken[16];
    for (int i = 0; i < 16; i++) begin
      taken[i] = 0;
      e.survive[i] = 0;
    end
    for (int r = 0; r < int'(n); r++) begin
      int best = -1;
      for (int i = 0; i < int'(n); i++) begin
        if (taken[i]) continue;
        if (best < 0) begin
          best = i;
        end else if (active[i] && !active[best]) begin
          best = i;
        end else if (active[i] && active[best] && metric[i] < metric[best]) begin
          best = i;
        end
      end
      taken[best] = 1;
      e.order[r]  = best;
      e.active[r] = active[best];
      e.metric[r] = metric[best];
      if (r < int'(keep) && active[best]) e.survive[best] = 1;
    end
    return e;
  endfunction

  expect_t big_q[$];
  expect_t small_q[$];
  int unsigned checks;
  int unsigned corner_all_equal;
  int unsigned corner_inactive;
  int unsigned short_sorts;

  // Metric sets
  int unsigned seed;
  int unsigned mode;

  task automatic draw();
    int unsigned base;
    mode = $urandom_range(0, 9);
    base = $urandom_range(0, PmMax);
    for (int i = 0; i < 16; i++) begin
      case (mode)
        0: in_metric[i] = PmW'(base);
        1: in_metric[i] = PmW'($urandom_range(0, 3));
        2: in_metric[i] = (i % 2 == 0) ? PmW'(base) : PmW'(PmMax);
        3: in_metric[i] = PmW'(PmMax - $urandom_range(0, 2));
        4: in_metric[i] = PmW'(15 - i);
        default: in_metric[i] = PmW'($urandom_range(0, PmMax));
      endcase
    end
    case ($urandom_range(
        0, 5
    ))
      0: in_active = '1;
      1: in_active = 16'($urandom);
      2: begin
        // Slot pairs, the first slots filled
        int unsigned slots = $urandom_range(1, 8);
        in_active = '0;
        for (int s = 0; s < int'(slots); s++) in_active[2*s+:2] = 2'b11;
      end
      3: begin
        // Frozen leaf: bit-0 candidates only
        in_active = '0;
        for (int s = 0; s < 8; s++) in_active[2*s] = $urandom_range(0, 1) == 1 || s == 0;
      end
      4: in_active = '0;
      default: in_active = '1;
    endcase
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_short = 1'b0;
    in_active = '0;
    in_metric = '0;
    checks = 0;
    short_sorts = 0;
    corner_all_equal = 0;
    corner_inactive = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cyc = 0; cyc < NumCycles; cyc++) begin
      @(negedge clk);
      flush = 1'b0;
      in_valid = $urandom_range(0, 3) != 0;
      in_short = $urandom_range(0, 3) == 0;
      draw();

      // Reset or flush in mid-traffic: drop what is in flight
      if (cyc == NumCycles / 2) begin
        rst_n = 1'b0;
        big_q.delete();
        small_q.delete();
        in_valid = 1'b0;
      end else if (cyc == NumCycles / 2 + 2) begin
        rst_n = 1'b1;
      end else if (cyc % 997 == 500) begin
        // The sort at the outputs now is still checked at the next edge
        flush = 1'b1;
        while (big_q.size() > (big_valid ? 1 : 0)) void'(big_q.pop_back());
        while (small_q.size() > (small_valid ? 1 : 0)) void'(small_q.pop_back());
        in_valid = 1'b0;
      end

      if (in_valid && rst_n) begin
        big_q.push_back(reference(16, in_short ? ShortListSize : 8, in_active, in_metric));
        small_q.push_back(reference(8, in_short ? ShortListSize : 4, in_active, in_metric));
        if (in_short) short_sorts++;
        if (mode == 0 && in_active == '1) corner_all_equal++;
        if (in_active != '1) corner_inactive++;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (Latency + 2) @(posedge clk);

    if (big_q.size() != 0 || small_q.size() != 0) $fatal(1, "sorts left unchecked");
    if (checks < NumCycles / 2) $fatal(1, "only %0d checks", checks);
    if (corner_all_equal == 0 || corner_inactive == 0 || short_sorts == 0)
      $fatal(1, "corner cases not reached");
    $display(
        "pmsort: %0d checks, %0d all-equal sets, %0d with inactive candidates, %0d short sorts",
        checks, corner_all_equal, corner_inactive, short_sorts);
    $display("TEST PASSED");
    $finish;
  end

  // Output checks
  always @(posedge clk) begin
    if (rst_n) begin
      if (big_valid) begin
        expect_t e;
        if (big_q.size() == 0) $fatal(1, "unexpected output of the 8-of-16 sorter");
        e = big_q.pop_front();
        for (int r = 0; r < 8; r++) begin
          if (big_out_active[r] !== e.active[r] ||
              (e.active[r] && (big_out_index[r] !== 4'(e.order[r]) ||
                               big_out_metric[r] !== PmW'(e.metric[r])))) begin
            $fatal(1, "8-of-16 rank %0d: got active %0b index %0d metric %0d, expected %0b %0d %0d",
                   r, big_out_active[r], big_out_index[r], big_out_metric[r], e.active[r],
                   e.order[r], e.metric[r]);
          end
        end
        for (int i = 0; i < 16; i++) begin
          if (big_survive[i] !== e.survive[i]) $fatal(1, "8-of-16 survivor %0d wrong", i);
        end
        checks++;
      end
      if (small_valid) begin
        expect_t e;
        if (small_q.size() == 0) $fatal(1, "unexpected output of the 4-of-8 sorter");
        e = small_q.pop_front();
        for (int r = 0; r < 4; r++) begin
          if (small_out_active[r] !== e.active[r] ||
              (e.active[r] && (small_out_index[r] !== 3'(e.order[r]) ||
                               small_out_metric[r] !== PmW'(e.metric[r])))) begin
            $fatal(1, "4-of-8 rank %0d: got active %0b index %0d metric %0d, expected %0b %0d %0d",
                   r, small_out_active[r], small_out_index[r], small_out_metric[r], e.active[r],
                   e.order[r], e.metric[r]);
          end
        end
        for (int i = 0; i < 8; i++) begin
          if (small_survive[i] !== e.survive[i]) $fatal(1, "4-of-8 survivor %0d wrong", i);
        end
      end
    end
  end

  // Watchdog
  initial begin
    #(10 * (NumCycles + 1000));
    $fatal(1, "watchdog");
  end

endmodule
