// Decisions of every slot in a Rate-1 or SPC node
//
// Every slot loads the hard decisions of its path, and an SPC node with odd parity
// flips the least reliable one. At each placement a new slot takes its parent's
// decisions and sets the forked bit, at the fork position that hnd_scl_fork gives for
// the parent (an SPC fork that changes a bit also flips the least reliable one). The
// decisions go out with a placement in its own cycle already applied.
module hnd_scl_beta
  import hnd_pkg::*;
#(
    localparam int unsigned StageW = $clog2(NMaxLog + 2),
    localparam int unsigned PosW   = $clog2(FastNodeMax)
) (
    input logic clk_i,
    input logic rst_ni,

    // Node, the hard decisions and the ranks in their two steps
    input logic                                           step_i,
    input logic                                           load_i,
    input logic        [     StageW-1:0]                  stage_i,
    input node_class_e                                    class_i,
    input logic        [FastNodeMax-1:0]                  valid_i,
    input logic        [   ListSize-1:0][FastNodeMax-1:0] hard_i,
    input logic        [   ListSize-1:0][       PosW-1:0] lead_pos_i,

    // Fork position and least reliable position of every slot
    input logic [ListSize-1:0][PosW-1:0] fork_pos_i,
    input logic [ListSize-1:0][PosW-1:0] first_pos_i,

    // List placement
    input logic                           place_now_i,
    input logic [ListSize-1:0][SlotW-1:0] place_now_src_i,
    input logic [ListSize-1:0]            place_now_bit_i,
    input logic                           place_i,
    input logic [ListSize-1:0][SlotW-1:0] place_src_i,
    input logic [ListSize-1:0]            place_bit_i,

    output logic [ListSize-1:0]                  parity_o,
    output logic [ListSize-1:0][FastNodeMax-1:0] slot_beta_o,

    // Decided node: codeword repeated to 32 bits, and the information bits in u order
    output logic [ListSize-1:0][FastNodeMax-1:0] beta_o,
    output logic [ListSize-1:0][FastNodeMax-1:0] info_o
);

  `include "hnd_assert.svh"

  logic sorted_node;

  assign sorted_node = (class_i == ClsRate1) || (class_i == ClsSpc);

  // Parity of the hard decisions
  // We take the parity with the first ranking step, which keeps the 32-input parity tree
  // off the path from the second step into the decisions. The node's LLRs and size hold
  // until the decisions are loaded, so the value is the same.
  logic [ListSize-1:0] parity_d;
  logic [ListSize-1:0] parity_q;

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      parity_d[s] = ^hard_i[s];
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      parity_q <= parity_d;
    end
  end

  // Decisions of every slot
  logic [ListSize-1:0][FastNodeMax-1:0] beta_q;
  logic [ListSize-1:0][FastNodeMax-1:0] beta_perm;
  logic [ListSize-1:0][FastNodeMax-1:0] beta_view;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      // Initial state: hard decisions, SPC parity on the least reliable position
      for (int s = 0; s < ListSize; s++) begin
        for (int i = 0; i < FastNodeMax; i++) begin
          beta_q[s][i] <= hard_i[s][i] ^
              ((class_i == ClsSpc) && parity_q[s] && (lead_pos_i[s] == PosW'(i)));
        end
      end
    end else if (place_i && sorted_node) begin
      for (int f = 0; f < ListSize; f++) begin
        beta_q[f] <= beta_perm[f];
      end
    end
  end

  // Decisions after a placement: the new slot takes its parent's and sets the forked bit
  function automatic logic [FastNodeMax-1:0] placed_beta(logic [SlotW-1:0] src, logic bit_value);
    logic [PosW-1:0] cur;
    logic [FastNodeMax-1:0] beta;
    cur  = fork_pos_i[src];
    beta = beta_q[src];
    if ((class_i == ClsSpc) && (beta[cur] != bit_value)) begin
      beta[first_pos_i[src]] = !beta[first_pos_i[src]];
    end
    beta[cur] = bit_value;
    return beta;
  endfunction

  always_comb begin
    for (int f = 0; f < ListSize; f++) begin
      beta_perm[f] = placed_beta(place_src_i[f], place_bit_i[f]);
      beta_view[f] = beta_q[f];
      if (place_now_i && sorted_node) begin
        beta_view[f] = placed_beta(place_now_src_i[f], place_now_bit_i[f]);
      end
    end
  end

  // Outputs, already including a placement in its own cycle, so the last fork of a
  // node hands over its decisions at once
  logic [ListSize-1:0][FastNodeMax-1:0] u;

  always_comb begin
    for (int s = 0; s < ListSize; s++) begin
      u[s] = beta_view[s] & valid_i;
      for (int h = 1; h < FastNodeMax; h = h * 2) begin
        if ((1 << stage_i) > h) begin
          for (int i = 0; i < FastNodeMax; i++) begin
            if ((i & h) == 0) begin
              u[s][i] = u[s][i] ^ u[s][i+h];
            end
          end
        end
      end
      info_o[s] = (class_i == ClsSpc) ? (u[s] >> 1) : u[s];
      for (int i = 0; i < FastNodeMax; i++) begin
        beta_o[s][i] = beta_view[s][i&((1<<stage_i)-1)];
      end
    end
  end

  assign parity_o    = parity_q;
  assign slot_beta_o = beta_q;

  `HND_ASSERT(a_parity_held, load_i |-> (parity_q == parity_d))
  `HND_ASSERT_KNOWN(a_place_known, {step_i, load_i, place_i, place_now_i})

endmodule
