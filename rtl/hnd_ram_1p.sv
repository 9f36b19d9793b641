// One-port RAM, one read or write a cycle, read data one cycle after the address
//
// Arrays over 4,096 bits map to the ASAP7 fakeram macros when HND_ASAP7_MACROS is
// defined, tiled from fakeram7_2048x39. The macros have no write mask, so neither
// has this wrapper.
module hnd_ram_1p #(
    parameter  int unsigned Depth = 2048,
    parameter  int unsigned Width = 96,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  `include "hnd_assert.svh"

`ifdef HND_ASAP7_MACROS
  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned MacroWidth = 39;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;

  if (Depth != MacroDepth) begin : gen_bad_depth
    $error("hnd_ram_1p: macro mapping covers depth 2048 only");
  end

  logic [Cols*MacroWidth-1:0] wdata_pad;
  logic [Cols*MacroWidth-1:0] rdata_pad;

  assign wdata_pad = {{(Cols * MacroWidth - Width) {1'b0}}, wdata_i};
  assign rdata_o   = rdata_pad[Width-1:0];

  for (genvar col = 0; col < Cols; col++) begin : gen_col
    fakeram7_2048x39 u_macro (
        .clk(clk_i),
        .ce_in(req_i),
        .we_in(we_i),
        .addr_in(addr_i),
        .wd_in(wdata_pad[col*MacroWidth+:MacroWidth]),
        .rd_out(rdata_pad[col*MacroWidth+:MacroWidth])
    );
  end
`else
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end
`endif

  // Assertions, which hold for the macros as well
`ifndef SYNTHESIS
  // Last write, so that a later read of its address can be checked
  logic             last_valid_q;
  logic [AddrW-1:0] last_addr_q;
  logic [Width-1:0] last_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
    end else if (req_i && we_i) begin
      last_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      last_addr_q <= addr_i;
      last_data_q <= wdata_i;
    end
  end
`endif

  `HND_ASSERT(a_write_requested, we_i |-> req_i)
  `HND_ASSERT(a_read_held, !(req_i && !we_i) |=> $stable(rdata_o))
  `HND_ASSERT(
      a_read_last_write,
      (req_i && !we_i && last_valid_q && addr_i == last_addr_q) |=> (rdata_o == last_data_q))

endmodule
