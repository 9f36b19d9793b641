// Path list: metrics, candidate sort, slot placement and normalization
//
// A decision launches one pass with the two costs of every slot: the candidate metrics
// go straight into the sorter, and three cycles later the survivors are placed and
// normalized in a single cycle, so a new pass can follow every four cycles. A frozen
// bit or Rate-0 node offers the bit-0 candidates only, which keeps every path in its
// slot and just normalizes. Inside a Rate-1 or SPC node the next fork is launched in
// the placement cycle itself: the metrics of every candidate's child for the next
// fork are prepared one cycle ahead, so placement only selects them and a fork
// takes three cycles. The placement goes out both in its own cycle and registered
// once more, for the partial sums, the pointer tables and the CRC event. A pass takes
// its metric-stop threshold at launch, and the room left under it is registered ahead
// of the placement, so the stop is a single compare against the best survivor. In a
// short pass only slots 0 and 1 are ever live, and the sorter keeps two survivors.
module hnd_scl_list
  import hnd_pkg::*;
#(
    localparam int unsigned NumCands = 2 * ListSize,
    localparam int unsigned CandW = $clog2(NumCands),
    localparam int unsigned CostW = $clog2(NMax / 2 * LlrMax + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  init_i,
    input logic  abort_i,
    input list_e list_i,

    // Decision pass
    input logic                           launch_i,
    input logic                           info_i,
    input logic [ListSize-1:0][CostW-1:0] cost0_i,
    input logic [ListSize-1:0][CostW-1:0] cost1_i,

    // Next fork of a node, launched on placement: costs of each candidate's child
    input  logic                                     chain_i,
    input  logic [ListSize-1:0][1:0][1:0][CostW-1:0] next_cost_i,
    output logic                                     chained_o,

    // Metric stop
    input logic                    stop_en_i,
    input logic [MstopThreshW-1:0] stop_thresh_i,

    output logic                         busy_o,
    output logic                         stop_o,
    output logic [ListSize-1:0]          active_o,
    output logic [ListSize-1:0][PmW-1:0] metric_o,
    output logic [NormSumW-1:0]          normsum_o,

    // Placement in the cycle the list changes, for the node costs
    output logic                           place_now_o,
    output logic [ListSize-1:0][SlotW-1:0] place_now_src_o,
    output logic [ListSize-1:0]            place_now_bit_o,
    output logic [ListSize-1:0]            place_now_active_o,

    // Placement, one cycle after the list changed
    output logic                           place_valid_o,
    output logic [ListSize-1:0][SlotW-1:0] place_src_o,
    output logic [ListSize-1:0]            place_bit_o
);

  `include "hnd_assert.svh"

  // List state
  logic        [    ListSize-1:0]          active_q;
  logic        [    ListSize-1:0]          active_d;
  logic        [    ListSize-1:0][PmW-1:0] pm_q;
  logic        [    ListSize-1:0][PmW-1:0] pm_d;
  logic        [    NormSumW-1:0]          normsum_q;
  logic        [    NormSumW-1:0]          normsum_d;
  logic                                    stop_q;
  logic                                    stop_d;
  logic                                    pending_q;

  // Metric-stop threshold of the pass and the room left under it
  logic        [MstopThreshW-1:0]          thresh_q;
  logic signed [    NormSumW+1:0]          room_q;

  // Candidates
  logic                                    chain;
  logic        [    NumCands-1:0]          chain_active;
  logic        [    NumCands-1:0][PmW-1:0] chain_metric;
  logic        [    NumCands-1:0]          cand_active;
  logic        [    NumCands-1:0][PmW-1:0] cand_metric;
  logic        [    NumCands-1:0][PmW-1:0] cand_q;

  localparam int unsigned SumW = CostW + 1;

  function automatic logic [PmW-1:0] add_cost(logic [PmW-1:0] pm, logic [CostW-1:0] cost);
    logic [SumW-1:0] sum;
    sum = SumW'(pm) + SumW'(cost);
    return (sum > SumW'(PmMax)) ? PmW'(PmMax) : sum[PmW-1:0];
  endfunction

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      for (int b = 0; b < 2; b++) begin
        cand_metric[2*s+b] = add_cost(pm_q[s], (b == 0) ? cost0_i[s] : cost1_i[s]);
        cand_active[2*s+b] = active_q[s] && (info_i || (b == 0));
      end
    end
  end

  // Sorter. It samples its inputs in every cycle, so every candidate goes in as all ones
  // unless a pass loads it live. Between passes the node's costs are undefined, and an idle
  // slot's costs come from LLR blocks that no path has written. In a four-state gate-level
  // run the X of the sorter's outputs otherwise reached pm_q through its synthesized hold
  // logic, whose gates rejoin the placement data although no placement takes place.
  logic                           sort_load;
  logic [NumCands-1:0]            sort_in_active;
  logic [NumCands-1:0][  PmW-1:0] sort_in_metric;
  logic                           sort_valid;
  logic [ListSize-1:0]            sort_active;
  logic [ListSize-1:0][CandW-1:0] sort_index;
  logic [ListSize-1:0][  PmW-1:0] sort_metric;
  logic [NumCands-1:0]            survive;

  hnd_pmsort #(
      .NumOut(ListSize)
  ) u_pmsort (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (abort_i || init_i),
      .valid_i     (sort_load),
      .short_i     (list_i == ListShort),
      .active_i    (sort_in_active),
      .metric_i    (sort_in_metric),
      .valid_o     (sort_valid),
      .out_active_o(sort_active),
      .out_index_o (sort_index),
      .out_metric_o(sort_metric),
      .survive_o   (survive)
  );

  // Placement
  logic                              place;
  logic [ListSize-1:0]               keep;
  logic [ListSize-1:0]               both;
  logic [ListSize-1:0]               free;
  logic [ListSize-1:0][     SlotW:0] both_rank;
  logic [ListSize-1:0][     SlotW:0] free_rank;
  logic [     SlotW:0]               both_seen;
  logic [     SlotW:0]               free_seen;
  logic [ListSize-1:0][ListSize-1:0] child_of;
  logic [ListSize-1:0]               child;
  logic [ListSize-1:0][   SlotW-1:0] src_d;
  logic [ListSize-1:0]               bit_d;
  logic [ListSize-1:0][     PmW-1:0] chosen;
  logic [     PmW-1:0]               best;

  assign place = sort_valid && pending_q && !abort_i && !init_i;
  assign best  = sort_metric[0];

  // Child metrics of every candidate for a chained fork, normalized ahead of the sort
  logic [     PmW-1:0]               low_q;
  logic [NumCands-1:0][1:0][PmW-1:0] child_q;
  logic [     PmW-1:0]               low_d;

  // Smallest live candidate as a tree of pairwise minimums, four compares deep
  always_comb begin
    logic [NumCands-1:0][PmW-1:0] low;
    for (int k = 0; k < NumCands; k++) begin
      low[k] = active_q[k/2] ? cand_q[k] : '1;
    end
    for (int width = NumCands >> 1; width >= 1; width = width >> 1) begin
      for (int k = 0; k < width; k++) begin
        low[k] = (low[2*k+1] < low[2*k]) ? low[2*k+1] : low[2*k];
      end
    end
    low_d = low[0];
  end

  always_ff @(posedge clk_i) begin
    low_q <= low_d;
    for (int k = 0; k < NumCands; k++) begin
      for (int b = 0; b < 2; b++) begin
        child_q[k][b] <= add_cost(cand_q[k] - low_q, next_cost_i[k/2][k%2][b]);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      keep[s] = survive[2*s] || survive[2*s+1];
      both[s] = survive[2*s] && survive[2*s+1];
      free[s] = !keep[s];
    end
    both_seen = '0;
    free_seen = '0;
    for (int s = 0; s < ListSize; s++) begin
      both_rank[s] = both_seen;
      free_rank[s] = free_seen;
      both_seen = both_seen + (SlotW + 1)'(both[s]);
      free_seen = free_seen + (SlotW + 1)'(free[s]);
    end

    // The k-th slot with both candidates fills the k-th free slot
    for (int f = 0; f < ListSize; f++) begin
      for (int s = 0; s < ListSize; s++) begin
        child_of[f][s] = free[f] && both[s] && (free_rank[f] == both_rank[s]);
      end
      child[f] = |child_of[f];
    end

    for (int f = 0; f < ListSize; f++) begin
      src_d[f]  = SlotW'(f);
      bit_d[f]  = !survive[2*f];
      chosen[f] = survive[2*f] ? cand_q[2*f] : cand_q[2*f+1];
      if (child[f]) begin
        src_d[f]  = '0;
        bit_d[f]  = 1'b1;
        chosen[f] = '0;
        for (int s = 0; s < ListSize; s++) begin
          if (child_of[f][s]) begin
            src_d[f]  = src_d[f] | SlotW'(s);
            chosen[f] = chosen[f] | cand_q[2*s+1];
          end
        end
      end
    end
  end

  // Chained launch

  always_comb begin
    for (int f = 0; f < ListSize; f++) begin
      for (int b = 0; b < 2; b++) begin
        chain_active[2*f+b] = keep[f] || child[f];
        chain_metric[2*f+b] = child_q[{src_d[f], bit_d[f]}][b];
      end
    end
  end

  assign chain     = place && chain_i && !stop_d;
  assign chained_o = chain;

  assign sort_load = launch_i || chain;

  always_comb begin
    for (int k = 0; k < NumCands; k++) begin
      sort_in_active[k] = chain ? chain_active[k] : cand_active[k];
      sort_in_metric[k] = '1;
      if (sort_load && sort_in_active[k]) begin
        sort_in_metric[k] = chain ? chain_metric[k] : cand_metric[k];
      end
    end
  end

  always_comb begin
    active_d  = active_q;
    pm_d      = pm_q;
    normsum_d = normsum_q;
    stop_d    = stop_q;
    if (place) begin
      active_d = keep | child;
      for (int s = 0; s < ListSize; s++) begin
        pm_d[s] = active_d[s] ? chosen[s] - best : '0;
      end
      normsum_d = ((NormSumW + 1)'(normsum_q) + (NormSumW + 1)'(best) > (NormSumW + 1)'({NormSumW{1'b1}}))
                ? {NormSumW{1'b1}} : normsum_q + NormSumW'(best);
      stop_d = stop_q || (stop_en_i && ($signed((NormSumW + 2)'(best)) > room_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= '0;
      pm_q          <= '0;
      normsum_q     <= '0;
      stop_q        <= 1'b0;
      pending_q     <= 1'b0;
      place_valid_o <= 1'b0;
      place_src_o   <= '0;
      place_bit_o   <= '0;
      cand_q        <= '0;
      thresh_q      <= '0;
      room_q        <= '0;
    end else if (init_i || abort_i) begin
      active_q      <= ListSize'(init_i);
      pm_q          <= '0;
      normsum_q     <= '0;
      stop_q        <= 1'b0;
      pending_q     <= 1'b0;
      place_valid_o <= 1'b0;
    end else begin
      active_q      <= active_d;
      pm_q          <= pm_d;
      normsum_q     <= normsum_d;
      stop_q        <= stop_d;
      place_valid_o <= place;
      room_q        <= $signed((NormSumW + 2)'(thresh_q)) - $signed((NormSumW + 2)'(normsum_q));
      if (launch_i) begin
        thresh_q  <= stop_thresh_i;
        pending_q <= 1'b1;
      end else if (place && !chain) begin
        pending_q <= 1'b0;
      end
      if (sort_load) begin
        cand_q <= sort_in_metric;
      end
      if (place) begin
        place_src_o <= src_d;
        place_bit_o <= bit_d;
      end
    end
  end

  // Only the best survivor's metric is needed here
  logic unused_sort;
  assign unused_sort        = ^{sort_active[ListSize-1:1], sort_index, sort_metric[ListSize-1:1]};

  assign place_now_o        = place;
  assign place_now_src_o    = src_d;
  assign place_now_bit_o    = bit_d;
  assign place_now_active_o = active_d;

  assign busy_o             = pending_q;
  assign stop_o             = stop_q;
  assign active_o           = active_q;
  assign metric_o           = pm_q;
  assign normsum_o          = normsum_q;

  // One pass at a time, on a list with at least one path
  // Launch to placement in three cycles, so a new pass can start every four
  `HND_ASSERT(a_place_latency, place |-> $past(launch_i || chain, 3))
  `HND_ASSERT(a_room_settled, place |-> (room_q == $signed((NormSumW + 2)'(thresh_q)) - $signed
                              ((NormSumW + 2)'(normsum_q))))
  `HND_ASSERT(a_low_is_best, chain |-> (low_q == best))
  `HND_ASSERT(a_one_pass, launch_i |-> !pending_q)
  `HND_ASSERT(a_launch_live, launch_i |-> (active_q != '0))
  `HND_ASSERT(a_result_expected, (sort_valid && !init_i && !abort_i) |-> pending_q)
  `HND_ASSERT(a_best_active, place |-> sort_active[0])
  `HND_ASSERT(a_children_matched, place |-> ($countones(child) == $countones(both)))
  `HND_ASSERT(a_not_empty, place |-> ((keep | child) != '0))
  `HND_ASSERT(a_children_in_free_slots, place |-> ((keep & child) == '0))
  `HND_ASSERT(a_known, !$isunknown({init_i, abort_i, launch_i, list_i}))
  `HND_ASSERT(a_sort_in_known, !$isunknown({sort_load, sort_in_active, sort_in_metric}))
  `HND_ASSERT(a_short_slots, (list_i == ListShort) |-> (active_q[ListSize-1:ShortListSize] == '0))
  for (genvar s = 0; s < ListSize; s++) begin : gen_slot_check
    `HND_ASSERT(a_metric_order, (place && (keep[s] || child[s])) |-> (chosen[s] >= best))
  end

endmodule
