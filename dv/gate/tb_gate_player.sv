// Stand-in for hnd_top that plays back the outputs of a gate-level run
//
// The top-level testbench runs its case against this module, so its own checks judge
// the netlist's outputs. Each rising edge puts out the next line of the output trace,
// and each falling edge compares the bench's inputs with the input trace that the
// netlist was driven with. A difference means that the bench did not run as it did
// in the recorded run, and the replay is void.
module hnd_top
  import hnd_pkg::*;
#(
    parameter int unsigned NumEngines = 1,
    parameter bit FastNodes = DefaultFastNodes,
    parameter bit EarlyTerm = DefaultEarlyTerm
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  s_axis_tvalid_i,
    output logic                  s_axis_tready_o,
    input  logic [   StreamW-1:0] s_axis_tdata_i,
    input  logic [      CceW-1:0] s_axis_tuser_i,
    input  logic                  s_axis_tlast_i,
    input  logic                  slot_strobe_i,
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [    AxiIdW-1:0] m_axi_awid_o,
    output logic [  AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    output logic [  AxiDataW-1:0] m_axi_wdata_o,
    output logic [  AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    input  logic [    AxiIdW-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    output logic                  irq_o
);

  `include "tb_gate_ports.svh"

  localparam int InW = $bits(`TB_GATE_INPUTS);
  localparam int OutW = $bits(`TB_GATE_OUTPUTS);

  logic [ InW-1:0] inputs         [$];
  logic [OutW-1:0] outputs        [$];
  logic [OutW-1:0] out_vec;
  int              rise_count = 0;
  int              fall_count = 0;

  function automatic void load(input string path, input bit is_input);
    int              fd;
    logic [ InW-1:0] in_line;
    logic [OutW-1:0] out_line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "player: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      if (is_input) begin
        if ($fscanf(fd, "%h\n", in_line) == 1) inputs.push_back(in_line);
      end else begin
        if ($fscanf(fd, "%h\n", out_line) == 1) outputs.push_back(out_line);
      end
    end
    $fclose(fd);
  endfunction

  initial begin
    string in_path;
    string out_path;
    if (!$value$plusargs("trace_in=%s", in_path)) $fatal(1, "player: no +trace_in=<file>");
    if (!$value$plusargs("trace_out=%s", out_path)) $fatal(1, "player: no +trace_out=<file>");
    load(in_path, 1'b1);
    load(out_path, 1'b0);
    if (outputs.size() == 0 || outputs.size() != inputs.size()) begin
      $fatal(1, "player: %0d input lines and %0d output lines", inputs.size(), outputs.size());
    end
    $display("player: %0d cycles of gate-level outputs", outputs.size());
    out_vec = outputs[0];
  end

  assign `TB_GATE_OUTPUTS = out_vec;

  // The recorded run may end at the rising edge after its last falling edge, so a
  // rising edge past the trace holds the last line and only a falling edge fails
  always @(posedge clk_i) begin
    if (rise_count < outputs.size()) out_vec <= outputs[rise_count];
    rise_count <= rise_count + 1;
  end

  always @(negedge clk_i) begin
    if (fall_count >= inputs.size()) $fatal(1, "player: the bench ran past the trace");
    if (`TB_GATE_INPUTS !== inputs[fall_count]) begin
      $fatal(1, "player: inputs of cycle %0d differ from the recorded run", fall_count + 1);
    end
    fall_count <= fall_count + 1;
  end

  final begin
    if (fall_count == inputs.size()) begin
      $display("player: all %0d cycles replayed", fall_count);
    end else begin
      $display("player: FAIL, %0d of %0d cycles replayed", fall_count, inputs.size());
    end
  end

endmodule
