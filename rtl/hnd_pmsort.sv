// Path-metric sorter: best NumOut of 2 x NumOut candidates
//
// Every pair of candidates is compared in the first stage, each candidate counts the
// candidates that beat it in the second, and the third stage picks the candidate of
// each rank. Candidates rank by metric, then by index, and inactive candidates rank
// after every active one, so the ranks form a strict order and the selection is a
// plain one-hot match. A short sort keeps only the best ShortListSize as survivors,
// which under that order are exactly the best of a list of that size.
module hnd_pmsort
  import hnd_pkg::*;
#(
    parameter  int unsigned NumOut = ListSize,
    localparam int unsigned NumIn  = 2 * NumOut,
    localparam int unsigned IdxW   = $clog2(NumIn),
    localparam int unsigned RankW  = $clog2(NumIn)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,

    input logic                      valid_i,
    input logic                      short_i,
    input logic [NumIn-1:0]          active_i,
    input logic [NumIn-1:0][PmW-1:0] metric_i,

    output logic                        valid_o,
    output logic [NumOut-1:0]           out_active_o,
    output logic [NumOut-1:0][IdxW-1:0] out_index_o,
    output logic [NumOut-1:0][ PmW-1:0] out_metric_o,
    output logic [ NumIn-1:0]           survive_o
);

  `include "hnd_assert.svh"

  localparam int unsigned KeyW = 1 + PmW;

  // Sort key without the index; the index breaks ties
  function automatic logic [KeyW-1:0] sort_key(logic active, logic [PmW-1:0] metric);
    return active ? {1'b0, metric} : {1'b1, {PmW{1'b0}}};
  endfunction

  // Pipeline valids
  logic [2:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  assign valid_o = valid_q[2];

  // Stage 1: pairwise compares, beats_q[i][j] set when i ranks before j (i < j only)
  logic [NumIn-1:0][NumIn-1:0] beats_d;
  logic [NumIn-1:0][NumIn-1:0] beats_q;
  logic [NumIn-1:0]            active1_q;
  logic [NumIn-1:0][  PmW-1:0] metric1_q;
  logic                        short1_q;

  always_comb begin
    beats_d = '0;
    for (int i = 0; i < NumIn; i++) begin
      for (int j = i + 1; j < NumIn; j++) begin
        beats_d[i][j] = sort_key(active_i[i], metric_i[i]) <= sort_key(active_i[j], metric_i[j]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    beats_q   <= beats_d;
    active1_q <= active_i;
    metric1_q <= metric_i;
    short1_q  <= short_i;
  end

  // Stage 2: rank of each candidate
  logic [NumIn-1:0][RankW-1:0] rank_d;
  logic [NumIn-1:0][RankW-1:0] rank_q;
  logic [NumIn-1:0]            active2_q;
  logic [NumIn-1:0][  PmW-1:0] metric2_q;
  logic [RankW-1:0]            keep2_q;

  always_comb begin
    for (int i = 0; i < NumIn; i++) begin
      rank_d[i] = '0;
      for (int j = 0; j < NumIn; j++) begin
        if (j < i) begin
          rank_d[i] = rank_d[i] + RankW'(beats_q[j][i]);
        end else if (j > i) begin
          rank_d[i] = rank_d[i] + RankW'(!beats_q[i][j]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rank_q    <= rank_d;
    active2_q <= active1_q;
    metric2_q <= metric1_q;
    keep2_q   <= short1_q ? RankW'(ShortListSize) : RankW'(NumOut);
  end

  // Stage 3: one candidate per rank
  logic [NumOut-1:0]           out_active_d;
  logic [NumOut-1:0][IdxW-1:0] out_index_d;
  logic [NumOut-1:0][ PmW-1:0] out_metric_d;
  logic [ NumIn-1:0]           survive_d;

  always_comb begin
    out_active_d = '0;
    out_index_d  = '0;
    out_metric_d = '0;
    for (int r = 0; r < NumOut; r++) begin
      for (int i = 0; i < NumIn; i++) begin
        if (rank_q[i] == RankW'(r)) begin
          out_active_d[r] = out_active_d[r] | active2_q[i];
          out_index_d[r]  = out_index_d[r] | IdxW'(i);
          out_metric_d[r] = out_metric_d[r] | metric2_q[i];
        end
      end
    end
    for (int i = 0; i < NumIn; i++) begin
      survive_d[i] = active2_q[i] && (rank_q[i] < keep2_q);
    end
  end

  always_ff @(posedge clk_i) begin
    out_active_o <= out_active_d;
    out_index_o  <= out_index_d;
    out_metric_o <= out_metric_d;
    survive_o    <= survive_d;
  end

  // Ranks are a permutation of 0 .. NumIn-1
  logic [NumIn-1:0] rank_seen;

  always_comb begin
    rank_seen = '0;
    for (int i = 0; i < NumIn; i++) begin
      rank_seen[rank_q[i]] = 1'b1;
    end
  end

  `HND_ASSERT(a_ranks_distinct, valid_q[1] |-> (&rank_seen))
  `HND_ASSERT(a_valid_known, !$isunknown({valid_i, flush_i}))
  `HND_ASSERT(a_input_known, valid_i |-> !$isunknown({short_i, active_i, metric_i}))
  `HND_ASSERT(a_active_first, valid_o |-> (out_active_o == NumOut'((1 << $countones(out_active_o)
                              ) - 1)))
  `HND_ASSERT(a_survivors, valid_o |-> ($countones(survive_o) == (($past(short_i, 3) && $countones
                           (out_active_o) > ShortListSize) ? ShortListSize : $countones
                           (out_active_o))))

endmodule
