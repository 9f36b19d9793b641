// f/g processing elements, PeLanes per path slot
module hnd_scl_pe
  import hnd_pkg::*;
#(
    localparam int unsigned PeLanes = ListSize
) (
    input logic                                       g_i,
    input logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] a_i,
    input logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] b_i,
    input logic [ListSize-1:0][PeLanes-1:0]           beta_i,

    output logic [ListSize-1:0][PeLanes-1:0][LlrW-1:0] llr_o
);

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

endmodule
