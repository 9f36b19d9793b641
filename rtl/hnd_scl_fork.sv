// Reliability order and fork costs of every slot in a Rate-1 or SPC node
//
// Once the ranks are out, every slot loads its order and the costs of its first fork.
// The fork count then steps through the order at each placement, where a new slot takes
// its parent's order, and the costs of the next fork are prepared a cycle ahead for
// both children of every slot, so the new slots have them on placement. The slots'
// decisions are kept in hnd_scl_beta, which reads the fork position of each slot here.
module hnd_scl_fork
  import hnd_pkg::*;
#(
    localparam int unsigned StageW = $clog2(NMaxLog + 2),
    localparam int unsigned CostW  = $clog2(NMax / 2 * LlrMax + 1),
    localparam int unsigned PosW   = $clog2(FastNodeMax),
    localparam int unsigned MagW   = LlrW - 1,
    localparam int unsigned ForkW  = $clog2(ListSize + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic begin_i,

    // Node, its order and the slots' decisions
    input list_e                                       list_i,
    input logic                                        load_i,
    input logic        [  StageW-1:0]                  stage_i,
    input node_class_e                                 class_i,
    input fast_entry_t [ListSize-1:0][   ListSize-1:0] order_i,
    input logic        [ListSize-1:0]                  parity_i,
    input logic        [ListSize-1:0][FastNodeMax-1:0] beta_i,

    // List placement
    input logic                           place_now_i,
    input logic [ListSize-1:0][SlotW-1:0] place_now_src_i,
    input logic [ListSize-1:0]            place_now_bit_i,
    input logic                           place_i,
    input logic [ListSize-1:0][SlotW-1:0] place_src_i,

    // Position of the next fork and of the least reliable entry, per slot
    output logic [ListSize-1:0][PosW-1:0] fork_pos_o,
    output logic [ListSize-1:0][PosW-1:0] first_pos_o,

    output logic [   ForkW-1:0]                            forks_o,
    output logic [ListSize-1:0][CostW-1:0]                 cost0_o,
    output logic [ListSize-1:0][CostW-1:0]                 cost1_o,
    output logic [ListSize-1:0][      1:0][1:0][CostW-1:0] next_cost_o
);

  `include "hnd_assert.svh"

  logic sorted_node;

  assign sorted_node = (class_i == ClsRate1) || (class_i == ClsSpc);

  // Order and costs of every slot
  fast_entry_t [ListSize-1:0][ListSize-1:0] ord_q;
  logic        [   ForkW-1:0]               fork_q;
  logic        [   ForkW-1:0]               fork_end;
  logic        [ListSize-1:0][   CostW-1:0] cost0_q;
  logic        [ListSize-1:0][   CostW-1:0] cost1_q;

  // Fork end: min(L - 1, size) for Rate-1 and min(L, size) for SPC, whose first entry
  // takes the parity. An SPC node has at least four bits, so a short pass needs no size.
  always_comb begin
    if (list_i == ListShort) begin
      fork_end = (class_i == ClsRate1) ? ForkW'(ShortListSize - 1) : ForkW'(ShortListSize);
    end else if (class_i == ClsRate1) begin
      fork_end = (stage_i >= StageW'(3)) ? ForkW'(ListSize - 1) : ForkW'(1 << stage_i);
    end else begin
      fork_end = (stage_i >= StageW'(3)) ? ForkW'(ListSize) : ForkW'(1 << stage_i);
    end
  end

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      fork_pos_o[s]  = ord_q[s][fork_q[SlotW-1:0]].pos;
      first_pos_o[s] = ord_q[s][0].pos;
    end
  end

  // Costs of deciding the entry e: the bit that keeps beta costs nothing
  function automatic logic [1:0][CostW-1:0] fork_cost(logic spc, logic [MagW-1:0] mag, logic hard,
                                                      logic [MagW-1:0] first_mag, logic keep,
                                                      logic at_hard);
    logic [1:0][CostW-1:0] cost;
    logic [CostW-1:0] flip;
    if (!spc) begin
      cost[0] = hard ? CostW'(mag) : '0;
      cost[1] = hard ? '0 : CostW'(mag);
    end else begin
      flip = at_hard ? CostW'(mag) + CostW'(first_mag) : CostW'(mag) - CostW'(first_mag);
      cost[0] = keep ? flip : '0;
      cost[1] = keep ? '0 : flip;
    end
    return cost;
  endfunction

  // Next-fork costs of the child of every candidate
  logic [ListSize-1:0][1:0][1:0][CostW-1:0] next_cost;

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      fast_entry_t nxt;
      logic        flip;
      nxt = ord_q[s][SlotW'(fork_q+ForkW'(1))];
      for (int b = 0; b < 2; b++) begin
        flip = (1'(b) != beta_i[s][fork_pos_o[s]]);
        next_cost[s][b] = fork_cost(
          class_i == ClsSpc,
          nxt.mag,
          nxt.hard,
          ord_q[s][0].mag,
          beta_i[s][nxt.pos],
          (beta_i[s][ord_q[s][0].pos] ^ flip) == ord_q[s][0].hard
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fork_q <= '0;
    end else if (clear_i || begin_i) begin
      fork_q <= '0;
    end else if (load_i) begin
      fork_q <= (class_i == ClsSpc) ? ForkW'(1) : ForkW'(0);
    end else if (place_i && sorted_node) begin
      fork_q <= fork_q + ForkW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      // Costs of the first fork, with the SPC parity paid on the least reliable entry
      for (int s = 0; s < ListSize; s++) begin
        logic odd;
        logic [1:0][CostW-1:0] cost;
        odd = parity_i[s];
        ord_q[s] <= order_i[s];
        if (class_i == ClsSpc) begin
          cost = fork_cost(1'b1, order_i[s][1].mag, order_i[s][1].hard, order_i[s][0].mag,
                           order_i[s][1].hard, !odd);
          cost0_q[s] <= cost[0] + (odd ? CostW'(order_i[s][0].mag) : '0);
          cost1_q[s] <= cost[1] + (odd ? CostW'(order_i[s][0].mag) : '0);
        end else begin
          cost = fork_cost(1'b0, order_i[s][0].mag, order_i[s][0].hard, '0, 1'b0, 1'b0);
          cost0_q[s] <= cost[0];
          cost1_q[s] <= cost[1];
        end
      end
    end else begin
      if (place_now_i && sorted_node) begin
        for (int f = 0; f < ListSize; f++) begin
          cost0_q[f] <= next_cost[place_now_src_i[f]][place_now_bit_i[f]][0];
          cost1_q[f] <= next_cost[place_now_src_i[f]][place_now_bit_i[f]][1];
        end
      end
      if (place_i && sorted_node) begin
        for (int f = 0; f < ListSize; f++) begin
          ord_q[f] <= ord_q[place_src_i[f]];
        end
      end
    end
  end

  assign next_cost_o = next_cost;
  assign cost0_o     = cost0_q;
  assign cost1_o     = cost1_q;
  assign forks_o     = fork_end - ForkW'(class_i == ClsSpc);

  `HND_ASSERT(a_fork_range, (place_i && sorted_node) |-> (fork_q < fork_end))
  `HND_ASSERT_KNOWN(a_place_known, {clear_i, begin_i, load_i, place_i, place_now_i})
  `HND_ASSERT(a_short_spc_size,
              (load_i && list_i == ListShort && class_i == ClsSpc) |-> (stage_i >= StageW'(2)))

endmodule
