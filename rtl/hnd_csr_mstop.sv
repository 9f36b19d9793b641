// Metric-stop register file, gate and screen thresholds and the engine read port
//
// We hold the class boundaries, the 20 stop tables, one screen threshold per table and, with
// the adaptive list, one gate threshold per table in flops. hnd_csr decodes the APB side and
// forwards every transfer here, and we answer from our own flops in the access phase with the
// hit, the refusal of a write outside CFG_IDLE and the read data sampled in the setup phase.
// Both engines share one read port: a request is granted in its own cycle unless the other
// engine asks in the same cycle (engine 0 goes first), the granted level and K are
// registered, and in the next cycle the class is found from the boundaries and the job's
// table with its gate entry is offered to that engine alone. The screen thresholds and the
// boundaries go to the scheduler as plain wires, since they only change while it is idle.
module hnd_csr_mstop
  import hnd_pkg::*;
#(
    parameter int unsigned NumEngines = DefaultNumEngines,
    parameter bit EarlyTerm = DefaultEarlyTerm,
    parameter bit AdaptiveList = DefaultAdaptiveList
) (
    input logic clk_i,
    input logic rst_ni,

    // Register access from hnd_csr, answered one cycle later
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // Engine read port
    input  logic        [NumEngines-1:0] req_valid_i,
    input  mstop_req_t  [NumEngines-1:0] req_i,
    output logic        [NumEngines-1:0] gnt_o,
    output logic        [NumEngines-1:0] rsp_valid_o,
    output mstop_copy_t                  rsp_o,

    // Some engine holds a job
    input logic engines_busy_i,

    // Static screen configuration for the scheduler
    output screen_file_t  screen_thresh_o,
    output mstop_bounds_t bounds_o
);

  `include "hnd_assert.svh"

  localparam int unsigned WordW = ApbAddrW - 2;
  localparam int unsigned EngineW = (NumEngines > 1) ? $clog2(NumEngines) : 1;
  localparam int unsigned OddLsb = 16;
  localparam int unsigned BoundW = KW;

  // Word layout: one word of boundaries, then a window per table with its gate at GateField
  // and its screen threshold at ScreenField
  localparam logic [WordW-1:0] BoundsWord = RegMstopBounds[ApbAddrW-1:2];
  localparam int unsigned TableFirst = int'(RegMstopTableBase[ApbAddrW-1:2]);
  localparam int unsigned TableWords = MstopTableStride / 4;
  localparam int unsigned TableFieldW = $clog2(TableWords);
  localparam int unsigned PairW = $clog2(MstopRegs);
  localparam int unsigned GateField = GateThreshOffset / 4;
  localparam int unsigned ScreenField = ScreenThreshOffset / 4;
  localparam int unsigned TableEnd = TableFirst + MstopTables * TableWords;

  localparam bit MapFits = (TableEnd <= (1 << WordW)) && (GateField >= MstopRegs) &&
      (GateField < TableWords) && (ScreenField >= MstopRegs) && (ScreenField < TableWords) &&
      (ScreenField != GateField);

  if (!MapFits) begin : gen_bad_map
    $error("hnd_csr_mstop: the table windows do not fit the register map");
  end

  typedef logic [ApbDataW-1:0] word_t;

  function automatic word_t merge(word_t old, word_t wdata, logic [ApbDataW/8-1:0] strb);
    word_t merged;
    for (int b = 0; b < ApbDataW / 8; b++) begin
      merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  // Address decode
  logic [      WordW-1:0] word;
  logic                   hit;
  logic                   bounds_hit;
  logic                   window_hit;
  logic                   table_hit;
  logic                   gate_hit;
  logic                   screen_hit;
  logic [      WordW-1:0] table_offset;
  logic [MstopIndexW-1:0] table_sel;
  logic [TableFieldW-1:0] table_field;
  logic [      PairW-1:0] pair_sel;

  assign word = reg_req_i.word;
  assign table_offset = word - WordW'(TableFirst);
  assign table_sel = MstopIndexW'(table_offset >> TableFieldW);
  assign table_field = table_offset[TableFieldW-1:0];
  assign pair_sel = table_field[PairW-1:0];
  assign bounds_hit = (word == BoundsWord);
  assign window_hit = (word >= WordW'(TableFirst)) && (word < WordW'(TableEnd));
  assign table_hit = window_hit && (table_field < TableFieldW'(MstopRegs));
  assign gate_hit = window_hit && (table_field == TableFieldW'(GateField));
  assign screen_hit = window_hit && (table_field == TableFieldW'(ScreenField));

  assign hit = bounds_hit || table_hit || gate_hit || screen_hit;

  // Register file
  mstop_file_t                                      file_q;
  mstop_bounds_t                                    bounds_q;
  logic          [MstopTables-1:0][MstopEntryW-1:0] gate;
  screen_file_t                                     screen_q;
  word_t                                            bounds_word;
  word_t                                            pair_word;
  word_t                                            gate_word;
  word_t                                            screen_word;
  word_t                                            rdata;
  word_t                                            merged;

  always_comb begin
    bounds_word = '0;
    for (int b = 0; b < MstopBounds; b++) begin
      bounds_word[BoundW*b+:BoundW] = bounds_q[b];
    end
  end

  always_comb begin
    pair_word = '0;
    pair_word[MstopEntryW-1:0] = file_q[table_sel][{pair_sel, 1'b0}];
    pair_word[OddLsb+:MstopEntryW] = file_q[table_sel][{pair_sel, 1'b1}];
  end

  always_comb begin
    gate_word = '0;
    gate_word[MstopEntryW-1:0] = gate[table_sel];
  end

  always_comb begin
    screen_word = '0;
    screen_word[EnergyW-1:0] = screen_q[table_sel];
  end

  always_comb begin
    rdata = '0;
    if (bounds_hit) begin
      rdata = bounds_word;
    end else if (table_hit) begin
      rdata = pair_word;
    end else if (gate_hit) begin
      rdata = gate_word;
    end else if (screen_hit) begin
      rdata = screen_word;
    end
  end

  assign merged = merge(rdata, reg_req_i.wdata, reg_req_i.wstrb);

  // Answer of a transfer, sampled in its setup phase
  logic  hit_q;
  logic  refused_q;
  word_t rdata_q;
  logic  wr_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q     <= 1'b0;
      refused_q <= 1'b0;
      rdata_q   <= '0;
    end else if (reg_req_i.capture) begin
      hit_q     <= hit;
      refused_q <= hit && reg_req_i.write && !reg_req_i.cfg_idle;
      rdata_q   <= reg_req_i.write ? '0 : rdata;
    end else begin
      hit_q     <= 1'b0;
      refused_q <= 1'b0;
      rdata_q   <= '0;
    end
  end

  assign reg_rsp_o.hit = hit_q;
  assign reg_rsp_o.err = refused_q;
  assign reg_rsp_o.rdata = rdata_q;

  // A write lands only when its setup phase found CFG_IDLE set for the access phase
  assign wr_en = reg_req_i.wr_en && !refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      file_q   <= MstopFileReset;
      bounds_q <= MstopBoundsReset;
      screen_q <= ScreenFileReset;
    end else if (wr_en) begin
      if (bounds_hit) begin
        for (int b = 0; b < MstopBounds; b++) begin
          bounds_q[b] <= merged[BoundW*b+:BoundW];
        end
      end
      if (table_hit) begin
        file_q[table_sel][{pair_sel, 1'b0}] <= merged[MstopEntryW-1:0];
        file_q[table_sel][{pair_sel, 1'b1}] <= merged[OddLsb+:MstopEntryW];
      end
      if (screen_hit) begin
        screen_q[table_sel] <= merged[EnergyW-1:0];
      end
    end
  end

  assign screen_thresh_o = screen_q;
  assign bounds_o = bounds_q;

  // Gate thresholds. Without the adaptive list the offsets stay mapped and read 0.
  if (AdaptiveList) begin : gen_gate
    logic [MstopTables-1:0][MstopEntryW-1:0] gate_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int t = 0; t < MstopTables; t++) begin
          gate_q[t] <= MstopEntryW'(GateResetEntries[t]);
        end
      end else if (wr_en && gate_hit) begin
        gate_q[table_sel] <= merged[MstopEntryW-1:0];
      end
    end

    assign gate = gate_q;
  end else begin : gen_no_gate
    assign gate = '0;
  end

  // Bits that no register field holds
  logic unused_merged;
  assign unused_merged = ^{merged[ApbDataW-1:OddLsb+MstopEntryW], merged[OddLsb-1:MstopEntryW]};

  // Read port, built with either feature because the gate entry also goes by the class
  if (EarlyTerm || AdaptiveList) begin : gen_port
    logic                         sel_valid_q;
    logic       [    EngineW-1:0] sel_engine_q;
    mstop_req_t                   sel_req_q;
    logic       [    EngineW-1:0] winner;
    logic       [MstopIndexW-1:0] index;

    // Fixed priority, lowest engine first
    always_comb begin
      gnt_o  = '0;
      winner = '0;
      for (int e = NumEngines - 1; e >= 0; e--) begin
        if (req_valid_i[e]) begin
          gnt_o  = NumEngines'(1) << e;
          winner = EngineW'(e);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sel_valid_q  <= 1'b0;
        sel_engine_q <= '0;
        sel_req_q    <= '0;
      end else begin
        sel_valid_q <= |req_valid_i;
        if (|req_valid_i) begin
          sel_engine_q <= winner;
          sel_req_q    <= req_i[winner];
        end
      end
    end

    assign index = mstop_index(sel_req_q.al, mstop_class(sel_req_q.k, bounds_q));
    assign rsp_o.steps = file_q[index];
    assign rsp_o.gate = gate[index];

    for (genvar e = 0; e < NumEngines; e++) begin : gen_rsp
      assign rsp_valid_o[e] = sel_valid_q && (sel_engine_q == EngineW'(e));
    end

    // Handshake at the engine ports: a request is held until its grant, no engine waits more
    // than one cycle, and the table comes in the cycle after the grant and in no other
    for (genvar e = 0; e < NumEngines; e++) begin : gen_port_checks
      `HND_ASSERT(a_req_held, (req_valid_i[e] && !gnt_o[e]) |=> req_valid_i[e] && gnt_o[e])
      `HND_ASSERT(a_req_stable, (req_valid_i[e] && !gnt_o[e]) |=> $stable(req_i[e]))
      `HND_ASSERT(a_rsp_after_grant, rsp_valid_o[e] == $past(gnt_o[e]))
    end
    `HND_ASSERT(a_one_grant, $onehot0(gnt_o))
    `HND_ASSERT(a_level_valid, sel_valid_q |-> sel_req_q.al < 3'(MstopLevels))
    `HND_COVER(c_both_ask, &req_valid_i)
  end else begin : gen_no_port
    assign gnt_o       = '0;
    assign rsp_valid_o = '0;
    assign rsp_o       = '0;

    logic unused_port;
    assign unused_port = ^{req_valid_i, req_i};
  end

  // The write gate above relies on the APB rule that an access phase follows its setup
  `HND_ASSERT(a_write_after_capture, reg_req_i.wr_en |-> $past(reg_req_i.capture))

  // hnd_csr ORs the answer into its APB outputs, so it must be quiet outside an access phase
  `HND_ASSERT(a_answer_quiet, !$past(reg_req_i.capture) |-> (reg_rsp_o == '0))

  // The file holds still while a job may still copy from it
  `HND_ASSERT(a_static_file, (wr_en && hit) |-> !engines_busy_i)
  `HND_ASSERT(a_static_hold, engines_busy_i |=> $stable(file_q) && $stable(bounds_q) && $stable
                             (gate) && $stable(screen_q))
  `HND_ASSERT(a_regions_apart, $onehot0({bounds_hit, table_hit, gate_hit, screen_hit}))

  // The scheduler reads the screen file and the boundaries at any time, so neither may change
  // unless CFG_IDLE was set for the access cycle of the write
  `HND_ASSERT(a_screen_static, !$past(reg_req_i.cfg_idle, 2) |-> $stable(screen_q) && $stable
                               (bounds_q))

endmodule
