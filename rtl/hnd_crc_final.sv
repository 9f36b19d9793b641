// Final CRC check of one decode, nine hypotheses against eight paths
//
// The first stage compares every syndrome with every expected value and every metric pair, the
// second turns the compares into one-hot winners and the best other path of each slot,
// and the third selects the metric and margin of each winner. The path state stays still
// from EvtEnd until the result is taken, because the apply stage holds, so we read the
// winners' payloads straight from it rather than keeping a copy.
module hnd_crc_final
  import hnd_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    input  logic                                  start_i,
    input  logic       [ListSize-1:0]             active_i,
    input  logic       [ListSize-1:0][   PmW-1:0] metric_i,
    input  logic       [ListSize-1:0]             failed_i,
    input  logic       [ListSize-1:0][CrcLen-1:0] syndrome_i,
    input  logic       [ListSize-1:0][  AMax-1:0] payload_i,
    input  logic       [ NumHyps-1:0][CrcLen-1:0] expect_i,
    input  logic       [ NumHyps-1:0]             first_i,
    output logic                                  busy_o,
    output logic                                  final_valid_o,
    input  logic                                  final_ready_i,
    output crc_final_t                            final_o
);

  `include "hnd_assert.svh"

  typedef logic [ListSize-1:0] slot_mask_t;

  // Compare stage
  logic                                 compare_valid_q;
  slot_mask_t [ NumHyps-1:0]            match_q;
  slot_mask_t [ListSize-1:0]            beats_q;
  slot_mask_t                           active_q;
  logic       [ListSize-1:0][  PmW-1:0] metric_q;

  // Select stage
  logic                                 select_valid_q;
  slot_mask_t [ NumHyps-1:0]            winner_q;
  logic       [ListSize-1:0][  PmW-1:0] other_q;
  slot_mask_t                           alone_q;

  // Output register
  logic                                 final_valid_q;
  logic       [ NumHyps-1:0]            result_match_q;
  logic       [ NumHyps-1:0][SlotW-1:0] result_path_q;
  logic       [ NumHyps-1:0][  PmW-1:0] result_metric_q;
  logic       [ NumHyps-1:0][  PmW-1:0] result_margin_q;
  slot_mask_t [ NumHyps-1:0]            result_winner_q;

  // Syndrome and metric compares; beats[s][t] means s ranks ahead of t
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int h = 0; h < NumHyps; h++) begin
        for (int s = 0; s < ListSize; s++) begin
          match_q[h][s] <= first_i[h] && active_i[s] && !failed_i[s] &&
              (syndrome_i[s] == expect_i[h]);
        end
      end
      for (int s = 0; s < ListSize; s++) begin
        for (int t = 0; t < ListSize; t++) begin
          if (s < t) begin
            beats_q[s][t] <= (metric_i[s] <= metric_i[t]);
          end else if (s > t) begin
            beats_q[s][t] <= (metric_i[s] < metric_i[t]);
          end else begin
            beats_q[s][t] <= 1'b0;
          end
        end
      end
      active_q <= active_i;
      metric_q <= metric_i;
    end
  end

  // Winner per hypothesis and best other path per slot, both one-hot
  always_ff @(posedge clk_i) begin
    if (compare_valid_q) begin
      for (int r = 0; r < NumHyps; r++) begin
        for (int s = 0; s < ListSize; s++) begin
          winner_q[r][s] <= match_q[r][s] && (&(beats_q[s] | ~match_q[r] | (ListSize'(1) << s)));
        end
      end
      for (int w = 0; w < ListSize; w++) begin
        logic [PmW-1:0] best;
        slot_mask_t others;
        others = active_q & ~(ListSize'(1) << w);
        best   = '0;
        for (int s = 0; s < ListSize; s++) begin
          if (others[s] && (&(beats_q[s] | ~others | (ListSize'(1) << s)))) begin
            best = best | metric_q[s];
          end
        end
        other_q[w] <= best;
        alone_q[w] <= (others == '0);
      end
    end
  end

  // Metric, margin and payload of each winner
  always_ff @(posedge clk_i) begin
    if (select_valid_q) begin
      for (int r = 0; r < NumHyps; r++) begin
        logic [PmW-1:0] metric;
        logic [PmW-1:0] other;
        logic alone;
        logic [SlotW-1:0] path;
        metric = '0;
        other  = '0;
        alone  = 1'b0;
        path   = '0;
        for (int s = 0; s < ListSize; s++) begin
          if (winner_q[r][s]) begin
            metric = metric | metric_q[s];
            other  = other | other_q[s];
            alone  = alone | alone_q[s];
            path   = path | SlotW'(s);
          end
        end
        result_match_q[r]  <= |winner_q[r];
        result_winner_q[r] <= winner_q[r];
        result_path_q[r]   <= path;
        result_metric_q[r] <= metric;

        // A winner behind another path gets margin 0 rather than a negative one
        if (!(|winner_q[r])) begin
          result_margin_q[r] <= '0;
        end else if (alone) begin
          result_margin_q[r] <= PmW'(PmMax);
        end else if (other >= metric) begin
          result_margin_q[r] <= other - metric;
        end else begin
          result_margin_q[r] <= '0;
        end
      end
    end
  end

  // Stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      select_valid_q  <= 1'b0;
      final_valid_q   <= 1'b0;
    end else if (flush_i) begin
      compare_valid_q <= 1'b0;
      select_valid_q  <= 1'b0;
      final_valid_q   <= 1'b0;
    end else begin
      compare_valid_q <= start_i;
      select_valid_q  <= compare_valid_q;
      if (select_valid_q) begin
        final_valid_q <= 1'b1;
      end else if (final_ready_i) begin
        final_valid_q <= 1'b0;
      end
    end
  end

  assign busy_o        = compare_valid_q || select_valid_q;
  assign final_valid_o = final_valid_q;

  always_comb begin
    final_o.match  = result_match_q;
    final_o.path   = result_path_q;
    final_o.metric = result_metric_q;
    final_o.margin = result_margin_q;
    for (int r = 0; r < NumHyps; r++) begin
      final_o.payload[r] = '0;
      for (int s = 0; s < ListSize; s++) begin
        if (result_winner_q[r][s]) begin
          final_o.payload[r] = final_o.payload[r] | payload_i[s];
        end
      end
    end
  end

  function automatic logic winners_sound(slot_mask_t [NumHyps-1:0] winner,
                                         slot_mask_t [NumHyps-1:0] match);
    winners_sound = 1'b1;
    for (int r = 0; r < NumHyps; r++) begin
      if (((winner[r] & (winner[r] - 1'b1)) != '0) || ((winner[r] & ~match[r]) != '0) ||
          ((|winner[r]) != (|match[r]))) begin
        winners_sound = 1'b0;
      end
    end
  endfunction

  `HND_ASSERT(final_one_at_a_time, start_i |-> !(busy_o || final_valid_q))
  `HND_ASSERT(final_winners_sound, select_valid_q |-> winners_sound(winner_q, match_q))
  `HND_ASSERT(final_hold, (final_valid_q && !final_ready_i && !flush_i) |=> final_valid_q)
  `HND_ASSERT(final_stable, (final_valid_q && !final_ready_i && !flush_i) |=> $stable(final_o))
  `HND_ASSERT_KNOWN(final_valid_known, final_valid_q)

endmodule
