// Result writer
//
// Engine result beats and status requests are taken round robin into a short command
// queue. A match that its engine accepted becomes a 64-byte descriptor, a status
// record a 16-byte record, and both are written to their rings over AXI4 in queue order.
// Retires and slot ends take the same queue and then wait in the burst tracker behind
// every burst issued before them, so they fire only once those bursts have their B
// responses. A record that finds its ring full is dropped instead of waiting.
module hnd_result
  import hnd_pkg::*;
#(
    parameter int unsigned NumEngines = DefaultNumEngines,
    parameter bit          EarlyTerm  = DefaultEarlyTerm
) (
    input logic clk_i,
    input logic rst_ni,

    input ctrl_t ctrl_i,

    // Engine results
    input  logic     [NumEngines-1:0] res_valid_i,
    output logic     [NumEngines-1:0] res_ready_o,
    input  eng_res_t [NumEngines-1:0] res_i,

    // Status requests
    input  logic      stat_valid_i,
    output logic      stat_ready_o,
    input  stat_req_t stat_i,

    // Retire to the scheduler
    output logic    retire_valid_o,
    output retire_t retire_o,

    // AXI4 write master
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic                m_axi_wlast_o,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    input  logic [         1:0] m_axi_bresp_i,

    // Ring write indices
    output logic [RingIdxW-1:0] desc_wr_idx_o,
    output logic [RingIdxW-1:0] stat_wr_idx_o,

    // Interrupt events
    output logic evt_slot_done_o,
    output logic evt_desc_written_o,
    output logic evt_desc_ovf_o,
    output logic evt_stat_ovf_o,
    output logic evt_bus_err_o
);

  `include "hnd_assert.svh"

  // Sources: engines first, status last
  localparam int unsigned NumSources = NumEngines + 1;
  localparam int unsigned StatSource = NumEngines;
  localparam int unsigned EngineW = (NumEngines > 1) ? $clog2(NumEngines) : 1;

  // Queue depths
  localparam int unsigned CmdDepth = 2;
  localparam int unsigned WrecDepth = 2;
  localparam int unsigned TrackDepth = 8;
  localparam int unsigned BurstCountW = $clog2(AxiMaxOutstanding + 1);

  // Ring record sizes in address bits
  localparam int unsigned DescShift = $clog2(DescBytes);
  localparam int unsigned StatShift = $clog2(StatBytes);

  if (NumEngines < 1 || NumEngines > 2) begin : gen_bad_engines
    $error("hnd_result: NumEngines must be 1 or 2");
  end

  localparam int unsigned CmdDataW = $bits(desc_info_t);

  typedef enum logic [1:0] {
    CmdDesc    = 2'd0,
    CmdStat    = 2'd1,
    CmdRetire  = 2'd2,
    CmdSlotEnd = 2'd3
  } cmd_kind_e;

  typedef struct packed {
    cmd_kind_e           kind;
    logic [EngineW-1:0]  engine;
    logic [CmdDataW-1:0] data;
  } cmd_t;

  // One record waiting for its W beats
  typedef struct packed {
    logic                is_desc;
    logic [CmdDataW-1:0] data;
  } wrec_t;

  typedef enum logic [1:0] {
    TrackBurst   = 2'd0,
    TrackRetire  = 2'd1,
    TrackSlotEnd = 2'd2
  } track_kind_e;

  // Burst tracker entry, in issue order
  typedef struct packed {
    track_kind_e kind;
    retire_t     retire;
  } track_t;

  // Input arbitration
  logic                                live_q;
  logic [NumSources-1:0]               request;
  logic [NumSources-1:0]               last_grant_q;
  logic [NumSources-1:0]               above_last;
  logic [NumSources-1:0]               request_above;
  logic [NumSources-1:0]               grant;
  logic                                take;

  logic                                cmd_push;
  cmd_t                                cmd_in;
  logic                                cmd_pop;
  cmd_t                                cmd_head;
  logic                                cmd_empty;
  logic                                cmd_full;

  logic [NumEngines-1:0][NumKinds-1:0] detected_q;
  logic [NumEngines-1:0][NumKinds-1:0] detected_d;

  // The ready outputs stay low until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_comb begin
    request = '0;
    request[NumEngines-1:0] = res_valid_i;
    request[StatSource] = stat_valid_i;
  end

  // Round robin over the sources
  assign above_last = ~(last_grant_q | (last_grant_q - 1'b1));
  assign request_above = request & above_last;
  assign grant         = (request_above != '0) ? (request_above & (~request_above + 1'b1))
                                               : (request & (~request + 1'b1));
  assign take = live_q && !cmd_full && (request != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q <= NumSources'(1) << (NumSources - 1);
    end else if (take) begin
      last_grant_q <= grant;
    end
  end

  always_comb begin
    res_ready_o  = '0;
    stat_ready_o = 1'b0;
    if (take) begin
      res_ready_o  = grant[NumEngines-1:0];
      stat_ready_o = grant[StatSource];
    end
  end

  // Granted engine beat
  logic       [EngineW-1:0] sel_engine;
  eng_res_t                 sel_res;
  logic       [   AMax-1:0] sel_payload;
  logic                     sel_pass;
  desc_info_t               sel_desc;
  retire_t                  sel_retire;

  always_comb begin
    sel_engine = '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (grant[e]) begin
        sel_engine = EngineW'(e);
      end
    end
  end

  // The engine judged the margin against the MARGIN_THRESH it latched with the job. We
  // follow its flag, because a threshold written since then could contradict the
  // engine's choice not to escalate and leave the job with no result at all.
  assign sel_res  = res_i[sel_engine];
  assign sel_pass = sel_res.accept;

  // Payload bits past A are not part of the payload
  always_comb begin
    for (int i = 0; i < AMax; i++) begin
      sel_payload[i] = sel_res.payload[i] && (SizeW'(i) < sel_res.job.a);
    end
  end

  always_comb begin
    sel_desc            = '0;
    sel_desc.job        = sel_res.job.job;
    sel_desc.slot       = sel_res.job.slot;
    sel_desc.entry      = sel_res.job.entry;
    sel_desc.carrier    = sel_res.job.carrier;
    sel_desc.first_cce  = sel_res.job.first_cce;
    sel_desc.al         = sel_res.job.al;
    sel_desc.a          = sel_res.job.a;
    sel_desc.kind       = sel_res.match_kind;
    sel_desc.rnti_idx   = sel_res.rnti_idx;
    sel_desc.rnti       = sel_res.rnti;
    sel_desc.metric     = sel_res.metric;
    sel_desc.margin     = sel_res.margin;
    sel_desc.path       = sel_res.path;
    sel_desc.cycles     = sel_res.cycles;
    sel_desc.et_enabled = sel_res.et_enabled;
    sel_desc.list       = sel_res.list;
    sel_desc.al_enabled = sel_res.al_enabled;
    sel_desc.escalated  = sel_res.escalated;
    sel_desc.payload    = sel_payload;
  end

  // Outcome of a job whose done beat is granted, for each kind of entry
  always_comb begin
    sel_retire           = '0;
    sel_retire.job       = sel_res.job.job;
    sel_retire.lost_desc = '0;
    sel_retire.escalated = sel_res.escalated;
    sel_retire.screened  = 1'b0;
    for (int k = 0; k < NumKinds; k++) begin
      if (detected_q[sel_engine][k]) begin
        sel_retire.outcome[k] = OutDetected;
      end else if (sel_res.early) begin
        sel_retire.outcome[k] = OutEarlyTerm;
      end else begin
        sel_retire.outcome[k] = OutNotDetected;
      end
    end
  end

  // Command queue input
  always_comb begin
    cmd_push   = 1'b0;
    cmd_in     = '0;
    detected_d = detected_q;
    if (take) begin
      if (grant[StatSource]) begin
        cmd_push    = 1'b1;
        cmd_in.kind = (stat_i.kind == StatRecord) ? CmdStat : CmdSlotEnd;
        cmd_in.data = CmdDataW'(stat_i.rec);
      end else begin
        cmd_in.engine = sel_engine;
        if (sel_res.kind == ResMatch) begin
          cmd_push    = sel_pass;
          cmd_in.kind = CmdDesc;
          cmd_in.data = sel_desc;
          if (sel_pass) begin
            detected_d[sel_engine][sel_res.match_kind] = 1'b1;
          end
        end else begin
          cmd_push    = 1'b1;
          cmd_in.kind = CmdRetire;
          cmd_in.data = CmdDataW'(sel_retire);
          detected_d[sel_engine] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detected_q <= '0;
    end else begin
      detected_q <= detected_d;
    end
  end

  hnd_fifo #(
      .Width($bits(cmd_t)),
      .Depth(CmdDepth)
  ) u_cmd_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (cmd_push),
      .data_i (cmd_in),
      .pop_i  (cmd_pop),
      .head_o (cmd_head),
      .empty_o(cmd_empty),
      .full_o (cmd_full)
  );

  // Ring check and issue
  logic       [   RingIdxW-1:0]               desc_wr_q;
  logic       [   RingIdxW-1:0]               stat_wr_q;
  logic       [   RingIdxW-1:0]               desc_alloc_q;
  logic       [   RingIdxW-1:0]               stat_alloc_q;
  logic       [   RingIdxW-1:0]               desc_fill;
  logic       [   RingIdxW-1:0]               stat_fill;
  logic                                       desc_full;
  logic                                       stat_full;
  logic       [   RingIdxW-1:0]               desc_mask;
  logic       [   RingIdxW-1:0]               stat_mask;
  logic       [   AxiAddrW-1:0]               desc_addr;
  logic       [   AxiAddrW-1:0]               stat_addr;

  logic                                       awvalid_q;
  logic       [   AxiAddrW-1:0]               awaddr_q;
  logic                                       aw_desc_q;
  logic                                       aw_handshake;
  logic                                       aw_free;

  logic                                       wrec_push;
  wrec_t                                      wrec_in;
  logic                                       wrec_pop;
  wrec_t                                      wrec_head;
  logic                                       wrec_empty;
  logic                                       wrec_full;

  logic                                       track_push;
  track_t                                     track_in;
  logic                                       track_pop;
  track_t                                     track_head;
  logic                                       track_empty;
  logic                                       track_full;

  logic       [BurstCountW-1:0]               bursts_q;
  logic                                       b_handshake;

  logic       [ NumEngines-1:0][NumKinds-1:0] lost_q;
  logic       [ NumEngines-1:0][NumKinds-1:0] lost_d;

  logic                                       head_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  desc_info_t                                 head_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       head_is_rec;
  logic                                       head_is_desc;
  logic                                       head_full;
  logic                                       issue;
  logic                                       drop;
  logic                                       pass_marker;

  // The alloc index counts a record from the cycle it enters the AW register, so the
  // next record of the same ring is checked against the index it will really get.
  assign desc_fill = desc_alloc_q - ctrl_i.desc_rd_idx;
  assign stat_fill = stat_alloc_q - ctrl_i.stat_rd_idx;
  assign desc_full = (desc_fill >> ctrl_i.desc_size_log) != '0;
  assign stat_full = (stat_fill >> ctrl_i.stat_size_log) != '0;

  // Record addresses
  assign desc_mask = ~({RingIdxW{1'b1}} << ctrl_i.desc_size_log);
  assign stat_mask = ~({RingIdxW{1'b1}} << ctrl_i.stat_size_log);
  assign desc_addr = {ctrl_i.desc_base[AxiAddrW-1:DescShift], DescShift'(0)}
                   + AxiAddrW'({desc_alloc_q & desc_mask, DescShift'(0)});
  assign stat_addr = {ctrl_i.stat_base[AxiAddrW-1:StatShift], StatShift'(0)}
                   + AxiAddrW'({stat_alloc_q & stat_mask, StatShift'(0)});

  // Queue head
  assign head_valid = !cmd_empty;
  assign head_desc = desc_info_t'(cmd_head.data);
  assign head_is_desc = (cmd_head.kind == CmdDesc);
  assign head_is_rec = (cmd_head.kind == CmdDesc) || (cmd_head.kind == CmdStat);
  assign head_full = head_is_desc ? desc_full : stat_full;

  assign aw_handshake = awvalid_q && m_axi_awready_i;
  assign aw_free = !awvalid_q || m_axi_awready_i;

  assign issue = head_valid && head_is_rec && !head_full && aw_free && !wrec_full &&
                 !track_full && (bursts_q < BurstCountW'(AxiMaxOutstanding));
  assign drop = head_valid && head_is_rec && head_full;
  assign pass_marker = head_valid && !head_is_rec && !track_full;
  assign cmd_pop = issue || drop || pass_marker;

  // Lost descriptors per engine job
  always_comb begin
    lost_d = lost_q;
    if (drop && head_is_desc) begin
      lost_d[cmd_head.engine][head_desc.kind] = 1'b1;
    end
    if (pass_marker && (cmd_head.kind == CmdRetire)) begin
      lost_d[cmd_head.engine] = '0;
    end
  end

  // AW register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
      awaddr_q  <= '0;
      aw_desc_q <= 1'b0;
    end else if (issue) begin
      awvalid_q <= 1'b1;
      awaddr_q  <= head_is_desc ? desc_addr : stat_addr;
      aw_desc_q <= head_is_desc;
    end else if (aw_handshake) begin
      awvalid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid_o = awvalid_q;
  assign m_axi_awaddr_o  = awaddr_q;
  assign m_axi_awlen_o   = aw_desc_q ? 8'(DescBeats - 1) : 8'd0;

  // Ring indices and per-engine lost flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_wr_q    <= '0;
      stat_wr_q    <= '0;
      desc_alloc_q <= '0;
      stat_alloc_q <= '0;
      lost_q       <= '0;
    end else begin
      if (issue && head_is_desc) begin
        desc_alloc_q <= desc_alloc_q + 1'b1;
      end
      if (issue && !head_is_desc) begin
        stat_alloc_q <= stat_alloc_q + 1'b1;
      end
      if (aw_handshake && aw_desc_q) begin
        desc_wr_q <= desc_wr_q + 1'b1;
      end
      if (aw_handshake && !aw_desc_q) begin
        stat_wr_q <= stat_wr_q + 1'b1;
      end
      lost_q <= lost_d;
    end
  end

  assign desc_wr_idx_o   = desc_wr_q;
  assign stat_wr_idx_o   = stat_wr_q;

  // Records waiting for W
  assign wrec_push       = issue;
  assign wrec_in.is_desc = head_is_desc;
  assign wrec_in.data    = cmd_head.data;

  // is_desc is the top bit of an entry and has a reset, because the W beats decode it
  // also while the FIFO is empty.
  hnd_fifo #(
      .Width ($bits(wrec_t)),
      .Depth (WrecDepth),
      .ResetW(1)
  ) u_wrec_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (wrec_push),
      .data_i (wrec_in),
      .pop_i  (wrec_pop),
      .head_o (wrec_head),
      .empty_o(wrec_empty),
      .full_o (wrec_full)
  );

  // Bursts and markers in issue order
  always_comb begin
    track_push = issue || pass_marker;
    track_in   = '0;
    if (issue) begin
      track_in.kind = TrackBurst;
    end else if (cmd_head.kind == CmdRetire) begin
      track_in.kind             = TrackRetire;
      track_in.retire           = retire_t'(cmd_head.data[$bits(retire_t)-1:0]);
      track_in.retire.lost_desc = lost_q[cmd_head.engine];
    end else begin
      track_in.kind = TrackSlotEnd;
    end
  end

  hnd_fifo #(
      .Width($bits(track_t)),
      .Depth(TrackDepth)
  ) u_track_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (track_push),
      .data_i (track_in),
      .pop_i  (track_pop),
      .head_o (track_head),
      .empty_o(track_empty),
      .full_o (track_full)
  );

  // W beats
  hnd_result_beats #(
      .EarlyTerm(EarlyTerm)
  ) u_beats (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rec_valid_i   (!wrec_empty),
      .rec_ready_o   (wrec_pop),
      .rec_is_desc_i (wrec_head.is_desc),
      .rec_i         (desc_info_t'(wrec_head.data)),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_wdata_o (m_axi_wdata_o),
      .m_axi_wlast_o (m_axi_wlast_o)
  );

  // B responses, retires and events
  // A response is taken whenever a burst awaits one, also while a marker holds the
  // tracker head, and waits in resp_q until its burst reaches the head.
  logic                   track_is_burst;
  logic                   burst_done;
  logic [BurstCountW-1:0] resp_q;
  logic                   resp_desc;
  logic                   resp_empty;
  logic                   resp_full;

  // Ring of each burst that waits for its response, for the written event
  hnd_fifo #(
      .Width(1),
      .Depth(AxiMaxOutstanding)
  ) u_resp_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (issue),
      .data_i (head_is_desc),
      .pop_i  (b_handshake),
      .head_o (resp_desc),
      .empty_o(resp_empty),
      .full_o (resp_full)
  );

  assign track_is_burst = !track_empty && (track_head.kind == TrackBurst);
  assign m_axi_bready_o = (bursts_q != '0);
  assign b_handshake    = m_axi_bvalid_i && m_axi_bready_o;
  assign burst_done     = track_is_burst && ((resp_q != '0) || b_handshake);
  assign track_pop      = burst_done || (!track_empty && !track_is_burst);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
    end else if (issue && !b_handshake) begin
      bursts_q <= bursts_q + 1'b1;
    end else if (b_handshake && !issue) begin
      bursts_q <= bursts_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_q <= '0;
    end else if (b_handshake && !burst_done) begin
      resp_q <= resp_q + 1'b1;
    end else if (burst_done && !b_handshake) begin
      resp_q <= resp_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_o     <= 1'b0;
      retire_o           <= '0;
      evt_slot_done_o    <= 1'b0;
      evt_desc_written_o <= 1'b0;
      evt_bus_err_o      <= 1'b0;
      evt_desc_ovf_o     <= 1'b0;
      evt_stat_ovf_o     <= 1'b0;
    end else begin
      retire_valid_o     <= !track_empty && (track_head.kind == TrackRetire);
      evt_slot_done_o    <= !track_empty && (track_head.kind == TrackSlotEnd);
      evt_desc_written_o <= b_handshake && resp_desc;
      evt_bus_err_o      <= b_handshake && m_axi_bresp_i[1];
      evt_desc_ovf_o     <= drop && head_is_desc;
      evt_stat_ovf_o     <= drop && !head_is_desc;
      if (!track_empty && (track_head.kind == TrackRetire)) begin
        retire_o <= track_head.retire;
      end
    end
  end

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.enable, ctrl_i.et_enable, m_axi_bresp_i[0]};

  logic unused_live;
  assign unused_live = ^{ctrl_i.al_enable, ctrl_i.margin_thresh, ctrl_i.screen_enable};

  // Checks

  // Handshakes
  for (genvar e = 0; e < NumEngines; e++) begin : gen_res_checks
    `HND_ASSERT_HANDSHAKE(a_res, res_valid_i[e], res_ready_o[e], res_i[e])
  end
  `HND_ASSERT_HANDSHAKE(a_stat, stat_valid_i, stat_ready_o, stat_i)
  `HND_ASSERT_HANDSHAKE(a_aw, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awaddr_o, m_axi_awlen_o})
  `HND_ASSERT_HANDSHAKE(a_w, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o})
  `HND_ASSERT_ONEHOT0(a_grant_onehot, {res_ready_o, stat_ready_o})
  `HND_ASSERT_KNOWN(a_known_valids, {
                    m_axi_awvalid_o, m_axi_wvalid_o, m_axi_bready_o, retire_valid_o})

  // Index bookkeeping
  `HND_ASSERT(a_desc_alloc, desc_alloc_q == desc_wr_q + RingIdxW'(awvalid_q && aw_desc_q))
  `HND_ASSERT(a_stat_alloc, stat_alloc_q == stat_wr_q + RingIdxW'(awvalid_q && !aw_desc_q))
  `HND_ASSERT(a_bursts_max, bursts_q <= BurstCountW'(AxiMaxOutstanding))
  `HND_ASSERT(a_resp_for_burst, resp_q != '0 |-> !track_empty)
  `HND_ASSERT(a_resp_fifo_count, resp_empty == (bursts_q == '0))
  `HND_ASSERT(a_resp_fifo_room, issue |-> !resp_full)
  `HND_ASSERT(a_issue_exclusive, $onehot0({issue, drop, pass_marker}))

`ifndef SYNTHESIS
  // Outstanding bursts at the ports
  logic [BurstCountW-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + BurstCountW'(aw_handshake) - BurstCountW'(b_handshake);
    end
  end

  `HND_ASSERT(a_outstanding_max, outstanding_q <= BurstCountW'(AxiMaxOutstanding))
  `HND_ASSERT(a_b_needs_burst, b_handshake |-> (outstanding_q != '0))

  // Burst lengths as issued, checked against wlast
  logic            w_handshake;
  logic [3:0][1:0] shadow_len_q;
  logic [1:0]      shadow_wr_q;
  logic [1:0]      shadow_rd_q;
  logic [1:0]      shadow_beat_q;

  assign w_handshake = m_axi_wvalid_o && m_axi_wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_len_q  <= '0;
      shadow_wr_q   <= '0;
      shadow_rd_q   <= '0;
      shadow_beat_q <= '0;
    end else begin
      if (issue) begin
        shadow_len_q[shadow_wr_q] <= head_is_desc ? 2'(DescBeats - 1) : 2'd0;
        shadow_wr_q <= shadow_wr_q + 1'b1;
      end
      if (w_handshake) begin
        if (m_axi_wlast_o) begin
          shadow_rd_q   <= shadow_rd_q + 1'b1;
          shadow_beat_q <= '0;
        end else begin
          shadow_beat_q <= shadow_beat_q + 1'b1;
        end
      end
    end
  end

  `HND_ASSERT(a_wlast,
              w_handshake |-> (m_axi_wlast_o == (shadow_beat_q == shadow_len_q[shadow_rd_q])))
  `HND_ASSERT(a_w_after_issue, m_axi_wvalid_o |-> (shadow_wr_q != shadow_rd_q))

  // Exactly one retire per accepted done beat
  logic [NumJobs-1:0] retire_owed_q;
  logic [NumJobs-1:0] done_taken;

  always_comb begin
    done_taken = '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (res_valid_i[e] && res_ready_o[e] && (res_i[e].kind == ResDone)) begin
        done_taken[res_i[e].job.job] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_owed_q <= '0;
    end else begin
      for (int j = 0; j < NumJobs; j++) begin
        if (done_taken[j]) begin
          retire_owed_q[j] <= 1'b1;
        end else if (retire_valid_o && (retire_o.job == JobW'(j))) begin
          retire_owed_q[j] <= 1'b0;
        end
      end
    end
  end

  `HND_ASSERT(a_retire_owed, retire_valid_o |-> retire_owed_q[retire_o.job])
  `HND_ASSERT(a_done_once, (done_taken & retire_owed_q) == '0)

  // Test plan cover points: the outcome of a decoded entry at each aggregation level
  logic record_taken;

  assign record_taken = stat_valid_i && stat_ready_o && (stat_i.kind == StatRecord) &&
      !stat_i.rec.not_walked && !stat_i.rec.invalid && !stat_i.rec.missing_cce;

  function automatic logic record_is(al_e al, outcome_e outcome);
    return record_taken && (stat_i.rec.al == al) && (stat_i.rec.outcome == outcome);
  endfunction

  `HND_COVER(Al1NotDetected_C, record_is(Al1, OutNotDetected))
  `HND_COVER(Al1Detected_C, record_is(Al1, OutDetected))
  `HND_COVER(Al1EarlyTerm_C, record_is(Al1, OutEarlyTerm))
  `HND_COVER(Al1Dropped_C, record_is(Al1, OutDropped))
  `HND_COVER(Al2NotDetected_C, record_is(Al2, OutNotDetected))
  `HND_COVER(Al2Detected_C, record_is(Al2, OutDetected))
  `HND_COVER(Al2EarlyTerm_C, record_is(Al2, OutEarlyTerm))
  `HND_COVER(Al2Dropped_C, record_is(Al2, OutDropped))
  `HND_COVER(Al4NotDetected_C, record_is(Al4, OutNotDetected))
  `HND_COVER(Al4Detected_C, record_is(Al4, OutDetected))
  `HND_COVER(Al4EarlyTerm_C, record_is(Al4, OutEarlyTerm))
  `HND_COVER(Al4Dropped_C, record_is(Al4, OutDropped))
  `HND_COVER(Al8NotDetected_C, record_is(Al8, OutNotDetected))
  `HND_COVER(Al8Detected_C, record_is(Al8, OutDetected))
  `HND_COVER(Al8EarlyTerm_C, record_is(Al8, OutEarlyTerm))
  `HND_COVER(Al8Dropped_C, record_is(Al8, OutDropped))
  `HND_COVER(Al16NotDetected_C, record_is(Al16, OutNotDetected))
  `HND_COVER(Al16Detected_C, record_is(Al16, OutDetected))
  `HND_COVER(Al16EarlyTerm_C, record_is(Al16, OutEarlyTerm))
  `HND_COVER(Al16Dropped_C, record_is(Al16, OutDropped))

  // A record written at ring position 0 after a full lap
  `HND_COVER(DescRingWrap_C,
             issue && head_is_desc && ((desc_alloc_q & desc_mask) == '0) && (desc_alloc_q != '0))
  `HND_COVER(StatRingWrap_C,
             issue && !head_is_desc && ((stat_alloc_q & stat_mask) == '0) && (stat_alloc_q != '0))
`endif

endmodule
