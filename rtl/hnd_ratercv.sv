// Rate recovery and channel-buffer load
//
// We read the job's CCEs from the decode half, seven words each, and realign the
// 108-LLR packets through a gearbox of 4-LLR granules into one stream of 16 LLRs a
// cycle. The stream is added (repetition) or written (puncturing, shortening) into
// the N-LLR combine buffer, which is split into 16 banks of 32 LLRs. Lane l of word u
// goes to bank l ^ bank_xor(u), a table chosen so that the 16 LLRs of any natural-order
// word sit in 16 different banks at every N. The sub-block deinterleaver then reads one
// LLR per bank and routes them back to their lanes, 16 LLRs a cycle in natural order,
// into a free channel buffer of the engine with the most free buffers, and the load is
// announced with load_done.
`include "hnd_assert.svh"

module hnd_ratercv
  import hnd_pkg::*;
#(
    parameter int unsigned NumEngines = DefaultNumEngines
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input  logic      cjob_valid_i,
    output logic      cjob_ready_o,
    input  code_job_t cjob_i,

    output logic                  store_rd_en_o,
    output logic [StoreAddrW-1:0] store_rd_addr_o,
    input  logic [   StreamW-1:0] store_rd_data_i,

    input  logic      [NumEngines-1:0][1:0] eng_free_bufs_i,
    input  logic      [NumEngines-1:0]      eng_load_buf_i,
    output logic      [NumEngines-1:0]      chbuf_wr_valid_o,
    output chbuf_wr_t                       chbuf_wr_o,
    output logic      [NumEngines-1:0]      load_done_o,
    output logic                            load_buf_o,
    output code_job_t                       load_job_o,
    output logic                            idle_o
);

  localparam int unsigned EngW = (NumEngines > 1) ? $clog2(NumEngines) : 1;
  localparam int unsigned Granule = 4;
  localparam int unsigned GranuleW = $clog2(Granule);
  localparam int unsigned WordGranules = Lanes / Granule;
  localparam int unsigned GranuleCountW = $clog2(WordGranules + 1);
  localparam int unsigned ResGranules = WordGranules - 1;
  localparam int unsigned CatGranules = WordGranules + ResGranules;
  localparam int unsigned LastBeatGranules = (CceLlrs - (CceBeats - 1) * Lanes) / Granule;
  localparam int unsigned CceIdxW = 5;
  localparam int unsigned SubBlocks = hnd_tables_pkg::SubblockLen;
  localparam int unsigned SubBlockW = $clog2(SubBlocks);
  localparam int unsigned ShiftW = 3;
  localparam int unsigned NumShifts = NMaxLog - NMinLog + 1;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Banks = Lanes;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned WideW = 12;
  localparam logic [LlrInW-1:0] LlrInMin = 1 << (LlrInW - 1);
  localparam logic signed [LlrW:0] SumMax = (LlrW + 1)'(LlrMax);
  localparam logic signed [LlrW:0] SumMin = (LlrW + 1)'(-LlrMax);

  // Geometry after reset: the shortest code at AL1, by repetition
  localparam logic [ShiftW-1:0] ShiftReset = '0;
  localparam logic [ChWordW-1:0] WordMaskReset = ChWordW'((1 << (NMinLog - LaneW)) - 1);
  localparam rm_mode_e ModeReset = ModeRepeat;
  localparam logic [CceIdxW-1:0] CcesReset = CceIdxW'(1);

  typedef logic [Granule-1:0][LlrW-1:0] granule_t;
  typedef logic [Lanes-1:0][LlrW-1:0] word_t;
  typedef logic [ChWords-1:0][LlrW-1:0] bank_t;
  typedef logic [Lanes-1:0][BankW-1:0] lane_banks_t;
  typedef logic [Banks-1:0][ChWordW-1:0] bank_addrs_t;

  typedef enum logic [2:0] {
    StIdle,
    StSetup,
    StRead,
    StDrain,
    StChoose,
    StWrite,
    StFlush
  } state_e;

  // Inverse sub-block pattern
  function automatic logic [SubBlocks-1:0][SubBlockW-1:0] subblock_inverse();
    logic [SubBlocks-1:0][SubBlockW-1:0] inverse;
    inverse = '0;
    for (int i = 0; i < SubBlocks; i++) begin
      inverse[hnd_tables_pkg::subblock(SubBlockW'(i))] = SubBlockW'(i);
    end
    return inverse;
  endfunction

  localparam logic [SubBlocks-1:0][SubBlockW-1:0] SubblockInv = subblock_inverse();

  // Bank check over every natural-order word at every N
  function automatic bit banks_distinct();
    bit distinct;
    distinct = 1'b1;
    for (int s = 0; s < NumShifts; s++) begin
      for (int w = 0; w < (1 << (NMinLog + s)) / Lanes; w++) begin
        logic [Banks-1:0] seen;
        seen = '0;
        for (int l = 0; l < Lanes; l++) begin
          int position;
          int source;
          position = w * Lanes + l;
          source = (int'(SubblockInv[position>>s]) << s) | (position & ((1 << s) - 1));
          seen[(source%Lanes)^int'(hnd_tables_pkg::bank_xor(ChWordW'(source/Lanes)))] = 1'b1;
        end
        distinct &= &seen;
      end
    end
    return distinct;
  endfunction

  if (!banks_distinct()) begin : gen_bad_banks
    $error("hnd_ratercv: bank_xor puts two LLRs of one output word in the same bank");
  end

  // Signed saturating add into the engine range
  function automatic logic [LlrW-1:0] sat_add(logic [LlrW-1:0] a, logic [LlrW-1:0] b);
    logic signed [LlrW:0] sum;
    logic [LlrW-1:0] result;
    sum = $signed({a[LlrW-1], a}) + $signed({b[LlrW-1], b});
    if (sum > SumMax) begin
      result = SumMax[LlrW-1:0];
    end else if (sum < SumMin) begin
      result = SumMin[LlrW-1:0];
    end else begin
      result = sum[LlrW-1:0];
    end
    return result;
  endfunction

  state_e                          state_q;
  state_e                          state_d;
  code_job_t                       job_q;
  logic                            abort;
  logic                            cjob_fire;

  // Job geometry
  logic        [       ShiftW-1:0] shift_q;
  logic        [      ChWordW-1:0] word_mask_q;
  rm_mode_e                        mode_q;
  logic        [      CceIdxW-1:0] cces_q;

  // Read side
  logic        [      CceIdxW-1:0] rd_cce_q;
  logic        [        BeatW-1:0] rd_beat_q;
  logic                            rd_last;
  logic                            rd_pending_q;
  logic                            rd_short_q;
  logic                            rd_final_q;

  // Input register
  logic                            in_valid_q;
  logic                            in_short_q;
  logic                            in_final_q;
  word_t                           in_q;

  // Gearbox
  granule_t    [  ResGranules-1:0] res_q;
  logic        [GranuleCountW-1:0] res_cnt_q;
  logic                            flush_q;
  logic                            gb_valid_q;
  logic                            gb_final_q;
  logic        [GranuleCountW-1:0] gb_cnt_q;
  word_t                           gb_word_q;

  // Combine buffer
  bank_t       [        Banks-1:0] y_q;
  logic        [      ChWordW-1:0] y_ptr_q;
  logic                            combine_done_q;

  // Write-out
  logic        [         EngW-1:0] eng_q;
  logic                            buf_q;
  logic        [      ChWordW-1:0] out_word_q;
  logic                            d1_valid_q;
  logic                            d1_last_q;
  logic        [      ChWordW-1:0] d1_word_q;
  lane_banks_t                     d1_bank_q;
  bank_addrs_t                     d1_addr_q;
  logic                            d2_valid_q;
  logic                            d2_last_q;
  logic        [      ChWordW-1:0] d2_word_q;
  lane_banks_t                     d2_bank_q;
  word_t                           d2_llr_q;
  logic                            wr_valid_q;
  logic                            wr_last_q;
  chbuf_wr_t                       wr_q;
  logic                            done_q;

  assign abort = abort_i;
  assign cjob_ready_o = (state_q == StIdle) && !abort;
  assign cjob_fire = cjob_valid_i && cjob_ready_o;

  // Engine choice: the most free buffers, the lower index on a tie
  logic            eng_found;
  logic [EngW-1:0] eng_pick;

  always_comb begin
    logic [1:0] best;
    best      = 2'd0;
    eng_found = 1'b0;
    eng_pick  = '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (eng_free_bufs_i[e] > best) begin
        best      = eng_free_bufs_i[e];
        eng_pick  = EngW'(e);
        eng_found = 1'b1;
      end
    end
  end

  // Punctured positions ahead of the first received LLR
  logic [WideW-1:0] gap;
  logic             unused_gap;

  assign gap = (WideW'(1) << job_q.n_log) - WideW'(job_q.job.e);
  assign unused_gap = ^{gap[WideW-1:NMaxLog], gap[1:0]};

  // Reads
  assign rd_last = (rd_beat_q == BeatW'(CceBeats - 1)) && (rd_cce_q == cces_q - CceIdxW'(1));
  assign store_rd_en_o = (state_q == StRead) && !abort;
  assign store_rd_addr_o = {job_q.job.store_cce + CceW'(rd_cce_q), rd_beat_q};

  // Input lanes, the code -32 read as -31
  word_t in_d;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic [LlrInW-1:0] raw;
      raw = store_rd_data_i[l*LlrInW+:LlrInW];
      if (raw == LlrInMin) begin
        raw = LlrInMin + LlrInW'(1);
      end
      in_d[l] = {{(LlrW - LlrInW) {raw[LlrInW-1]}}, raw};
    end
  end

  // Gearbox: residue first, then the new beat
  granule_t [  CatGranules-1:0] cat;
  logic     [  GranuleCountW:0] total;
  logic                         gb_emit;
  logic                         gb_last;
  logic     [GranuleCountW-1:0] gb_cnt_d;
  granule_t [  ResGranules-1:0] res_d;
  logic     [GranuleCountW-1:0] res_cnt_d;
  logic                         flush_d;

  always_comb begin
    granule_t [WordGranules-1:0] in_granules;
    in_granules = in_q;
    for (int g = 0; g < CatGranules; g++) begin
      cat[g] = '0;
      for (int r = 0; r <= ResGranules; r++) begin
        if (res_cnt_q == GranuleCountW'(r)) begin
          if (g < r) begin
            cat[g] = res_q[g];
          end else if (g - r < WordGranules) begin
            cat[g] = in_granules[g-r];
          end
        end
      end
    end
    total = (GranuleCountW + 1)'(res_cnt_q)
            + (in_short_q ? (GranuleCountW + 1)'(LastBeatGranules)
                          : (GranuleCountW + 1)'(WordGranules));

    gb_emit = 1'b0;
    gb_last = 1'b0;
    gb_cnt_d = GranuleCountW'(WordGranules);
    res_d = res_q;
    res_cnt_d = res_cnt_q;
    flush_d = 1'b0;
    if (flush_q) begin
      gb_emit   = 1'b1;
      gb_last   = 1'b1;
      gb_cnt_d  = res_cnt_q;
      res_cnt_d = '0;
    end else if (in_valid_q) begin
      if (total >= (GranuleCountW + 1)'(WordGranules)) begin
        gb_emit = 1'b1;
        for (int g = 0; g < ResGranules; g++) begin
          res_d[g] = cat[g+WordGranules];
        end
        res_cnt_d = GranuleCountW'(total - (GranuleCountW + 1)'(WordGranules));
        gb_last   = in_final_q && (res_cnt_d == '0);
        flush_d   = in_final_q && (res_cnt_d != '0);
      end else begin
        for (int g = 0; g < ResGranules; g++) begin
          res_d[g] = cat[g];
        end
        res_cnt_d = GranuleCountW'(total);
        if (in_final_q) begin
          gb_emit   = 1'b1;
          gb_last   = 1'b1;
          gb_cnt_d  = GranuleCountW'(total);
          res_cnt_d = '0;
        end
      end
    end
  end

  // Bank reads, shared by the combine and the deinterleaver
  bank_addrs_t y_rd_addr;
  word_t       y_rd;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      if (d1_valid_q) begin
        y_rd_addr[b] = d1_addr_q[b];
      end else begin
        y_rd_addr[b] = y_ptr_q;
      end
      y_rd[b] = y_q[b][y_rd_addr[b]];
    end
  end

  // Combine
  logic  [BankW-1:0] y_xor;
  logic  [Banks-1:0] y_wr_en;
  word_t             y_wr_d;

  assign y_xor = hnd_tables_pkg::bank_xor(y_ptr_q);

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      logic [LaneW-1:0] lane;
      lane = LaneW'(b) ^ y_xor;
      y_wr_en[b] = gb_valid_q && (GranuleCountW'(lane >> GranuleW) < gb_cnt_q);
      if (mode_q == ModeRepeat) begin
        y_wr_d[b] = sat_add(y_rd[b], gb_word_q[lane]);
      end else begin
        y_wr_d[b] = gb_word_q[lane];
      end
    end
  end

  // Deinterleave stage 1: the bank that holds each lane's LLR and the word each bank
  // reads. Lane l of output word w takes y[(v << s) | (l mod 2^s)], where v is the slot
  // of sub-block (16w + l) >> s.
  lane_banks_t lane_bank_d;
  bank_addrs_t bank_addr_d;

  always_comb begin
    logic [Lanes-1:0][ChWordW-1:0] source_word;
    for (int l = 0; l < Lanes; l++) begin
      logic [NMaxLog-1:0] position;
      logic [  LaneW-1:0] offset;
      logic [NMaxLog-1:0] source;
      position = {out_word_q, LaneW'(l)};
      offset = position[LaneW-1:0] & LaneW'((1 << shift_q) - 1);
      source = (NMaxLog'(SubblockInv[SubBlockW'(position>>shift_q)]) << shift_q) | NMaxLog'(offset);
      source_word[l] = source[NMaxLog-1:LaneW];
      lane_bank_d[l] = source[LaneW-1:0] ^ hnd_tables_pkg::bank_xor(source_word[l]);
    end

    // Exactly one lane names each bank, so an OR of the matches is enough
    for (int b = 0; b < Banks; b++) begin
      bank_addr_d[b] = '0;
      for (int l = 0; l < Lanes; l++) begin
        if (lane_bank_d[l] == BankW'(b)) begin
          bank_addr_d[b] |= source_word[l];
        end
      end
    end
  end

  // Deinterleave stage 3: each lane picks its bank
  word_t out_d;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      out_d[l] = d2_llr_q[d2_bank_q[l]];
    end
  end

  // States
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (cjob_fire) begin
          state_d = StSetup;
        end
      end
      StSetup: state_d = StRead;
      StRead: begin
        if (rd_last) begin
          state_d = StDrain;
        end
      end
      StDrain: begin
        if (combine_done_q) begin
          state_d = StChoose;
        end
      end
      StChoose: begin
        if (eng_found) begin
          state_d = StWrite;
        end
      end
      StWrite: begin
        if (out_word_q == word_mask_q) begin
          state_d = StFlush;
        end
      end
      StFlush: begin
        if (done_q) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
    if (abort) begin
      state_d = StIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      rd_pending_q   <= 1'b0;
      rd_cce_q       <= '0;
      rd_beat_q      <= '0;
      in_valid_q     <= 1'b0;
      res_cnt_q      <= '0;
      flush_q        <= 1'b0;
      gb_valid_q     <= 1'b0;
      combine_done_q <= 1'b0;
      y_ptr_q        <= '0;
      out_word_q     <= '0;
      d1_valid_q     <= 1'b0;
      d2_valid_q     <= 1'b0;
      wr_valid_q     <= 1'b0;
      done_q         <= 1'b0;
      eng_q          <= '0;
      buf_q          <= 1'b0;
    end else begin
      state_q <= state_d;

      // Read issue
      rd_pending_q <= store_rd_en_o;
      if (state_q == StSetup) begin
        rd_cce_q  <= '0;
        rd_beat_q <= '0;
      end else if (store_rd_en_o) begin
        if (rd_beat_q == BeatW'(CceBeats - 1)) begin
          rd_beat_q <= '0;
          rd_cce_q  <= rd_cce_q + CceIdxW'(1);
        end else begin
          rd_beat_q <= rd_beat_q + BeatW'(1);
        end
      end

      // Input register and gearbox
      in_valid_q <= rd_pending_q && !abort && (state_q == StRead || state_q == StDrain);
      if (state_q == StSetup) begin
        res_cnt_q <= (mode_q == ModePuncture) ? GranuleCountW'(gap[3:2]) : '0;
        flush_q   <= 1'b0;
      end else begin
        res_cnt_q <= res_cnt_d;
        flush_q   <= flush_d && !abort;
      end
      gb_valid_q <= gb_emit && !abort && (state_q == StRead || state_q == StDrain);

      // Combine pointer
      if (state_q == StSetup) begin
        y_ptr_q        <= (mode_q == ModePuncture) ? gap[NMaxLog-1:4] : '0;
        combine_done_q <= 1'b0;
      end else if (gb_valid_q) begin
        y_ptr_q <= (y_ptr_q + ChWordW'(1)) & word_mask_q;
        if (gb_final_q) begin
          combine_done_q <= 1'b1;
        end
      end

      // Engine choice and write-out
      if (state_q == StChoose && eng_found) begin
        eng_q      <= eng_pick;
        buf_q      <= eng_load_buf_i[eng_pick];
        out_word_q <= '0;
      end else if (state_q == StWrite) begin
        out_word_q <= out_word_q + ChWordW'(1);
      end
      d1_valid_q <= (state_q == StWrite) && !abort;
      d2_valid_q <= d1_valid_q && !abort;
      wr_valid_q <= d2_valid_q && !abort;
      done_q     <= wr_valid_q && wr_last_q && !abort;
    end
  end

  // Job geometry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q     <= ShiftReset;
      word_mask_q <= WordMaskReset;
      mode_q      <= ModeReset;
      cces_q      <= CcesReset;
    end else begin
      if (state_q == StSetup) begin
        word_mask_q <= ChWordW'((WideW'(1) << (job_q.n_log - 4'($clog2(Lanes)))) - WideW'(1));
      end
      if (cjob_fire) begin
        shift_q <= ShiftW'(cjob_i.n_log - 4'(NMinLog));
        mode_q  <= cjob_i.mode;
        cces_q  <= CceIdxW'(al_cces(cjob_i.job.al));
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (cjob_fire) begin
      job_q <= cjob_i;
    end

    rd_short_q <= rd_beat_q == BeatW'(CceBeats - 1);
    rd_final_q <= rd_last;
    in_q       <= in_d;
    in_short_q <= rd_short_q;
    in_final_q <= rd_final_q;
    if (state_q == StSetup) begin
      res_q <= '0;
    end else begin
      res_q <= res_d;
    end

    gb_final_q <= gb_last;
    gb_cnt_q   <= gb_cnt_d;
    for (int g = 0; g < WordGranules; g++) begin
      gb_word_q[g*Granule+:Granule] <= flush_q ? ((g < ResGranules) ? res_q[g] : '0) : cat[g];
    end

    // Combine buffer: 0 for repetition and puncturing, +127 for shortening
    for (int b = 0; b < Banks; b++) begin
      if (state_q == StSetup) begin
        for (int w = 0; w < ChWords; w++) begin
          y_q[b][w] <= (mode_q == ModeShorten) ? LlrW'(LlrMax) : '0;
        end
      end else if (y_wr_en[b]) begin
        y_q[b][y_ptr_q] <= y_wr_d[b];
      end
    end

    // Deinterleave pipeline
    d1_bank_q   <= lane_bank_d;
    d1_addr_q   <= bank_addr_d;
    d1_word_q   <= out_word_q;
    d1_last_q   <= out_word_q == word_mask_q;
    d2_bank_q   <= d1_bank_q;
    d2_llr_q    <= y_rd;
    d2_word_q   <= d1_word_q;
    d2_last_q   <= d1_last_q;
    wr_q.buffer <= buf_q;
    wr_q.word   <= d2_word_q;
    wr_q.llr    <= out_d;
    wr_last_q   <= d2_last_q;
  end

  // Outputs; nothing leaves in the abort cycle
  always_comb begin
    chbuf_wr_valid_o        = '0;
    load_done_o             = '0;
    chbuf_wr_valid_o[eng_q] = wr_valid_q && !abort;
    load_done_o[eng_q]      = done_q && !abort;
  end

  assign chbuf_wr_o = wr_q;
  assign load_buf_o = buf_q;
  assign load_job_o = job_q;
  // Reads stop in the abort cycle, so none is outstanding once the state is idle
  assign idle_o     = state_q == StIdle;

  // Handshakes; an abort may drop the offered job
  `HND_ASSERT(CjobHold_A, cjob_valid_i && !cjob_ready_o && !abort |=> abort || cjob_valid_i)
  `HND_ASSERT(CjobStable_A, cjob_valid_i && !cjob_ready_o && !abort |=> abort || $stable(cjob_i))
  `HND_ASSERT_KNOWN(CjobReadyKnown_A, cjob_ready_o)
  `HND_ASSERT_KNOWN(ReadKnown_A, store_rd_en_o)
  `HND_ASSERT_KNOWN(WriteKnown_A, chbuf_wr_valid_o)
  `HND_ASSERT_KNOWN(DoneKnown_A, load_done_o)
  `HND_ASSERT_KNOWN(IdleKnown_A, idle_o)
  `HND_ASSERT_ONEHOT0(WriteOneEngine_A, chbuf_wr_valid_o)
  `HND_ASSERT_ONEHOT0(DoneOneEngine_A, load_done_o)

  // Invariants
  `HND_ASSERT(
      JobGeometry_A,
      state_q == StSetup |-> job_q.job.e == al_e_bits(job_q.job.al
      ) && job_q.job.al <= 3'(Al16) && job_q.n_log >= 4'(NMinLog) && job_q.n_log <= 4'(NMaxLog))
  `HND_ASSERT(ChooseFree_A, state_q == StChoose && eng_found |-> eng_free_bufs_i[eng_pick] != '0)
  `HND_ASSERT(IdleQuiet_A, idle_o |-> !store_rd_en_o && !(|chbuf_wr_valid_o) && !(|load_done_o))
  `HND_ASSERT(WriteInRange_A, |chbuf_wr_valid_o |-> wr_q.word <= word_mask_q)
  `HND_ASSERT(CombineInRange_A, gb_valid_q |-> (y_ptr_q & ~word_mask_q) == '0)
  `HND_ASSERT(NoInputWhileFlush_A, flush_q |-> !in_valid_q)
  `HND_ASSERT(SharedBankRead_A, gb_valid_q |-> !d1_valid_q)

endmodule
