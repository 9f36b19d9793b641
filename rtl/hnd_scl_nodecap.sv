// LLR capture and penalty sums of one path slot's fast node
//
// The node datapath has one of these per path slot and runs their set-up and banks. A
// node's first four PE words land in alpha_q, or at the root the two channel operand
// words. Every captured word is also added, a cycle later, to the two penalty sums of
// the bank that the node datapath names, and the other bank is cleared for a new node.
// The slots of a list of 2 are built with CapLanes = 32 and take the four PE words of a
// shared write at once.
module hnd_scl_nodecap
  import hnd_pkg::*;
#(
    parameter int unsigned CapLanes = ListSize,
    localparam int unsigned PeLanes = ListSize,
    localparam int unsigned WordW = $clog2(NMax / (2 * PeLanes)),
    localparam int unsigned CostW = $clog2(NMax / 2 * LlrMax + 1),
    localparam int unsigned MagW = LlrW - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // PE word of this slot, or the four words of a shared write in lanes 0 to 31
    input logic                          take_i,
    input logic                          write_i,
    input logic                          root_i,
    input logic                          share_i,
    input logic [   WordW-1:0]           word_i,
    input logic [CapLanes-1:0][LlrW-1:0] llr_i,
    input logic [ PeLanes-1:0][LlrW-1:0] a_i,
    input logic [ PeLanes-1:0][LlrW-1:0] b_i,

    // Penalty sums
    input logic                add_i,
    input logic                add_bank_i,
    input logic [CapLanes-1:0] add_lanes_i,
    input logic                clear_i,
    input logic                clear_bank_i,

    input  logic [FastNodeMax-1:0]            valid_i,
    output logic [FastNodeMax-1:0][ LlrW-1:0] alpha_o,
    output logic [FastNodeMax-1:0]            hard_o,
    output logic [            1:0][CostW-1:0] sum0_o,
    output logic [            1:0][CostW-1:0] sum1_o
);

  `include "hnd_assert.svh"

  localparam int unsigned MaxWords = FastNodeMax / PeLanes;

  function automatic logic [MagW-1:0] magnitude(logic [LlrW-1:0] llr);
    return llr[LlrW-1] ? MagW'(-llr) : llr[MagW-1:0];
  endfunction

  if ((CapLanes & (CapLanes - 1)) != 0) begin : gen_bad_lanes
    $error("hnd_scl_nodecap: the capture lanes must be a power of two");
  end

  // Pairwise adder tree, so that 32 lanes add in five levels rather than a chain of 32
  function automatic logic [CostW-1:0] tree_sum(logic [CapLanes-1:0][CostW-1:0] term);
    for (int width = CapLanes; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        term[i] = term[2*i] + term[2*i+1];
      end
    end
    return term[0];
  endfunction

  // Capture
  logic                             share;
  logic [   CapLanes-1:0][LlrW-1:0] llr_q;
  logic [FastNodeMax-1:0][LlrW-1:0] alpha_q;

  assign share = (CapLanes > PeLanes) && share_i;

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      llr_q <= llr_i;
    end
    if (write_i && share) begin
      if (word_i == '0) begin
        for (int l = 0; l < CapLanes && l < FastNodeMax; l++) begin
          alpha_q[l] <= llr_i[l];
        end
      end
    end else if (write_i) begin
      for (int j = 0; j < PeLanes; j++) begin
        if (root_i) begin
          alpha_q[PeLanes*32'(word_i)+j] <= a_i[j];
          alpha_q[FastNodeMax/2+PeLanes*32'(word_i)+j] <= b_i[j];
        end else if (32'(word_i) < MaxWords) begin
          alpha_q[PeLanes*32'(word_i)+j] <= llr_i[j];
        end
      end
    end
  end

  // Penalty sums
  logic [CapLanes-1:0][CostW-1:0] term0;
  logic [CapLanes-1:0][CostW-1:0] term1;
  logic [         1:0][CostW-1:0] sum0_q;
  logic [         1:0][CostW-1:0] sum1_q;

  always_comb begin
    for (int j = 0; j < CapLanes; j++) begin
      term0[j] = (add_lanes_i[j] && llr_q[j][LlrW-1]) ? CostW'(magnitude(llr_q[j])) : '0;
      term1[j] = (add_lanes_i[j] && !llr_q[j][LlrW-1]) ? CostW'(magnitude(llr_q[j])) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (add_i) begin
      sum0_q[add_bank_i] <= sum0_q[add_bank_i] + tree_sum(term0);
      sum1_q[add_bank_i] <= sum1_q[add_bank_i] + tree_sum(term1);
    end
    if (clear_i) begin
      sum0_q[clear_bank_i] <= '0;
      sum1_q[clear_bank_i] <= '0;
    end
  end

  // Hard decisions
  always_comb begin
    for (int i = 0; i < FastNodeMax; i++) begin
      hard_o[i] = valid_i[i] && alpha_q[i][LlrW-1];
    end
  end

  assign alpha_o = alpha_q;
  assign sum0_o  = sum0_q;
  assign sum1_o  = sum1_q;

  `HND_ASSERT_KNOWN(a_control_known, {take_i, write_i, add_i, clear_i})
  `HND_ASSERT(a_share_not_root, (write_i && share) |-> !root_i)

endmodule
