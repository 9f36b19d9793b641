// Sorter proof harness: the NumOut best of 2 x NumOut candidates under the tie rule, and the
// best ShortListSize as survivors of a short sort
module fv_pmsort
  import hnd_pkg::*;
#(
    parameter  int unsigned NumOut  = 4,
    localparam int unsigned NumIn   = 2 * NumOut,
    localparam int unsigned IdxW    = $clog2(NumIn),
    localparam int unsigned Latency = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      flush_i,
    input logic                      valid_i,
    input logic                      short_i,
    input logic [NumIn-1:0]          active_i,
    input logic [NumIn-1:0][PmW-1:0] metric_i
);

  logic                        valid_o;
  logic [NumOut-1:0]           out_active_o;
  logic [NumOut-1:0][IdxW-1:0] out_index_o;
  logic [NumOut-1:0][ PmW-1:0] out_metric_o;
  logic [ NumIn-1:0]           survive_o;

  hnd_pmsort #(
      .NumOut(NumOut)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .valid_i     (valid_i),
      .short_i     (short_i),
      .active_i    (active_i),
      .metric_i    (metric_i),
      .valid_o     (valid_o),
      .out_active_o(out_active_o),
      .out_index_o (out_index_o),
      .out_metric_o(out_metric_o),
      .survive_o   (survive_o)
  );

  // Candidate j goes before candidate i: active first, then metric, then index
  function automatic logic precedes(logic [NumIn-1:0] active, logic [NumIn-1:0][PmW-1:0] metric,
                                    int unsigned j, int unsigned i);
    if (active[j] != active[i]) begin
      return active[j];
    end
    if (active[j] && metric[j] != metric[i]) begin
      return metric[j] < metric[i];
    end
    return j < i;
  endfunction

  // Reference rank of every candidate
  function automatic logic [NumIn-1:0][IdxW:0] ranks(logic [NumIn-1:0] active,
                                                     logic [NumIn-1:0][PmW-1:0] metric);
    logic [NumIn-1:0][IdxW:0] rank;
    for (int unsigned i = 0; i < NumIn; i++) begin
      rank[i] = '0;
      for (int unsigned j = 0; j < NumIn; j++) begin
        if (j != i && precedes(active, metric, j, i)) begin
          rank[i] = rank[i] + 1'b1;
        end
      end
    end
    return rank;
  endfunction

  // Outputs of one sort against the reference
  function automatic logic sort_ok(
      logic short_sort, logic [NumIn-1:0] active, logic [NumIn-1:0][PmW-1:0] metric,
      logic [NumOut-1:0] out_active, logic [NumOut-1:0][IdxW-1:0] out_index,
      logic [NumOut-1:0][PmW-1:0] out_metric, logic [NumIn-1:0] survive);
    logic [NumIn-1:0][IdxW:0] rank;
    logic [   IdxW:0]         keep;
    logic                     ok;
    rank = ranks(active, metric);
    keep = short_sort ? (IdxW + 1)'(ShortListSize) : (IdxW + 1)'(NumOut);
    ok   = 1'b1;
    for (int unsigned r = 0; r < NumOut; r++) begin
      ok = ok && (rank[out_index[r]] == (IdxW + 1)'(r));
      ok = ok && (out_active[r] == active[out_index[r]]);
      ok = ok && (out_metric[r] == metric[out_index[r]]);
    end
    for (int unsigned i = 0; i < NumIn; i++) begin
      ok = ok && (survive[i] == (active[i] && rank[i] < keep));
    end
    return ok;
  endfunction

  // Shadow pipeline of the inputs
  logic [Latency-1:0]                     shadow_valid_q;
  logic [Latency-1:0]                     shadow_short_q;
  logic [Latency-1:0][NumIn-1:0]          shadow_active_q;
  logic [Latency-1:0][NumIn-1:0][PmW-1:0] shadow_metric_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
    end else if (flush_i) begin
      shadow_valid_q <= '0;
    end else begin
      shadow_valid_q <= {shadow_valid_q[Latency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_short_q  <= {shadow_short_q[Latency-2:0], short_i};
    shadow_active_q <= {shadow_active_q[Latency-2:0], active_i};
    shadow_metric_q <= {shadow_metric_q[Latency-2:0], metric_i};
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Exactly three cycles of latency, and the sort of the inputs then
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (valid_o == shadow_valid_q[Latency-1]);
      assert (!valid_o || sort_ok(
          shadow_short_q[Latency-1],
          shadow_active_q[Latency-1],
          shadow_metric_q[Latency-1],
          out_active_o,
          out_index_o,
          out_metric_o,
          survive_o
      ));
    end
  end

  always_ff @(posedge clk_i) begin
    cover (rst_ni && valid_o && out_active_o == '1 && out_metric_o[0] == out_metric_o[NumOut-1]);
  end
`else
  // Simulation: the same properties as concurrent assertions over the port history
  p_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == shadow_valid_q[Latency-1])
  else $error("sorter latency: valid_o %0b", valid_o);

  p_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> sort_ok(
      $past(
          short_i, Latency
      ),
      $past(
          active_i, Latency
      ),
      $past(
          metric_i, Latency
      ),
      out_active_o,
      out_index_o,
      out_metric_o,
      survive_o
  ))
  else $error("sorter output is not the best %0d under the tie rule", NumOut);
`endif

endmodule
