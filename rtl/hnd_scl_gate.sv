// Escalation gate of a short first pass
//
// When the first pass of a job has ended we decide whether a full second pass follows.
// The first cycle registers the accept (some match flagged at or above the job's
// MARGIN_THRESH, with the flags the result stage takes), the normalization sum and the
// gate entry scaled by the mean channel magnitude. The second compares the sum against
// that limit, so the result is out two cycles after the start. An entry of 4095 sets no
// limit, even with a mean of 0.
module hnd_scl_gate
  import hnd_pkg::*;
#(
    localparam int unsigned MeanW = LlrW - 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,

    // First pass where it ended
    input logic                final_valid_i,
    input logic [ NumHyps-1:0] match_i,
    input logic [ NumHyps-1:0] accept_i,
    input logic [NormSumW-1:0] normsum_i,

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
  localparam int unsigned CompareW = (NormSumW > LimitW) ? NormSumW : LimitW;

  // Stage 1: accept, normalization sum, scaled entry
  logic                busy_q;
  logic                accept_q;
  logic                no_limit_q;
  logic [NormSumW-1:0] normsum_q;
  logic [ProductW-1:0] product_q;
  logic                accept_d;

  assign accept_d = final_valid_i && ((match_i & accept_i) != '0);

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
      normsum_q  <= normsum_i;
      product_q  <= ProductW'(entry_i) * ProductW'(mean_i);
    end
  end

  // Stage 2: 16 x U <= entry x mean, taken as U <= (entry x mean) / 16 like the metric stop.
  // Every list pass normalizes, so the best live metric is 0 and U is the sum alone.
  logic              valid_q;
  logic              accept2_q;
  logic              metric_ok_q;
  logic [LimitW-1:0] limit;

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
      metric_ok_q <= no_limit_q || (CompareW'(normsum_q) <= CompareW'(limit));
    end
  end

  assign escalate_o = metric_ok_q;

  assign valid_o    = valid_q;
  assign accept_o   = accept2_q;

  `HND_ASSERT(a_one_at_a_time, start_i |-> !busy_q)
  `HND_COVER(c_held_back, valid_q && !accept2_q && !metric_ok_q)
  `HND_COVER(c_no_limit_mean_zero, busy_q && no_limit_q && (product_q == '0) && (normsum_q != '0))
  `HND_COVER(
      c_limit_equal,
      busy_q && !no_limit_q && (CompareW'(limit) == CompareW'(normsum_q)) && (product_q[MstopFrac-1:0] == '0))
  `HND_ASSERT_KNOWN(a_start_known, start_i)

endmodule
