// Result beats of one finished job: RNTI matches in index order, the PBCH match, then
// the done beat
//
// The stage takes the final check of a job and offers its beats back to back. Once
// loaded it no longer listens to the abort, so a result that has been offered is
// always delivered in full. Every match goes out with its accept flag (margin at or above
// the job's latched MARGIN_THRESH), which comes in beside the final check.
module hnd_scl_result
  import hnd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic                     free_o,
    input  logic                     load_i,
    input  logic                     early_i,
    input  logic       [ CycleW-1:0] cycles_i,
    input  logic                     et_enable_i,
    input  logic                     al_i,
    input  logic                     escalated_i,
    input  list_e                    list_i,
    input  logic       [NumHyps-1:0] accept_i,
    input  job_t                     job_i,
    input  crc_final_t               final_i,

    output logic     res_valid_o,
    input  logic     res_ready_i,
    output eng_res_t res_o
);

  `include "hnd_assert.svh"

  logic                     valid_q;
  logic       [NumHyps-1:0] left_q;
  logic       [NumHyps-1:0] left_d;
  logic                     early_q;
  logic       [ CycleW-1:0] cycles_q;
  logic                     et_q;
  logic                     al_q;
  logic                     escalated_q;
  list_e                    list_q;
  logic       [NumHyps-1:0] accept_q;
  job_t                     job_q;
  crc_final_t               final_q;
  eng_res_t                 beat;

  // Matches still to send
  always_comb begin
    left_d = left_q;
    if (load_i) begin
      left_d = early_i ? '0 : final_i.match;
    end else if (valid_q && res_ready_i) begin
      left_d = left_q & (left_q - NumHyps'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= 1'b0;
      left_q      <= '0;
      early_q     <= 1'b0;
      cycles_q    <= '0;
      et_q        <= 1'b0;
      al_q        <= 1'b0;
      escalated_q <= 1'b0;
      list_q      <= ListFull;
      accept_q    <= '0;
      job_q       <= '0;
      final_q     <= '0;
    end else begin
      left_q <= left_d;
      if (load_i) begin
        valid_q     <= 1'b1;
        early_q     <= early_i;
        cycles_q    <= cycles_i;
        et_q        <= et_enable_i;
        al_q        <= al_i;
        escalated_q <= escalated_i;
        list_q      <= list_i;
        accept_q    <= accept_i;
        job_q       <= job_i;
        final_q     <= final_i;
      end else if (valid_q && res_ready_i && (res_o.kind == ResDone)) begin
        valid_q <= 1'b0;
      end
    end
  end

  // Current beat: the lowest match left, or the done beat
  always_comb begin
    beat            = '0;
    beat.job        = job_q;
    beat.early      = early_q;
    beat.cycles     = cycles_q;
    beat.et_enabled = et_q;
    beat.al_enabled = al_q;
    beat.escalated  = escalated_q;
    beat.list       = list_q;
    beat.kind       = ResDone;
    for (int r = NumHyps - 1; r >= 0; r--) begin
      if (left_q[r]) begin
        beat.kind = ResMatch;
        if (r == PbchHyp) begin
          beat.match_kind = KindPbch;
          beat.rnti_idx   = '0;
          beat.rnti       = '0;
        end else begin
          beat.match_kind = KindPdcch;
          beat.rnti_idx   = RntiIdxW'(r);
          // Indexed by r itself: with the index cast to RntiIdxW bits, the synthesis
          // frontend kept only RNTIs 0 to 3 and gave 0 for the others.
          beat.rnti       = job_q.rnti[r];
        end
        beat.metric  = final_q.metric[r];
        beat.margin  = final_q.margin[r];
        beat.path    = final_q.path[r];
        beat.payload = final_q.payload[r];
        beat.accept  = accept_q[r];
      end
    end
  end

  // The match mask lives on in left_q
  logic unused_match;
  assign unused_match = ^final_q.match;

  assign res_valid_o  = valid_q;
  assign res_o        = beat;
  assign free_o       = !valid_q;

  `HND_ASSERT_HANDSHAKE(res, res_valid_o, res_ready_i, res_o)
  `HND_ASSERT(a_load_when_free, load_i |-> free_o)
  `HND_ASSERT(a_known, !$isunknown({valid_q, load_i}))
  `HND_ASSERT(a_early_no_match, (res_valid_o && early_q) |-> (res_o.kind == ResDone))

endmodule
