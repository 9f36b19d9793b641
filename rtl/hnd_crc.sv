// Distributed and final CRC24C check of one engine's list
//
// The engine's events wait in an eight-entry queue and are applied strictly in order,
// one event a cycle, so the path state is exact however far we lag. The fetch stage
// (hnd_crc_fetch) pairs each event with its bits' interleaver positions and CRC columns
// from hnd_crc_pos, and the apply stage (hnd_crc_apply, with the payload rows in
// hnd_crc_payload) updates all eight slots from the old state at once. Every syndrome
// starts from zero, and each of the nine hypotheses (eight RNTIs, then PBCH) compares it
// with its own expected value. After EvtEnd the apply stage holds until hnd_crc_final
// has delivered its result.
module hnd_crc
  import hnd_pkg::*;
#(
    parameter bit EarlyTerm = 1'b1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic                      et_enable_i,
    input  logic                      evt_valid_i,
    output logic                      evt_ready_o,
    input  crc_evt_t                  evt_i,
    output logic                      all_failed_o,
    output logic       [ListSize-1:0] failed_o,
    output logic                      final_valid_o,
    input  logic                      final_ready_i,
    output crc_final_t                final_o,
    output logic                      idle_o
);

  `include "hnd_assert.svh"

  localparam int unsigned BitLanes = ListSize;
  localparam int unsigned PopW = $clog2(BitLanes + 1);
  localparam int unsigned PosCountW = $clog2(2 * BitLanes + 1);

  // Queue and fetch stage
  logic                                   pos_start;
  logic       [       KW-1:0]             pos_k;
  logic       [     PopW-1:0]             pos_pop;
  logic       [PosCountW-1:0]             pos_avail;
  logic       [ BitLanes-1:0][CrcLen-1:0] pos_col;
  logic       [ BitLanes-1:0][    KW-1:0] pos_pos;
  logic       [ BitLanes-1:0]             pos_crc;
  logic                                   batch_valid;
  crc_batch_t                             batch;
  logic       [ ListSize-1:0][   PmW-1:0] metric;
  logic                                   fetch_idle;
  logic                                   final_done;

  hnd_crc_fetch u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .evt_valid_i  (evt_valid_i),
      .evt_ready_o  (evt_ready_o),
      .evt_i        (evt_i),
      .pos_start_o  (pos_start),
      .pos_k_o      (pos_k),
      .pos_pop_o    (pos_pop),
      .pos_avail_i  (pos_avail),
      .pos_col_i    (pos_col),
      .pos_pos_i    (pos_pos),
      .pos_crc_i    (pos_crc),
      .batch_valid_o(batch_valid),
      .batch_o      (batch),
      .metric_o     (metric),
      .final_done_i (final_done),
      .idle_o       (fetch_idle)
  );

  hnd_crc_pos u_pos (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .start_i(pos_start),
      .k_i    (pos_k),
      .pop_i  (pos_pop),
      .avail_o(pos_avail),
      .col_o  (pos_col),
      .pos_o  (pos_pos),
      .crc_o  (pos_crc)
  );

  // Apply stage
  logic [ListSize-1:0][CrcLen-1:0] syndrome;
  logic [ListSize-1:0][  AMax-1:0] payload;
  logic [ NumHyps-1:0][CrcLen-1:0] expected;
  logic [ NumHyps-1:0]             first;

  hnd_crc_apply #(
      .EarlyTerm(EarlyTerm)
  ) u_apply (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .et_enable_i  (et_enable_i),
      .batch_valid_i(batch_valid),
      .batch_i      (batch),
      .syndrome_o   (syndrome),
      .failed_o     (failed_o),
      .all_failed_o (all_failed_o),
      .expect_o     (expected),
      .first_o      (first)
  );

  hnd_crc_payload u_payload (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .batch_valid_i(batch_valid),
      .kind_i       (batch.kind),
      .parent_i     (batch.parent),
      .bits_i       (batch.bits),
      .write_i      (batch.write),
      .pos_i        (batch.pos),
      .payload_o    (payload)
  );

  // Final check
  logic final_start;
  logic final_busy;

  hnd_crc_final u_final (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .start_i      (final_start),
      .active_i     (batch.active),
      .metric_i     (metric),
      .failed_i     (failed_o),
      .syndrome_i   (syndrome),
      .payload_i    (payload),
      .expect_i     (expected),
      .first_i      (first),
      .busy_o       (final_busy),
      .final_valid_o(final_valid_o),
      .final_ready_i(final_ready_i),
      .final_o      (final_o)
  );

  // Hand-off to the final check, and the unit's idle
  always_comb begin
    final_start = batch_valid && (batch.kind == EvtEnd) && !flush_i;
    final_done  = final_valid_o && final_ready_i;
    idle_o      = fetch_idle && !final_busy;
  end

  // Assertions
  `HND_ASSERT(no_apply_while_final, batch_valid |-> !(final_busy || final_valid_o))
  `HND_ASSERT_KNOWN(idle_known, idle_o)

endmodule
