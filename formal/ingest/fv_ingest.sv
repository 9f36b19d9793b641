// Soft-bit store proof harness: ownership of the two halves across seal and swap
module fv_ingest
  import hnd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic               s_axis_tvalid_i,
    input logic [StreamW-1:0] s_axis_tdata_i,
    input logic [   CceW-1:0] s_axis_tuser_i,
    input logic               s_axis_tlast_i,

    input logic turn_start_i,
    input logic swap_i,

    input logic                  store_rd_en_i,
    input logic [StoreAddrW-1:0] store_rd_addr_i,

    input logic [EnergyReadPorts-1:0][EnergyRowW-1:0] energy_row_i
);

  localparam int unsigned NumHalves = 2;

  logic                              s_axis_tready_o;
  logic        [        StreamW-1:0] store_rd_data_o;
  logic        [    CcesPerHalf-1:0] dec_valid_o;
  logic                              ingest_half_o;
  logic                              framing_err_o;
  energy_row_t [EnergyReadPorts-1:0] energy_o;
  logic                              energy_pending_o;

  hnd_ingest u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axis_tvalid_i (s_axis_tvalid_i),
      .s_axis_tready_o (s_axis_tready_o),
      .s_axis_tdata_i  (s_axis_tdata_i),
      .s_axis_tuser_i  (s_axis_tuser_i),
      .s_axis_tlast_i  (s_axis_tlast_i),
      .turn_start_i    (turn_start_i),
      .swap_i          (swap_i),
      .store_rd_en_i   (store_rd_en_i),
      .store_rd_addr_i (store_rd_addr_i),
      .store_rd_data_o (store_rd_data_o),
      .dec_valid_o     (dec_valid_o),
      .energy_row_i    (energy_row_i),
      .energy_o        (energy_o),
      .energy_pending_o(energy_pending_o),
      .ingest_half_o   (ingest_half_o),
      .framing_err_o   (framing_err_o)
  );

  // Store requests, taken at the RAM wrappers
  logic [NumHalves-1:0]                 ram_req;
  logic [NumHalves-1:0]                 ram_we;
  logic [NumHalves-1:0][StoreAddrW-1:0] ram_addr;
  logic [NumHalves-1:0]                 energy_we;

  assign ram_req   = u_dut.u_store.ram_req;
  assign ram_we    = u_dut.u_store.ram_we;
  assign ram_addr  = u_dut.u_store.ram_addr;
  assign energy_we = u_dut.energy_we;

  // Ownership as the turn handshake defines it
  logic half_q;
  logic sealed_q;
  logic open_before_q;
  logic half_before_q;
  logic swapped_q;
  logic read_q;
  logic read_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q        <= 1'b0;
      sealed_q      <= 1'b0;
      open_before_q <= 1'b0;
      half_before_q <= 1'b0;
      swapped_q     <= 1'b0;
      read_q        <= 1'b0;
      read_half_q   <= 1'b0;
    end else begin
      if (turn_start_i) begin
        sealed_q <= 1'b1;
      end else if (swap_i) begin
        sealed_q <= 1'b0;
        half_q   <= !half_q;
      end
      open_before_q <= !sealed_q;
      half_before_q <= half_q;
      swapped_q     <= swap_i;
      read_q        <= store_rd_en_i;
      read_half_q   <= !half_q;
    end
  end

  // A write lands in the ingest half of the cycle before, which was still open then
  function automatic logic write_ok(int unsigned h);
    return !ram_we[h] || (open_before_q && half_before_q == 1'(h) && half_q == 1'(h));
  endfunction

  // An energy write lands in the half that the ingest owns, with the swap still to come
  function automatic logic energy_ok(int unsigned h);
    return !energy_we[h] || (half_q == 1'(h) && energy_pending_o);
  endfunction

  // Only a read of the decode half, at the requested word
  function automatic logic read_ok(int unsigned h);
    return !(ram_req[h] && !ram_we[h]) || (half_q != 1'(h) && store_rd_en_i
        && ram_addr[h] == store_rd_addr_i);
  endfunction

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

  // Turn handshake from the scheduler
  always_comb begin
    if (rst_ni) begin
      assume (!turn_start_i || !sealed_q);
      assume (!swap_i || (sealed_q && !turn_start_i && !energy_pending_o));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned h = 0; h < NumHalves; h++) begin
        assert (write_ok(h));
        assert (read_ok(h));
        assert (energy_ok(h));
      end
      assert (!store_rd_en_i || (ram_req[!half_q] && !ram_we[!half_q]));
      assert (!read_q || u_dut.u_store.rd_half_q == read_half_q);
      assert (!swapped_q || u_dut.u_store.ing_valid_q == '0);
      assert (ingest_half_o == half_q);
    end
  end

  always_ff @(posedge clk_i) begin
    cover (rst_ni && swapped_q && dec_valid_o != '0);
    cover (rst_ni && sealed_q && ram_we != '0);
    cover (rst_ni && sealed_q && energy_we != '0);
  end
`else
  // Simulation: the same properties as concurrent assertions
  for (genvar h = 0; h < NumHalves; h++) begin : gen_half
    p_write_ingest_half :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_ok(h))
    else $error("store half %0d written outside its ingest time", h);

    p_energy_ingest_half :
    assert property (@(posedge clk_i) disable iff (!rst_ni) energy_ok(h))
    else $error("energy of half %0d written outside its ingest time", h);

    p_read_decode_half :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_ok(h))
    else $error("store half %0d read while it is the ingest half", h);
  end

  p_read_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_rd_en_i |-> ram_req[!half_q] && !ram_we[!half_q])
  else $error("decode read not served by the decode half");

  p_read_data_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_rd_en_i |=> u_dut.u_store.rd_half_q == $past(
      !half_q
  ))
  else $error("read data taken from the wrong half");

  p_released_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      swap_i |=> u_dut.u_store.ing_valid_q == '0)
  else $error("released half has valid CCEs after the swap");

  p_half_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ingest_half_o == half_q)
  else $error("ingest half index out of step with the turns");
`endif

endmodule
