// Table walk of the slot scheduler
//
// We fetch one entry a cycle from the active bank, validate it against the carrier
// records latched at walk start and check its CCEs in a snapshot of the decode-half
// valid map, which takes two more stages. The last stage then issues one
// (entry, size) request a cycle in size order. An entry that makes no job still
// sends one placeholder request, so that every entry is marked walked in order.

`include "hnd_assert.svh"

module hnd_sched_walk
  import hnd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    start_i,
    input logic                    stop_i,
    input logic  [TableCountW-1:0] count_i,
    input bank_t                   bank_i,
    input logic  [CcesPerHalf-1:0] dec_valid_i,

    output carrier_t [NumCarriers-1:0] carrier_o,
    output logic                       busy_o,
    output logic     [TableCountW-1:0] fetch_idx_o,

    output logic                  info_valid_o,
    output logic     [EntryW-1:0] info_entry_o,
    output entry_t                info_o,
    output invalid_t              info_reason_o,
    output logic                  info_missing_o,

    output logic                 req_valid_o,
    output logic                 req_job_o,
    output logic                 req_last_o,
    output logic  [  EntryW-1:0] req_entry_o,
    output logic  [         1:0] req_pos_o,
    output logic  [CarrierW-1:0] req_carrier_o,
    output logic  [    CceW-1:0] req_first_cce_o,
    output logic  [         2:0] req_al_o,
    output logic  [   SizeW-1:0] req_a_o,
    output kind_e                req_kind_o,
    output logic  [         1:0] req_prio_o,
    output logic  [    CceW-1:0] req_store_cce_o
);

  localparam int unsigned WordW = 16;
  localparam int unsigned MapWords = CcesPerHalf / WordW;
  localparam int unsigned WordIdxW = $clog2(MapWords);
  localparam int unsigned OffsetW = $clog2(WordW);
  localparam int unsigned CceSpanW = $clog2(WordW + 1);
  localparam int unsigned StartW = CceW + 1;
  localparam int unsigned KSumW = EW + 1;

  // Fetch
  logic                                  fetching_q;
  logic     [TableCountW-1:0]            fetch_idx_q;
  logic                                  advance;
  logic                                  fetch;
  carrier_t [NumCarriers-1:0]            carrier_q;
  logic     [   MapWords-1:0][WordW-1:0] map_q;

  assign fetch = fetching_q && !stop_i && advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetching_q  <= 1'b0;
      fetch_idx_q <= '0;
    end else if (start_i) begin
      fetching_q  <= count_i != '0;
      fetch_idx_q <= '0;
    end else if (stop_i) begin
      fetching_q <= 1'b0;
    end else if (fetch) begin
      fetch_idx_q <= fetch_idx_q + 1'b1;
      fetching_q  <= (fetch_idx_q + 1'b1) != count_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      carrier_q <= bank_i.carrier;
      map_q     <= dec_valid_i;
    end
  end

  // Stage 1: entry read
  logic                s1_valid_q;
  logic   [EntryW-1:0] s1_idx_q;
  entry_t              s1_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= fetch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && fetch) begin
      s1_idx_q   <= fetch_idx_q[EntryW-1:0];
      s1_entry_q <= bank_i.entry[fetch_idx_q[EntryW-1:0]];
    end
  end

  // Validation
  logic     [ NumSizes-1:0][SizeW-1:0] s1_size_a;
  logic     [     CceW-1:0]            s1_cce_base;
  logic     [CceCountW-1:0]            s1_cce_count;
  logic                                s1_al_ok;
  logic     [ CceSpanW-1:0]            s1_cces;
  logic     [       EW-1:0]            s1_e;
  logic     [   StartW-1:0]            s1_start;
  logic     [  CceCountW:0]            s1_cce_end;
  logic     [  CceCountW:0]            s1_store_end;
  invalid_t                            s1_reason;

  assign s1_size_a    = carrier_q[s1_entry_q.carrier].size_a;
  assign s1_cce_base  = carrier_q[s1_entry_q.carrier].cce_base;
  assign s1_cce_count = carrier_q[s1_entry_q.carrier].cce_count;
  assign s1_al_ok     = s1_entry_q.al <= Al16;
  assign s1_cces      = s1_al_ok ? CceSpanW'(al_cces(s1_entry_q.al)) : '0;
  assign s1_e         = al_e_bits(s1_entry_q.al);
  assign s1_start     = StartW'(s1_cce_base) + StartW'(s1_entry_q.first_cce);
  assign s1_cce_end   = (CceCountW + 1)'(s1_entry_q.first_cce) + (CceCountW + 1)'(s1_cces);
  assign s1_store_end = (CceCountW + 1)'(s1_start) + (CceCountW + 1)'(s1_cces);

  always_comb begin
    s1_reason        = '0;
    s1_reason.bad_al = !s1_al_ok;
    if (s1_entry_q.kind == KindPbch) begin
      s1_reason.pbch_form = (s1_entry_q.al != PbchAl) || (s1_entry_q.size_mask != '0);
    end else begin
      s1_reason.empty_mask = s1_entry_q.size_mask == '0;
    end
    for (int p = 0; p < NumSizes; p++) begin
      if (s1_entry_q.size_mask[p] && (s1_entry_q.kind == KindPdcch)) begin
        if (s1_size_a[p] < SizeW'(AMin) || s1_size_a[p] > SizeW'(AMax)) begin
          s1_reason.size_range = 1'b1;
        end
        if (s1_al_ok && KSumW'(s1_size_a[p]) + KSumW'(CrcLen) > KSumW'(s1_e)) begin
          s1_reason.k_above_e = 1'b1;
        end
      end
    end
    if (s1_al_ok && (s1_cce_end > (CceCountW + 1)'(s1_cce_count)
                     || s1_store_end > (CceCountW + 1)'(CcesPerHalf))) begin
      s1_reason.cce_range = 1'b1;
    end
  end

  // Stage 2: validation result
  logic                  s2_valid_q;
  logic     [EntryW-1:0] s2_idx_q;
  entry_t                s2_entry_q;
  invalid_t              s2_reason_q;
  logic     [  CceW-1:0] s2_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s1_valid_q) begin
      s2_idx_q    <= s1_idx_q;
      s2_entry_q  <= s1_entry_q;
      s2_reason_q <= s1_reason;
      s2_start_q  <= s1_start[CceW-1:0];
    end
  end

  // CCE window: the two valid-map words that hold the first CCE and the next 15
  logic [WordIdxW-1:0] s2_word;
  logic [WordW-1:0]    s2_window_lo;
  logic [WordW-1:0]    s2_window_hi;

  assign s2_word      = s2_start_q[OffsetW+:WordIdxW];
  assign s2_window_lo = map_q[s2_word];
  assign s2_window_hi = (s2_word == WordIdxW'(MapWords - 1)) ? '0 : map_q[s2_word+1'b1];

  // Stage 3: window
  logic                   s3_valid_q;
  logic     [ EntryW-1:0] s3_idx_q;
  entry_t                 s3_entry_q;
  invalid_t               s3_reason_q;
  logic     [2*WordW-1:0] s3_window_q;
  logic     [OffsetW-1:0] s3_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (advance) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s2_valid_q) begin
      s3_idx_q    <= s2_idx_q;
      s3_entry_q  <= s2_entry_q;
      s3_reason_q <= s2_reason_q;
      s3_window_q <= {s2_window_hi, s2_window_lo};
      s3_offset_q <= s2_start_q[OffsetW-1:0];
    end
  end

  // Missing CCE check
  logic [WordW-1:0] s3_shifted;
  logic [WordW-1:0] s3_need;
  logic             s3_missing;

  assign s3_shifted = WordW'(s3_window_q >> s3_offset_q);

  always_comb begin
    for (int i = 0; i < WordW; i++) begin
      s3_need[i] = (s3_entry_q.al <= Al16) && (i < int'(al_cces(s3_entry_q.al)));
    end
  end

  assign s3_missing = (s3_reason_q == '0) && |(s3_need & ~s3_shifted);

  // Stage 4: request issue
  logic                               r_valid_q;
  logic                               r_first_q;
  logic     [  EntryW-1:0]            r_idx_q;
  entry_t                             r_entry_q;
  invalid_t                           r_reason_q;
  logic                               r_missing_q;
  logic     [NumSizes-1:0]            r_rem_q;
  logic                               r_job;
  logic     [         1:0]            r_pos;
  logic     [NumSizes-1:0]            r_rest;
  logic                               r_last;
  logic     [NumSizes-1:0][SizeW-1:0] r_size_a;
  logic     [    CceW-1:0]            r_cce_base;

  assign r_job = (r_reason_q == '0) && !r_missing_q;

  always_comb begin
    r_pos = '0;
    for (int p = NumSizes - 1; p >= 0; p--) begin
      if (r_rem_q[p]) begin
        r_pos = 2'(p);
      end
    end
  end

  assign r_rest    = r_rem_q & ~(NumSizes'(1) << r_pos);
  assign r_last    = !r_job || (r_rest == '0);
  assign advance   = !r_valid_q || r_last;
  assign r_size_a   = carrier_q[r_entry_q.carrier].size_a;
  assign r_cce_base = carrier_q[r_entry_q.carrier].cce_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_first_q <= 1'b0;
      r_rem_q   <= '0;
    end else if (advance) begin
      r_valid_q <= s3_valid_q;
      r_first_q <= s3_valid_q;
      r_rem_q   <= (s3_entry_q.kind == KindPbch) ? NumSizes'(1) : s3_entry_q.size_mask;
    end else begin
      r_first_q <= 1'b0;
      r_rem_q   <= r_rest;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s3_valid_q) begin
      r_idx_q     <= s3_idx_q;
      r_entry_q   <= s3_entry_q;
      r_reason_q  <= s3_reason_q;
      r_missing_q <= s3_missing;
    end
  end

  // Outputs
  assign carrier_o       = carrier_q;
  assign busy_o          = fetching_q || s1_valid_q || s2_valid_q || s3_valid_q || r_valid_q;
  assign fetch_idx_o     = fetch_idx_q;

  assign info_valid_o    = r_valid_q && r_first_q;
  assign info_entry_o    = r_idx_q;
  assign info_o          = r_entry_q;
  assign info_reason_o   = r_reason_q;
  assign info_missing_o  = r_missing_q;

  assign req_valid_o     = r_valid_q;
  assign req_job_o       = r_job;
  assign req_last_o      = r_last;
  assign req_entry_o     = r_idx_q;
  assign req_pos_o       = r_pos;
  assign req_carrier_o   = r_entry_q.carrier;
  assign req_first_cce_o = r_entry_q.first_cce;
  assign req_al_o        = r_entry_q.al;
  assign req_a_o         = (r_entry_q.kind == KindPbch) ? SizeW'(PbchA) : r_size_a[r_pos];
  assign req_kind_o      = r_entry_q.kind;
  assign req_prio_o      = r_entry_q.prio;
  assign req_store_cce_o = r_cce_base + r_entry_q.first_cce;

  // Assertions
  `HND_ASSERT(walk_fetch_in_table, fetch |-> fetch_idx_q < count_i)
  `HND_ASSERT(walk_start_idle, start_i |-> !busy_o)
  `HND_ASSERT(walk_req_sizes, (req_valid_o && req_job_o) |-> r_rem_q != '0)

  // Unused bank fields
  logic unused_bank;
  assign unused_bank = ^bank_i.count;

endmodule
