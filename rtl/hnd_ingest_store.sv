// Stream framing and soft-bit RAMs of the CCE store
//
// The stream is written into the ingest half at {TUSER, beat}, one registered write a
// cycle, and each CCE gets a valid bit and an energy (the sum of its soft-bit magnitudes),
// which is handed to the energy flops beside us. A turn start seals the ingest half, and
// the swap, which waits for the last energy write, hands it to the decode side, which reads
// soft bits through the RAM port. Framing errors and a CCE cut by the seal leave the CCE
// invalid, with no energy written.
module hnd_ingest_store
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

    // Energy writes
    output logic [        1:0] energy_we_o,
    output logic [   CceW-1:0] energy_cce_o,
    output logic [EnergyW-1:0] energy_sum_o,
    output logic               energy_pending_o,

    output logic ingest_half_o,
    output logic framing_err_o
);

  `include "hnd_assert.svh"

  localparam logic [BeatW-1:0] LastBeat = BeatW'(CceBeats - 1);
  localparam int unsigned NumHalves = 2;
  localparam int unsigned MagW = LlrInW - 1;
  localparam int unsigned BeatSumW = MagW + $clog2(Lanes);
  localparam int unsigned LastBeatLanes = CceLlrs - (CceBeats - 1) * Lanes;

  // Registered write into the ingest half
  typedef struct packed {
    logic                  en;
    logic                  half;
    logic [StoreAddrW-1:0] addr;
    logic [StreamW-1:0]    data;
    logic                  clear_valid;
    logic                  set_valid;
  } store_wr_t;

  // Packet and turn state
  logic                        ready_q;
  logic                        ready_d;
  logic                        sealed_q;
  logic                        sealed_d;
  logic                        half_q;
  logic                        half_d;
  logic      [      BeatW-1:0] beat_q;
  logic      [      BeatW-1:0] beat_d;
  logic      [       CceW-1:0] cce_q;
  logic      [       CceW-1:0] cce_d;
  logic                        drop_q;
  logic                        drop_d;
  logic                        err_q;
  logic                        err_d;
  store_wr_t                   wr_q;
  store_wr_t                   wr_d;
  logic                        rd_half_q;

  logic      [CcesPerHalf-1:0] ing_valid_q;
  logic      [CcesPerHalf-1:0] ing_valid_d;
  logic      [CcesPerHalf-1:0] ing_valid_upd;
  logic      [CcesPerHalf-1:0] dec_valid_q;
  logic      [CcesPerHalf-1:0] dec_valid_d;

  logic                        beat_xfer;
  logic                        tuser_change;

  assign beat_xfer = s_axis_tvalid_i && s_axis_tready_o;
  assign tuser_change = (beat_q != '0) && (s_axis_tuser_i != cce_q);

  // Framing
  always_comb begin
    beat_d = beat_q;
    cce_d = cce_q;
    drop_d = drop_q;
    err_d = 1'b0;
    wr_d = '0;
    wr_d.half = half_q;
    wr_d.addr = {s_axis_tuser_i, beat_q};
    wr_d.data = s_axis_tdata_i;

    if (beat_xfer) begin
      if (drop_q) begin
        drop_d = !s_axis_tlast_i;
      end else if (tuser_change) begin
        err_d  = 1'b1;
        drop_d = !s_axis_tlast_i;
        beat_d = '0;
      end else begin
        wr_d.en = 1'b1;
        wr_d.clear_valid = (beat_q == '0);
        cce_d = s_axis_tuser_i;
        if (s_axis_tlast_i) begin
          wr_d.set_valid = (beat_q == LastBeat);
          err_d = (beat_q != LastBeat);
          beat_d = '0;
        end else if (beat_q == LastBeat) begin
          err_d  = 1'b1;
          drop_d = 1'b1;
          beat_d = '0;
        end else begin
          beat_d = beat_q + 1'b1;
        end
      end
    end

    // A good packet still open at the seal loses the rest of its beats. A packet
    // already dropping has been counted, and so has one that just ended in error.
    if (turn_start_i && (beat_d != '0)) begin
      err_d  = 1'b1;
      drop_d = 1'b1;
      beat_d = '0;
    end
  end

  // Seal and swap
  always_comb begin
    sealed_d = sealed_q;
    half_d   = half_q;
    if (turn_start_i) begin
      sealed_d = 1'b1;
    end else if (swap_i) begin
      sealed_d = 1'b0;
      half_d   = !half_q;
    end
    ready_d = !sealed_d;
  end

  // Valid maps, kept by role so that dec_valid_o comes straight from flops
  always_comb begin
    ing_valid_upd = ing_valid_q;
    if (wr_q.en && wr_q.clear_valid) begin
      ing_valid_upd[wr_q.addr[StoreAddrW-1:BeatW]] = 1'b0;
    end
    if (wr_q.en && wr_q.set_valid) begin
      ing_valid_upd[wr_q.addr[StoreAddrW-1:BeatW]] = 1'b1;
    end

    if (swap_i) begin
      ing_valid_d = '0;
      dec_valid_d = ing_valid_upd;
    end else begin
      ing_valid_d = ing_valid_upd;
      dec_valid_d = dec_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      sealed_q <= 1'b0;
      half_q <= 1'b0;
      beat_q <= '0;
      cce_q <= '0;
      drop_q <= 1'b0;
      err_q <= 1'b0;
      wr_q <= '0;
      rd_half_q <= 1'b1;
      ing_valid_q <= '0;
      dec_valid_q <= '0;
    end else begin
      ready_q <= ready_d;
      sealed_q <= sealed_d;
      half_q <= half_d;
      beat_q <= beat_d;
      cce_q <= cce_d;
      drop_q <= drop_d;
      err_q <= err_d;
      wr_q <= wr_d;
      if (store_rd_en_i) begin
        rd_half_q <= !half_q;
      end
      ing_valid_q <= ing_valid_d;
      dec_valid_q <= dec_valid_d;
    end
  end

  assign s_axis_tready_o = ready_q;
  assign ingest_half_o = half_q;
  assign framing_err_o = err_q;
  assign dec_valid_o = dec_valid_q;

  // Store halves
  logic [NumHalves-1:0]                 ram_req;
  logic [NumHalves-1:0]                 ram_we;
  logic [NumHalves-1:0][StoreAddrW-1:0] ram_addr;
  logic [NumHalves-1:0][   StreamW-1:0] ram_rdata;

  for (genvar h = 0; h < NumHalves; h++) begin : gen_half
    logic write_here;
    logic read_here;

    assign write_here  = wr_q.en && (wr_q.half == 1'(h));
    assign read_here   = store_rd_en_i && (half_q != 1'(h));

    assign ram_req[h]  = write_here || read_here;
    assign ram_we[h]   = write_here;
    assign ram_addr[h] = write_here ? wr_q.addr : store_rd_addr_i;

    hnd_ram_1p #(
        .Depth(StoreWords),
        .Width(StreamW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[h]),
        .we_i   (ram_we[h]),
        .addr_i (ram_addr[h]),
        .wdata_i(wr_q.data),
        .rdata_o(ram_rdata[h])
    );

    // The ingest half is only written and the decode half only read
    `HND_ASSERT(a_no_decode_write, ram_we[h] |-> (half_q == 1'(h)))
    `HND_ASSERT(a_one_access, !(write_here && read_here))
  end

  assign store_rd_data_o = ram_rdata[rd_half_q];

  // Soft-bit magnitude, clipped so that -32 counts as 31
  function automatic logic [MagW-1:0] llr_mag(logic [LlrInW-1:0] llr);
    logic [LlrInW-1:0] mag;
    mag = llr[LlrInW-1] ? -llr : llr;
    return mag[MagW] ? '1 : mag[MagW-1:0];
  endfunction

  // Pairwise adder tree, four levels for 16 lanes
  function automatic logic [BeatSumW-1:0] tree_sum(logic [Lanes-1:0][BeatSumW-1:0] term);
    for (int width = Lanes; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        term[i] = term[2*i] + term[2*i+1];
      end
    end
    return term[0];
  endfunction

  // Beat sum of the written beat
  typedef struct packed {
    logic                en;
    logic                half;
    logic [CceW-1:0]     cce;
    logic                first;
    logic                last;
    logic [BeatSumW-1:0] sum;
  } beat_sum_t;

  logic      [    Lanes-1:0][BeatSumW-1:0] lane_mag;
  beat_sum_t                               sum_d;
  beat_sum_t                               sum_q;
  logic      [  EnergyW-1:0]               acc_q;
  logic      [  EnergyW-1:0]               energy_sum;
  logic      [NumHalves-1:0]               energy_we;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_mag[l] = BeatSumW'(llr_mag(wr_q.data[l*LlrInW+:LlrInW]));
      if (wr_q.addr[BeatW-1:0] == LastBeat && l >= LastBeatLanes) begin
        lane_mag[l] = '0;
      end
    end

    sum_d.en = wr_q.en;
    sum_d.half = wr_q.half;
    sum_d.cce = wr_q.addr[StoreAddrW-1:BeatW];
    sum_d.first = wr_q.clear_valid;
    sum_d.last = wr_q.set_valid;
    sum_d.sum = tree_sum(lane_mag);
  end

  // Accumulate and write
  assign energy_sum = (sum_q.first ? '0 : acc_q) + EnergyW'(sum_q.sum);

  for (genvar h = 0; h < NumHalves; h++) begin : gen_energy_we
    assign energy_we[h] = sum_q.en && sum_q.last && (sum_q.half == 1'(h));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      acc_q <= '0;
    end else begin
      sum_q <= sum_d;
      if (sum_q.en) begin
        acc_q <= energy_sum;
      end
    end
  end

  // The last beat sits in wr_q, then in sum_q, and its energy lands at the end of that cycle
  assign energy_pending_o = (wr_q.en && wr_q.set_valid) || (sum_q.en && sum_q.last);

  assign energy_we_o = energy_we;
  assign energy_cce_o = sum_q.cce;
  assign energy_sum_o = energy_sum;

  // Assertions
  `HND_ASSERT(a_ready_low_sealed, sealed_q |-> !s_axis_tready_o)
  `HND_ASSERT(a_ready_falls_at_seal, $fell(s_axis_tready_o) |-> $past(turn_start_i))
  `HND_ASSERT(a_ready_known, !$isunknown(s_axis_tready_o))
  `HND_ASSERT(a_err_known, !$isunknown(framing_err_o))
  `HND_ASSERT(a_half_known, !$isunknown(ingest_half_o))
  `HND_ASSERT(a_rd_known, !$isunknown({store_rd_en_i, swap_i, turn_start_i}))
  `HND_ASSERT(a_swap_when_sealed, swap_i |-> sealed_q)
  `HND_ASSERT(a_turn_when_open, turn_start_i |-> !sealed_q)
  `HND_ASSERT(a_write_in_ingest, wr_q.en |-> (wr_q.half == half_q))
  `HND_ASSERT(a_drop_idle, drop_q |-> (beat_q == '0))
  `HND_ASSERT(a_beat_range, beat_q <= LastBeat)
  `HND_ASSERT(a_no_write_sealed, $past(sealed_q) |-> !wr_q.en)

  `HND_ASSERT(a_energy_pending_known, !$isunknown(energy_pending_o))
  `HND_ASSERT(a_energy_write_pending, (energy_we != '0) |-> energy_pending_o)
  `HND_ASSERT(a_energy_write_valid, (energy_we != '0) |-> ing_valid_q[sum_q.cce])
  `HND_ASSERT(a_swap_not_pending, swap_i |-> !energy_pending_o)

  for (genvar h = 0; h < NumHalves; h++) begin : gen_energy_checks
    `HND_ASSERT(a_energy_write_owned, energy_we[h] |-> (half_q == 1'(h)))
  end

  // Checked with the reset low as well, from the second edge on, since the first edge
  // samples the state from before any reset
  `HND_ASSERT(a_no_energy_write_in_reset, 1'b1 ##1 !rst_ni |-> (energy_we == '0), clk_i, 1'b1)

  `HND_COVER(c_seal_cuts_packet, turn_start_i && !beat_xfer && err_d)
  `HND_COVER(c_seal_on_last, turn_start_i && beat_xfer && s_axis_tlast_i)
  `HND_COVER(c_swap_with_write, swap_i && wr_q.en)
  `HND_COVER(c_energy_write_sealed, sealed_q && (energy_we != '0))
  `HND_COVER(c_swap_after_pending, swap_i && $past(energy_pending_o))
  `HND_COVER(BothHalvesHeld_C, sealed_q && s_axis_tvalid_i && !s_axis_tready_o)

endmodule
