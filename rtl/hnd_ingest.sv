// CCE soft-bit store with two ping-pong halves
//
// The stream is written into the ingest half at {TUSER, beat}, and each CCE gets a valid
// bit and an energy (the sum of its soft-bit magnitudes). A turn start seals the ingest
// half, and the swap, which waits for the last energy write, hands it to the decode side.
// The framing, the RAMs and the energy sums are in hnd_ingest_store, and the energy flops
// with their row reads in two bit slices of hnd_ingest_energy.
module hnd_ingest
  import hnd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Soft-bit stream
    input  logic               s_axis_tvalid_i,
    output logic               s_axis_tready_o,
    input  logic [StreamW-1:0] s_axis_tdata_i,
    input  logic [   CceW-1:0] s_axis_tuser_i,
    input  logic               s_axis_tlast_i,

    // Slot turn
    input logic turn_start_i,
    input logic swap_i,

    // Decode-half read port
    input  logic                   store_rd_en_i,
    input  logic [ StoreAddrW-1:0] store_rd_addr_i,
    output logic [    StreamW-1:0] store_rd_data_o,
    output logic [CcesPerHalf-1:0] dec_valid_o,

    // Decode-half energy rows
    input  logic        [EnergyReadPorts-1:0][EnergyRowW-1:0] energy_row_i,
    output energy_row_t [EnergyReadPorts-1:0]                 energy_o,
    output logic                                              energy_pending_o,

    output logic ingest_half_o,
    output logic framing_err_o
);

  localparam int unsigned EnergySlices = 2;
  localparam int unsigned SliceW = EnergyW / EnergySlices;

  if (EnergySlices * SliceW != EnergyW) begin : gen_width_error
    $error("EnergyW must be a whole number of slices");
  end

  logic [        1:0] energy_we;
  logic [   CceW-1:0] energy_cce;
  logic [EnergyW-1:0] energy_sum;

  hnd_ingest_store u_store (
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
      .energy_we_o     (energy_we),
      .energy_cce_o    (energy_cce),
      .energy_sum_o    (energy_sum),
      .energy_pending_o(energy_pending_o),
      .ingest_half_o   (ingest_half_o),
      .framing_err_o   (framing_err_o)
  );

  // Energy flops, sliced by bit
  for (genvar s = 0; s < EnergySlices; s++) begin : gen_energy_slice
    logic [EnergyReadPorts-1:0][EnergyRowCces-1:0][SliceW-1:0] slice_energy;

    hnd_ingest_energy #(
        .Width(SliceW)
    ) u_energy (
        .clk_i        (clk_i),
        .write_en_i   (energy_we),
        .write_cce_i  (energy_cce),
        .write_data_i (energy_sum[s*SliceW+:SliceW]),
        .ingest_half_i(ingest_half_o),
        .dec_valid_i  (dec_valid_o),
        .energy_row_i (energy_row_i),
        .energy_o     (slice_energy)
    );

    for (genvar p = 0; p < EnergyReadPorts; p++) begin : gen_port
      for (genvar c = 0; c < EnergyRowCces; c++) begin : gen_cce
        assign energy_o[p][c][s*SliceW+:SliceW] = slice_energy[p][c];
      end
    end
  end

endmodule
