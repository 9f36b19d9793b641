// CCE energy flops of the soft-bit store, Width bits of each energy
//
// We keep both halves, 16 rows of 16 CCEs each, and write the energy of a CCE when the
// store has summed its last beat. The decode side reads two rows a cycle from the half that
// is not ingesting, each registered one cycle after its address. hnd_ingest holds two
// 6-bit slices, which keeps each under the size that the layout flow takes as one block.
module hnd_ingest_energy
  import hnd_pkg::*;
#(
    parameter int unsigned Width = EnergyW
) (
    input logic clk_i,

    // Writes into the ingest half
    input logic [      1:0] write_en_i,
    input logic [ CceW-1:0] write_cce_i,
    input logic [Width-1:0] write_data_i,

    // Decode-half row reads
    input  logic                                                     ingest_half_i,
    input  logic [    CcesPerHalf-1:0]                               dec_valid_i,
    input  logic [EnergyReadPorts-1:0][   EnergyRowW-1:0]            energy_row_i,
    output logic [EnergyReadPorts-1:0][EnergyRowCces-1:0][Width-1:0] energy_o
);

  localparam int unsigned NumHalves = 2;

  typedef logic [EnergyRowCces-1:0][Width-1:0] row_t;

  // Energy flops
  row_t [NumHalves-1:0][EnergyRows-1:0] energy_q;

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < NumHalves; h++) begin
      for (int r = 0; r < EnergyRows; r++) begin
        for (int c = 0; c < EnergyRowCces; c++) begin
          if (write_en_i[h] && write_cce_i == CceW'(r * EnergyRowCces + c)) begin
            energy_q[h][r][c] <= write_data_i;
          end
        end
      end
    end
  end

  // Decode-half row reads, registered
  logic                                          dec_half;
  logic [     EnergyRows-1:0][EnergyRowCces-1:0] dec_valid_rows;
  row_t [EnergyReadPorts-1:0]                    energy_rd_q;

  assign dec_half = !ingest_half_i;
  assign dec_valid_rows = dec_valid_i;

  for (genvar p = 0; p < EnergyReadPorts; p++) begin : gen_energy_port
    row_t                     row;
    logic [EnergyRowCces-1:0] row_valid;
    row_t                     row_masked;

    assign row = energy_q[dec_half][energy_row_i[p]];
    assign row_valid = dec_valid_rows[energy_row_i[p]];

    // The energy flops have no reset and a failed CCE is never written, so we gate every
    // entry with its valid bit to keep an X of a gate-level run off the port.
    for (genvar c = 0; c < EnergyRowCces; c++) begin : gen_cce
      assign row_masked[c] = row[c] & {Width{row_valid[c]}};
    end

    always_ff @(posedge clk_i) begin
      energy_rd_q[p] <= row_masked;
    end
  end

  assign energy_o = energy_rd_q;

endmodule
