// Status reorder buffer of the slot scheduler
//
// Every entry and size position keeps the index of its job and a pending bit. A
// retire compares its job index with all 256 positions at once, clears the pending
// bits that match and records the job outcome. The second retire lane only carries
// screened jobs from the bucket pass. The head pointer issues the record of
// the head entry once the entry is walked and has no pending bit, or at once for
// entries that the walk never reached, and the slot-end token follows the last record.

`include "hnd_assert.svh"

module hnd_sched_rob
  import hnd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                   clear_i,
    input logic                   active_i,
    input logic [   SlotNumW-1:0] slot_i,
    input logic [TableCountW-1:0] count_i,
    input logic [TableCountW-1:0] boundary_i,
    input logic                   drop_i,

    input logic                  info_valid_i,
    input logic     [EntryW-1:0] info_entry_i,
    input entry_t                info_i,
    input invalid_t              info_reason_i,
    input logic                  info_missing_i,

    input logic              link_valid_i,
    input logic              link_last_i,
    input logic              link_job_i,
    input logic              link_full_i,
    input logic [EntryW-1:0] link_entry_i,
    input logic [       1:0] link_pos_i,
    input logic [  JobW-1:0] link_idx_i,

    input logic               ret_valid_i,
    input retire_t            ret_i,
    input logic               ret_second_valid_i,
    input logic    [JobW-1:0] ret_second_job_i,

    output logic      stat_valid_o,
    input  logic      stat_ready_i,
    output stat_req_t stat_o,
    output logic      end_done_o
);

  // Entry fields and flags
  entry_t   [TableDepth-1:0] entry_q;
  invalid_t [TableDepth-1:0] reason_q;
  logic     [TableDepth-1:0] missing_q;

  always_ff @(posedge clk_i) begin
    if (info_valid_i) begin
      entry_q[info_entry_i]   <= info_i;
      reason_q[info_entry_i]  <= info_reason_i;
      missing_q[info_entry_i] <= info_missing_i;
    end
  end

  // Per-position job links and outcomes
  logic [ TableDepth-1:0][NumSizes-1:0][JobW-1:0] job_q;
  logic [ TableDepth-1:0][NumSizes-1:0]           pending_q;
  logic [ TableDepth-1:0][NumSizes-1:0]           detected_q;
  logic [ TableDepth-1:0][NumSizes-1:0]           early_q;
  logic [ TableDepth-1:0][NumSizes-1:0]           dropped_q;
  logic [ TableDepth-1:0][NumSizes-1:0]           screened_q;
  logic [ TableDepth-1:0]                         lost_q;
  logic [TableCountW-1:0]                         walked_q;

  always_ff @(posedge clk_i) begin
    if (link_valid_i && link_job_i) begin
      job_q[link_entry_i][link_pos_i] <= link_idx_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      detected_q <= '0;
      early_q    <= '0;
      dropped_q  <= '0;
      screened_q <= '0;
      lost_q     <= '0;
      walked_q   <= '0;
    end else if (clear_i) begin
      pending_q  <= '0;
      detected_q <= '0;
      early_q    <= '0;
      dropped_q  <= '0;
      screened_q <= '0;
      lost_q     <= '0;
      walked_q   <= '0;
    end else begin
      // Retire, each entry taking the outcome of its own kind
      if (ret_valid_i) begin
        for (int e = 0; e < TableDepth; e++) begin
          for (int p = 0; p < NumSizes; p++) begin
            if (pending_q[e][p] && job_q[e][p] == ret_i.job) begin
              pending_q[e][p] <= 1'b0;
              if (ret_i.outcome[entry_q[e].kind] == OutDetected) begin
                detected_q[e][p] <= 1'b1;
              end
              if (ret_i.outcome[entry_q[e].kind] == OutEarlyTerm) begin
                early_q[e][p] <= 1'b1;
              end
              if (ret_i.outcome[entry_q[e].kind] == OutDropped) begin
                dropped_q[e][p] <= 1'b1;
              end
              if (ret_i.lost_desc[entry_q[e].kind]) begin
                lost_q[e] <= 1'b1;
              end
              if (ret_i.screened) begin
                screened_q[e][p] <= 1'b1;
              end
            end
          end
        end
      end

      // Second screened job of a bucket pass step
      if (ret_second_valid_i) begin
        for (int e = 0; e < TableDepth; e++) begin
          for (int p = 0; p < NumSizes; p++) begin
            if (pending_q[e][p] && job_q[e][p] == ret_second_job_i) begin
              pending_q[e][p]  <= 1'b0;
              screened_q[e][p] <= 1'b1;
            end
          end
        end
      end

      // Link from the walk
      if (link_valid_i) begin
        if (link_job_i) begin
          pending_q[link_entry_i][link_pos_i] <= 1'b1;
        end
        if (link_full_i) begin
          dropped_q[link_entry_i][link_pos_i] <= 1'b1;
        end
        if (link_last_i) begin
          walked_q <= walked_q + 1'b1;
        end
      end
    end
  end

  // Head entry
  logic      [TableCountW-1:0] head_q;
  logic                        end_loaded_q;
  logic      [     EntryW-1:0] head;
  logic                        head_walked;
  logic                        head_skipped;
  logic                        rec_ready;
  logic                        end_ready;
  logic                        load;
  logic                        stat_valid_q;
  stat_req_t                   stat_q;
  stat_req_t                   head_rec;
  entry_t                      head_entry;
  logic                        head_invalid;
  logic                        head_no_job;
  logic      [   NumSizes-1:0] head_detected;
  logic      [   NumSizes-1:0] head_early;
  logic      [   NumSizes-1:0] head_dropped;
  logic      [   NumSizes-1:0] head_screened;
  logic      [   NumSizes-1:0] head_selected;
  logic      [   NumSizes-1:0] head_decoded;

  assign head          = head_q[EntryW-1:0];
  assign head_walked   = (head_q < walked_q) && (pending_q[head] == '0);
  assign head_skipped  = drop_i && (head_q >= boundary_i);
  assign rec_ready     = active_i && (head_q < count_i) && (head_walked || head_skipped);
  assign end_ready     = active_i && (head_q == count_i) && !end_loaded_q;
  assign load          = (!stat_valid_q || stat_ready_i) && (rec_ready || end_ready);

  assign head_entry    = entry_q[head];
  assign head_invalid  = reason_q[head] != '0;
  assign head_no_job   = head_invalid || missing_q[head];
  assign head_detected = detected_q[head];
  assign head_early    = early_q[head];
  assign head_dropped  = dropped_q[head];
  assign head_screened = screened_q[head];
  assign head_selected = (head_entry.kind == KindPbch) ? NumSizes'(1) : head_entry.size_mask;
  assign head_decoded  = head_selected & ~head_screened;

  // Record of the head entry
  always_comb begin
    head_rec          = '0;
    head_rec.rec.slot = slot_i;
    if (end_ready) begin
      head_rec.kind = StatSlotEnd;
    end else begin
      head_rec.kind      = StatRecord;
      head_rec.rec.entry = head;
      if (head_skipped) begin
        head_rec.rec.outcome    = OutDropped;
        head_rec.rec.not_walked = 1'b1;
      end else begin
        head_rec.rec.invalid       = head_invalid;
        head_rec.rec.missing_cce   = missing_q[head];
        head_rec.rec.lost_desc     = lost_q[head];
        head_rec.rec.size_mask     = head_entry.size_mask;
        head_rec.rec.size_detected = head_detected;
        head_rec.rec.size_early    = head_early;
        head_rec.rec.size_dropped  = head_dropped;
        head_rec.rec.size_screened = head_screened;
        head_rec.rec.first_cce     = head_entry.first_cce;
        head_rec.rec.al            = head_entry.al;
        head_rec.rec.kind          = head_entry.kind;
        head_rec.rec.carrier       = head_entry.carrier;
        head_rec.rec.prio          = head_entry.prio;
        head_rec.rec.reason        = reason_q[head];
        if (head_no_job) begin
          head_rec.rec.outcome = OutNotDetected;
        end else if (head_detected != '0) begin
          head_rec.rec.outcome = OutDetected;
        end else if (head_dropped != '0) begin
          head_rec.rec.outcome = OutDropped;
        end else if (head_decoded != '0 && head_early == head_decoded) begin
          head_rec.rec.outcome = OutEarlyTerm;
        end else begin
          head_rec.rec.outcome = OutNotDetected;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      end_loaded_q <= 1'b0;
      stat_valid_q <= 1'b0;
    end else begin
      if (clear_i) begin
        head_q       <= '0;
        end_loaded_q <= 1'b0;
      end else if (load) begin
        if (end_ready) begin
          end_loaded_q <= 1'b1;
        end else begin
          head_q <= head_q + 1'b1;
        end
      end
      if (load) begin
        stat_valid_q <= 1'b1;
      end else if (stat_ready_i) begin
        stat_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      stat_q <= head_rec;
    end
  end

  assign stat_valid_o = stat_valid_q;
  assign stat_o       = stat_q;
  assign end_done_o   = stat_valid_q && stat_ready_i && (stat_q.kind == StatSlotEnd);

  // The scheduler counts escalated jobs itself
  logic unused_escalated;
  assign unused_escalated = ret_i.escalated;

  // Assertions
  `HND_ASSERT(rob_link_in_order,
              (link_valid_i && link_last_i) |-> link_entry_i == walked_q[EntryW-1:0])
  `HND_ASSERT(rob_link_walked, link_valid_i |-> walked_q < TableCountW'(TableDepth))
  `HND_ASSERT(rob_walked_fetched, walked_q <= boundary_i || !active_i)
  `HND_ASSERT(rob_head_bound, head_q <= count_i || !active_i)
  `HND_ASSERT(rob_clear_quiet, clear_i |-> !load && !(stat_valid_q && !stat_ready_i))
  `HND_ASSERT(rob_link_not_pending,
              (link_valid_i && link_job_i) |-> !pending_q[link_entry_i][link_pos_i])
  `HND_ASSERT(rob_second_screened,
              ret_second_valid_i |-> ret_valid_i && ret_i.screened && ret_second_job_i != ret_i.job)
  `HND_ASSERT(
      rob_screened_alone,
      ret_valid_i && ret_i.screened |-> ret_i.outcome == {NumKinds{OutNotDetected}} && ret_i.lost_desc == '0)
  `HND_ASSERT(rob_no_link_after_screen, (ret_valid_i && ret_i.screened) |-> !link_valid_i)

endmodule
