// f/g processing elements, PeLanes per path slot
module hnd_scl_pe
  import hnd_pkg::*;
#(
    localparam int unsigned PeLanes = ListSize
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                       g_i,
    input logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] a_i,
    input logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] b_i,
    input logic [ListSize-1:0][PeLanes-1:0]           beta_i,

    output logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] llr_o
);

  `include "hnd_assert.svh"

  localparam int unsigned SumW = LlrW + 1;
  localparam logic signed [SumW-1:0] SumMax = SumW'(LlrMax);
  localparam logic signed [SumW-1:0] SumMin = -SumW'(LlrMax);

  function automatic logic [LlrW-1:0] f_node(logic [LlrW-1:0] a, logic [LlrW-1:0] b);
    logic [LlrW-1:0] mag_a;
    logic [LlrW-1:0] mag_b;
    logic [LlrW-1:0] mag;
    mag_a = a[LlrW-1] ? -a : a;
    mag_b = b[LlrW-1] ? -b : b;
    mag   = (mag_a < mag_b) ? mag_a : mag_b;
    return (a[LlrW-1] ^ b[LlrW-1]) ? -mag : mag;
  endfunction

  function automatic logic [LlrW-1:0] g_node(logic [LlrW-1:0] a, logic [LlrW-1:0] b, logic u);
    logic signed [SumW-1:0] sum;
    logic [LlrW-1:0] result;
    sum = u ? $signed({b[LlrW-1], b}) - $signed({a[LlrW-1], a}) :
        $signed({b[LlrW-1], b}) + $signed({a[LlrW-1], a});
    if (sum > SumMax) begin
      result = LlrW'(LlrMax);
    end else if (sum < SumMin) begin
      result = LlrW'(-LlrMax);
    end else begin
      result = sum[LlrW-1:0];
    end
    return result;
  endfunction

  always_comb begin
    for (int p = 0; p < ListSize; p++) begin
      for (int j = 0; j < PeLanes; j++) begin
        llr_o[p][j] = g_i ? g_node(a_i[p][j], b_i[p][j], beta_i[p][j]) :
            f_node(a_i[p][j], b_i[p][j]);
      end
    end
  end

  // Assertions
  localparam logic [LlrW-1:0] LlrOut = {1'b1, {(LlrW - 1) {1'b0}}};

  function automatic logic [LlrW-1:0] magnitude(logic [LlrW-1:0] llr);
    return llr[LlrW-1] ? -llr : llr;
  endfunction

  // The operand registers have no reset and hold any value until their first read, so the
  // checks start from in-range operands
  logic [ListSize-1:0][PeLanes-1:0] operand_out;
  logic [ListSize-1:0][PeLanes-1:0] result_out;
  logic [ListSize-1:0][PeLanes-1:0] f_loose;

  always_comb begin
    for (int p = 0; p < ListSize; p++) begin
      for (int j = 0; j < PeLanes; j++) begin
        operand_out[p][j] = a_i[p][j] == LlrOut || b_i[p][j] == LlrOut;
        result_out[p][j] = llr_o[p][j] == LlrOut;
        f_loose[p][j] = magnitude(llr_o[p][j]) > magnitude(a_i[p][j]) ||
            magnitude(llr_o[p][j]) > magnitude(b_i[p][j]) ||
            (llr_o[p][j] != '0 && llr_o[p][j][LlrW-1] != (a_i[p][j][LlrW-1] ^ b_i[p][j][LlrW-1]));
      end
    end
  end

  `HND_ASSERT(a_llr_range, (operand_out == '0) |-> (result_out == '0))
  `HND_ASSERT(a_f_bounded, (!g_i && operand_out == '0) |-> (f_loose == '0))

endmodule
