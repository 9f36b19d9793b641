// Escalation gate of a short first pass
//
// When the first pass of a job has ended we decide whether a full second pass follows.
// The first cycle registers the accept (some match flagged at or above the job's
// MARGIN_THRESH, with the flags the result stage takes), the lowest live metric and the
// gate entry scaled by the mean channel magnitude, and the second compares the
// unnormalized best metric against that limit, so the result is out two cycles after the
// start. An entry of 4095 sets no limit, even with a mean of 0.
module hnd_scl_gate
  import hnd_pkg::*;
#(
    localparam int unsigned MeanW = LlrW - 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,

    // First pass where it ended
    input logic                         final_valid_i,
    input logic [ NumHyps-1:0]          match_i,
    input logic [ NumHyps-1:0]          accept_i,
    input logic [ListSize-1:0]          active_i,
    input logic [ListSize-1:0][PmW-1:0] metric_i,
    input logic [NormSumW-1:0]          normsum_i,

    // Job settings
    input logic [MstopEntryW-1:0] entry_i,
    input logic [      MeanW-1:0] mean_i,

    output logic valid_o,
    output logic accept_o,
    output logic escalate_o
);

  `include "hnd_assert.svh"

  localparam int unsigned ProductW = MstopEntryW + MeanW;
  localparam int unsigned LimitW = ProductW - MstopFrac;
  localparam int unsigned BestW = NormSumW + 1;

  // Stage 1: accept, lowest live metric, scaled entry
  logic                busy_q;
  logic                accept_q;
  logic                no_limit_q;
  logic [     PmW-1:0] low_q;
  logic [NormSumW-1:0] normsum_q;
  logic [ProductW-1:0] product_q;
  logic                accept_d;
  logic [     PmW-1:0] low_d;

  assign accept_d = final_valid_i && ((match_i & accept_i) != '0);

  // Lowest live metric as a tree of pairwise minimums, three compares deep
  always_comb begin
    logic [ListSize-1:0][PmW-1:0] low;
    for (int s = 0; s < ListSize; s++) begin
      low[s] = active_i[s] ? metric_i[s] : '1;
    end
    for (int width = ListSize >> 1; width >= 1; width = width >> 1) begin
      for (int s = 0; s < width; s++) begin
        low[s] = (low[2*s+1] < low[2*s]) ? low[2*s+1] : low[2*s];
      end
    end
    low_d = low[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      accept_q   <= accept_d;
      no_limit_q <= (entry_i == '1);
      low_q      <= low_d;
      normsum_q  <= normsum_i;
      product_q  <= ProductW'(entry_i) * ProductW'(mean_i);
    end
  end

  // Stage 2: 16 x U <= entry x mean, taken as U <= (entry x mean) / 16 like the metric stop
  logic              valid_q;
  logic              accept2_q;
  logic              metric_ok_q;
  logic [ BestW-1:0] best;
  logic [LimitW-1:0] limit;

  assign best  = BestW'(normsum_q) + BestW'(low_q);
  assign limit = LimitW'(product_q >> MstopFrac);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= busy_q && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy_q) begin
      accept2_q   <= accept_q;
      metric_ok_q <= no_limit_q || (best <= BestW'(limit));
    end
  end

  assign escalate_o = metric_ok_q;

  assign valid_o    = valid_q;
  assign accept_o   = accept2_q;

  `HND_ASSERT(a_one_at_a_time, start_i |-> !busy_q)
  `HND_ASSERT(a_live_list, start_i |-> (active_i != '0))
  `HND_ASSERT(a_best_normalized, busy_q |-> (low_q == '0))
  `HND_COVER(c_held_back, valid_q && !accept2_q && !metric_ok_q)
  `HND_COVER(c_no_limit_mean_zero, busy_q && no_limit_q && (product_q == '0) && (best != '0))
  `HND_COVER(c_limit_equal,
             busy_q && !no_limit_q && (BestW'(limit) == best) && (product_q[MstopFrac-1:0] == '0))
  `HND_ASSERT_KNOWN(a_start_known, start_i)

endmodule
