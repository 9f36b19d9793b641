// Gate-level top run: the netlist replays the inputs of an RTL run of a case
//
// Each trace line holds the inputs of one cycle. We apply it at the falling edge,
// sample every output just before the next rising edge and write it to the output
// trace, which the player then hands to the top-level testbench and its checks.
// A control output must never be X, and a data output must not be X while its
// valid or read is up. Other X bits go out as 0. The same outputs must also equal
// those of the RTL run in every cycle, which catches a difference that the
// testbench samples only now and then, such as irq_o between reads.
`timescale 1ns / 10ps
module tb_gate_top;
  import tb_gate_pkg::*;

  `include "tb_gate_ports.svh"

  localparam int HalfPeriod = 5;
  localparam int SampleDelay = 4;

  logic                  clk_i;
  logic                  rst_ni;
  logic                  s_axis_tvalid_i;
  logic                  s_axis_tready_o;
  logic [   StreamW-1:0] s_axis_tdata_i;
  logic [      CceW-1:0] s_axis_tuser_i;
  logic                  s_axis_tlast_i;
  logic                  slot_strobe_i;
  logic                  apb_psel_i;
  logic                  apb_penable_i;
  logic                  apb_pwrite_i;
  logic [  ApbAddrW-1:0] apb_paddr_i;
  logic [  ApbDataW-1:0] apb_pwdata_i;
  logic [ApbDataW/8-1:0] apb_pstrb_i;
  logic [           2:0] apb_pprot_i;
  logic [  ApbDataW-1:0] apb_prdata_o;
  logic                  apb_pready_o;
  logic                  apb_pslverr_o;
  logic                  m_axi_awvalid_o;
  logic                  m_axi_awready_i;
  logic [    AxiIdW-1:0] m_axi_awid_o;
  logic [  AxiAddrW-1:0] m_axi_awaddr_o;
  logic [           7:0] m_axi_awlen_o;
  logic [           2:0] m_axi_awsize_o;
  logic [           1:0] m_axi_awburst_o;
  logic [           3:0] m_axi_awcache_o;
  logic [           2:0] m_axi_awprot_o;
  logic                  m_axi_wvalid_o;
  logic                  m_axi_wready_i;
  logic [  AxiDataW-1:0] m_axi_wdata_o;
  logic [  AxiStrbW-1:0] m_axi_wstrb_o;
  logic                  m_axi_wlast_o;
  logic                  m_axi_bvalid_i;
  logic                  m_axi_bready_o;
  logic [    AxiIdW-1:0] m_axi_bid_i;
  logic [           1:0] m_axi_bresp_i;
  logic                  irq_o;

  hnd_top u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .slot_strobe_i  (slot_strobe_i),
      .apb_psel_i     (apb_psel_i),
      .apb_penable_i  (apb_penable_i),
      .apb_pwrite_i   (apb_pwrite_i),
      .apb_paddr_i    (apb_paddr_i),
      .apb_pwdata_i   (apb_pwdata_i),
      .apb_pstrb_i    (apb_pstrb_i),
      .apb_pprot_i    (apb_pprot_i),
      .apb_prdata_o   (apb_prdata_o),
      .apb_pready_o   (apb_pready_o),
      .apb_pslverr_o  (apb_pslverr_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .irq_o          (irq_o)
  );

  localparam int InW = $bits(`TB_GATE_INPUTS);
  localparam int OutW = $bits(`TB_GATE_OUTPUTS);

  logic [ InW-1:0] in_vec;
  logic [OutW-1:0] out_vec;
  logic [OutW-1:0] out_x;
  logic [     6:0] control;

  assign `TB_GATE_INPUTS = in_vec;
  assign out_vec = `TB_GATE_OUTPUTS;
  assign control = {
    s_axis_tready_o,
    apb_pready_o,
    m_axi_awvalid_o,
    m_axi_wvalid_o,
    m_axi_bready_o,
    irq_o,
    apb_psel_i && apb_penable_i && apb_pslverr_o
  };

  // AWLEN, AWSIZE, AWBURST, AWCACHE and AWPROT
  localparam int AwFieldsW = 8 + 3 + 2 + 4 + 3;

  // Output trace line, in the order of TB_GATE_OUTPUTS
  typedef struct packed {
    logic                tready;
    logic [ApbDataW-1:0] prdata;
    logic                pready;
    logic                pslverr;
    logic                awvalid;
    logic [AxiIdW-1:0]   awid;
    logic [AxiAddrW-1:0] awaddr;
    logic [7:0]          awlen;
    logic [2:0]          awsize;
    logic [1:0]          awburst;
    logic [3:0]          awcache;
    logic [2:0]          awprot;
    logic                wvalid;
    logic [AxiDataW-1:0] wdata;
    logic [AxiStrbW-1:0] wstrb;
    logic                wlast;
    logic                bready;
    logic                irq;
  } outputs_t;

  if ($bits(outputs_t) != OutW) begin : gen_bad_outputs
    $error("tb_gate_top: outputs_t does not match TB_GATE_OUTPUTS");
  end

  logic [AxiIdW+AxiAddrW+AwFieldsW-1:0] write_address;
  logic [      AxiDataW+AxiStrbW+1-1:0] write_data;

  assign write_address = {
    m_axi_awid_o,
    m_axi_awaddr_o,
    m_axi_awlen_o,
    m_axi_awsize_o,
    m_axi_awburst_o,
    m_axi_awcache_o,
    m_axi_awprot_o
  };
  assign write_data = {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o};

  initial begin
    clk_i = 1'b0;
    forever #HalfPeriod clk_i = ~clk_i;
  end

  // X bits of a value, set where the bit is X or Z
  function automatic logic [OutW-1:0] unknown_bits(input logic [OutW-1:0] value);
    for (int i = 0; i < OutW; i++) unknown_bits[i] = (value[i] !== 1'b0) && (value[i] !== 1'b1);
  endfunction

  int errors = 0;

  task automatic check_known(input int cycle, input string what, input logic known);
    if (!known) begin
      $display("FAIL cycle %0d: %s is X", cycle, what);
      errors++;
    end
  endtask

  // Outputs of the netlist against those of the RTL run, data only while valid
  localparam int ReportLimit = 20;
  int mismatches = 0;

  task automatic check_equal(input int cycle, input string what, input logic equal);
    if (!equal) begin
      if (mismatches < ReportLimit) begin
        $display("FAIL cycle %0d: %s differs from the RTL run", cycle, what);
      end
      mismatches++;
      errors++;
    end
  endtask

  task automatic compare_rtl(input int cycle, input outputs_t gate, input outputs_t rtl);
    logic access;
    access = apb_psel_i && apb_penable_i;
    check_equal(cycle, "TREADY", gate.tready === rtl.tready);
    check_equal(cycle, "PREADY", gate.pready === rtl.pready);
    check_equal(cycle, "AWVALID", gate.awvalid === rtl.awvalid);
    check_equal(cycle, "WVALID", gate.wvalid === rtl.wvalid);
    check_equal(cycle, "BREADY", gate.bready === rtl.bready);
    check_equal(cycle, "irq_o", gate.irq === rtl.irq);
    if (access) begin
      check_equal(cycle, "PSLVERR", gate.pslverr === rtl.pslverr);
    end
    if (access && !apb_pwrite_i && rtl.pready) begin
      check_equal(cycle, "PRDATA", gate.prdata === rtl.prdata);
    end
    if (rtl.awvalid) begin
      check_equal(cycle, "the write address",
                  {gate.awid, gate.awaddr, gate.awlen, gate.awsize,
                                                gate.awburst, gate.awcache, gate.awprot} ===
                  {rtl.awid, rtl.awaddr, rtl.awlen, rtl.awsize, rtl.awburst, rtl.awcache,
                   rtl.awprot});
    end
    if (rtl.wvalid) begin
      check_equal(cycle, "the write data",
                  {gate.wdata, gate.wstrb, gate.wlast} === {rtl.wdata, rtl.wstrb, rtl.wlast});
    end
  endtask

  initial begin
    string    in_path;
    string    out_path;
    string    ref_path;
    int       in_fd;
    int       out_fd;
    int       ref_fd;
    int       cycle;
    int       got;
    outputs_t rtl_out;

    if (!$value$plusargs("trace_in=%s", in_path)) in_path = "";
    if (!$value$plusargs("trace_out=%s", out_path)) out_path = "";
    if (!$value$plusargs("trace_ref=%s", ref_path)) ref_path = "";
    if (in_path == "" || out_path == "" || ref_path == "") begin
      $display("FAIL: +trace_in=<file>, +trace_out=<file> and +trace_ref=<file> are needed");
      $finish;
    end
    in_fd  = $fopen(in_path, "r");
    out_fd = $fopen(out_path, "w");
    ref_fd = $fopen(ref_path, "r");
    if (in_fd == 0 || out_fd == 0 || ref_fd == 0) begin
      $display("FAIL: cannot open %s, %s or %s", in_path, out_path, ref_path);
      $finish;
    end

    // Reset from the start, as the bench asserts it before the first edge
    in_vec = '0;
    cycle  = 0;
    forever begin
      @(negedge clk_i);
      got = $fscanf(in_fd, "%h\n", in_vec);
      if (got != 1) break;
      cycle++;
      if ($isunknown(in_vec)) begin
        $display("FAIL cycle %0d: the input trace has X bits", cycle);
        errors++;
      end

      #SampleDelay;
      out_x = unknown_bits(out_vec);
      check_known(cycle, "a control output", !$isunknown(control));
      if (m_axi_awvalid_o === 1'b1) begin
        check_known(cycle, "the write address", !$isunknown(write_address));
      end
      if (m_axi_wvalid_o === 1'b1) begin
        check_known(cycle, "the write data", !$isunknown(write_data));
      end
      if (apb_psel_i && apb_penable_i && !apb_pwrite_i && apb_pready_o === 1'b1) begin
        check_known(cycle, "the read data", !$isunknown(apb_prdata_o));
      end
      $fwrite(out_fd, "%h\n", out_vec & ~out_x);

      if ($fscanf(ref_fd, "%h\n", rtl_out) != 1) begin
        $display("FAIL cycle %0d: the RTL output trace ends early", cycle);
        errors++;
        break;
      end
      compare_rtl(cycle, out_vec, rtl_out);
    end
    $fclose(in_fd);
    $fclose(out_fd);
    $fclose(ref_fd);

    $display("%0d cycles replayed, %0d outputs differ from the RTL run", cycle, mismatches);
    if (cycle == 0) begin
      $display("FAIL: the input trace is empty");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d checks", errors);
    end
    $finish;
  end

endmodule
