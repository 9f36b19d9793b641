// Top-level testbench: runs one case file (+case=<file>) against hnd_top
module tb_top
  import hnd_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int unsigned NumEngines = DefaultNumEngines,
    parameter bit FastNodes = DefaultFastNodes,
    parameter bit EarlyTerm = DefaultEarlyTerm,
    parameter bit AdaptiveList = DefaultAdaptiveList
);

  import "DPI-C" function int unsigned tb_top_reg_offset(
    input string name,
    input int    i,
    input int    j
  );
  import "DPI-C" function int unsigned tb_top_id_value();

  localparam int unsigned NoOffset = 32'hFFFF_FFFF;
  localparam longint DefaultWatchdog = 4_000_000;
  localparam int PollGap = 24;
  localparam int StatusCfgIdleBit = 4;
  localparam int CtrlScreenEnableBit = 3;
  localparam longint IdleWaitLimit = 100_000;

  // ------------------------------------------------------------------
  // Clock, reset and cycle count
  // ------------------------------------------------------------------

  logic         clk;
  logic         rst_n;
  logic   [1:0] sync_q;
  logic         in_reset;
  logic         settling;
  longint       cycle;
  longint       watchdog_limit;
  int           script_line;
  string        script_command;
  bit           trace;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Our own view of the reset synchronizer: the block leaves reset on the second edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end
  assign in_reset = !sync_q[1];

  always_ff @(posedge clk) begin
    settling <= in_reset;
  end

  // Cycle of each port event, read at the clock edge that samples it. The counter moves
  // with a nonblocking update, so every process at that edge reads the same number.
  longint port_cycle = 0;

  always @(posedge clk) begin
    port_cycle <= port_cycle + 1;
  end

  initial begin
    cycle = 0;
    watchdog_limit = DefaultWatchdog;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > watchdog_limit) begin
        $fatal(1, "watchdog: case not finished after %0d cycles, at line %0d (%s)", watchdog_limit,
               script_line, script_command);
      end
    end
  end

  // ------------------------------------------------------------------
  // Design under test
  // ------------------------------------------------------------------

  logic                  s_axis_tvalid;
  logic                  s_axis_tready;
  logic [   StreamW-1:0] s_axis_tdata;
  logic [      CceW-1:0] s_axis_tuser;
  logic                  s_axis_tlast;
  logic                  slot_strobe;
  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [  ApbAddrW-1:0] apb_paddr;
  logic [  ApbDataW-1:0] apb_pwdata;
  logic [ApbDataW/8-1:0] apb_pstrb;
  logic [           2:0] apb_pprot;
  logic [  ApbDataW-1:0] apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [    AxiIdW-1:0] m_axi_awid;
  logic [  AxiAddrW-1:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [  AxiDataW-1:0] m_axi_wdata;
  logic [  AxiStrbW-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [    AxiIdW-1:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  irq;

  hnd_top #(
      .NumEngines(NumEngines),
      .FastNodes   (FastNodes),
      .EarlyTerm   (EarlyTerm),
      .AdaptiveList(AdaptiveList)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tuser_i (s_axis_tuser),
      .s_axis_tlast_i (s_axis_tlast),
      .slot_strobe_i  (slot_strobe),
      .apb_psel_i     (apb_psel),
      .apb_penable_i  (apb_penable),
      .apb_pwrite_i   (apb_pwrite),
      .apb_paddr_i    (apb_paddr),
      .apb_pwdata_i   (apb_pwdata),
      .apb_pstrb_i    (apb_pstrb),
      .apb_pprot_i    (apb_pprot),
      .apb_prdata_o   (apb_prdata),
      .apb_pready_o   (apb_pready),
      .apb_pslverr_o  (apb_pslverr),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_awid_o   (m_axi_awid),
      .m_axi_awaddr_o (m_axi_awaddr),
      .m_axi_awlen_o  (m_axi_awlen),
      .m_axi_awsize_o (m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awcache_o(m_axi_awcache),
      .m_axi_awprot_o (m_axi_awprot),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (m_axi_wready),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_bvalid_i (m_axi_bvalid),
      .m_axi_bready_o (m_axi_bready),
      .m_axi_bid_i    (m_axi_bid),
      .m_axi_bresp_i  (m_axi_bresp),
      .irq_o          (irq)
  );

  tb_top_checks u_checks (
      .clk_i          (clk),
      .in_reset_i     (in_reset),
      .settling_i     (settling),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_i(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tuser_i (s_axis_tuser),
      .s_axis_tlast_i (s_axis_tlast),
      .apb_psel_i     (apb_psel),
      .apb_penable_i  (apb_penable),
      .apb_pwrite_i   (apb_pwrite),
      .apb_paddr_i    (apb_paddr),
      .apb_pwdata_i   (apb_pwdata),
      .apb_pstrb_i    (apb_pstrb),
      .apb_prdata_i   (apb_prdata),
      .apb_pready_i   (apb_pready),
      .apb_pslverr_i  (apb_pslverr),
      .m_axi_awvalid_i(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_awid_i   (m_axi_awid),
      .m_axi_awaddr_i (m_axi_awaddr),
      .m_axi_awlen_i  (m_axi_awlen),
      .m_axi_awsize_i (m_axi_awsize),
      .m_axi_awburst_i(m_axi_awburst),
      .m_axi_awcache_i(m_axi_awcache),
      .m_axi_awprot_i (m_axi_awprot),
      .m_axi_wvalid_i (m_axi_wvalid),
      .m_axi_wready_i (m_axi_wready),
      .m_axi_wdata_i  (m_axi_wdata),
      .m_axi_wstrb_i  (m_axi_wstrb),
      .m_axi_wlast_i  (m_axi_wlast),
      .m_axi_bvalid_i (m_axi_bvalid),
      .m_axi_bready_i (m_axi_bready),
      .m_axi_bresp_i  (m_axi_bresp),
      .irq_i          (irq)
  );

  tb_top_cover u_cover (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .in_reset_i    (in_reset),
      .slot_strobe_i (slot_strobe),
      .apb_psel_i    (apb_psel),
      .apb_penable_i (apb_penable),
      .apb_pwrite_i  (apb_pwrite),
      .apb_paddr_i   (apb_paddr),
      .apb_pwdata_i  (apb_pwdata),
      .apb_prdata_i  (apb_prdata),
      .apb_pready_i  (apb_pready),
      .apb_pslverr_i (apb_pslverr),
      .m_axi_wvalid_i(m_axi_wvalid),
      .m_axi_wready_i(m_axi_wready),
      .m_axi_wdata_i (m_axi_wdata),
      .m_axi_wlast_i (m_axi_wlast)
  );

  // ------------------------------------------------------------------
  // Knobs and shared state
  // ------------------------------------------------------------------

  int aw_busy;
  int w_busy;
  int b_delay;
  int gap_pct;
  int apb_gap;
  bit aw_hold;
  int checks;
  bit strobe_by_stream;
  bit stream_paused;
  bit stream_strobe_due;
  bit stream_strobe_done;
  longint last_strobe_cycle;

  function automatic int chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // ------------------------------------------------------------------
  // AXI4 write slave with memory
  // ------------------------------------------------------------------

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    int                  len;
    longint              accepted;
  } aw_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic                last;
    longint              accepted;
  } w_t;

  typedef struct {
    longint     due;
    logic [1:0] resp;
  } b_t;

  logic   [AxiDataW-1:0] mem                  [longint];
  longint                mem_cycle            [longint];
  longint                mem_aw_cycle         [longint];
  longint                mem_w_cycle          [longint];
  aw_t                   aw_queue             [$];
  w_t                    w_queue              [$];
  b_t                    b_queue              [$];
  int                    outstanding;
  int                    slverr_left;
  int                    injected_total;
  int                    injected_since_clear;
  bit                    mem_flush;
  int                    w_open;

  function automatic bit bus_idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && b_queue.size() == 0 && outstanding == 0;
  endfunction

  initial begin
    m_axi_awready = 1'b0;
    m_axi_wready  = 1'b0;
    m_axi_bvalid  = 1'b0;
    m_axi_bresp   = 2'b00;
    m_axi_bid     = '0;
    outstanding   = 0;
    w_open        = 0;
    forever begin
      @(posedge clk);
      if (mem_flush) begin
        aw_queue.delete();
        w_queue.delete();
        b_queue.delete();
        outstanding = 0;
        w_open = 0;
        m_axi_bvalid  <= 1'b0;
        m_axi_awready <= 1'b0;
        m_axi_wready  <= 1'b0;
        continue;
      end

      // handshakes of this edge
      if (m_axi_awvalid && m_axi_awready) begin
        aw_queue.push_back('{addr: m_axi_awaddr, len: int'(m_axi_awlen), accepted: port_cycle});
        outstanding++;
        if (outstanding > AxiMaxOutstanding) begin
          $fatal(1, "%0d bursts outstanding, at most %0d allowed", outstanding, AxiMaxOutstanding);
        end
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_queue.push_back('{data: m_axi_wdata, last: m_axi_wlast, accepted: port_cycle});
        w_open = m_axi_wlast ? 0 : w_open + 1;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        void'(b_queue.pop_front());
        outstanding--;
      end

      // complete bursts whose data is in
      while (aw_queue.size() != 0 && w_queue.size() > aw_queue[0].len) begin
        aw_t    burst;
        w_t     beat;
        longint word;
        b_t     resp;
        burst = aw_queue.pop_front();
        for (int b = 0; b <= burst.len; b++) begin
          beat = w_queue.pop_front();
          if (beat.last != (b == burst.len)) begin
            $fatal(1, "WLAST %0b on beat %0d of a %0d-beat burst", beat.last, b, burst.len + 1);
          end
          word = longint'(burst.addr >> 4) + b;
          mem[word] = beat.data;
          mem_cycle[word] = cycle;
          mem_aw_cycle[word] = burst.accepted;
          mem_w_cycle[word] = beat.accepted;
        end
        resp.due  = cycle + longint'($urandom_range(b_delay));
        resp.resp = 2'b00;
        if (slverr_left > 0) begin
          slverr_left--;
          injected_total++;
          injected_since_clear++;
          resp.resp = 2'b10;
        end
        b_queue.push_back(resp);
      end

      // drive
      m_axi_awready <= !aw_hold && !chance(aw_busy);
      m_axi_wready  <= !chance(w_busy);
      if (b_queue.size() != 0 && b_queue[0].due <= cycle) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= b_queue[0].resp;
        m_axi_bid    <= '0;
      end else begin
        m_axi_bvalid <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Stream driver
  // ------------------------------------------------------------------

  packet_t packets      [$];
  int      beat_index;
  bit      stream_flush;

  function automatic logic [StreamW-1:0] beat_data(packet_t packet, int beat);
    logic [StreamW-1:0] data;
    for (int lane = 0; lane < Lanes; lane++) begin
      int n = beat * Lanes + lane;
      if (n < CceLlrs) begin
        data[lane*LlrInW+:LlrInW] = packet.llr[n];
      end else begin
        data[lane*LlrInW+:LlrInW] = LlrInW'($urandom);
      end
    end
    return data;
  endfunction

  function automatic int packet_beats(packet_t packet);
    return packet.kind == PacketShort ? packet.beats + 1 : CceBeats;
  endfunction

  function automatic logic [CceW-1:0] beat_user(packet_t packet, int beat);
    return packet.kind == PacketTuser && beat >= packet.beats ? packet.addr2 : packet.addr;
  endfunction

  function automatic logic beat_last(packet_t packet, int beat);
    case (packet.kind)
      PacketShort:  return beat == packet.beats;
      PacketNoLast: return 1'b0;
      default:      return beat == CceBeats - 1;
    endcase
  endfunction

  function automatic bit stream_empty();
    return packets.size() == 0 && !s_axis_tvalid;
  endfunction

  initial begin
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
    s_axis_tlast  = 1'b0;
    beat_index    = 0;
    forever begin
      @(posedge clk);
      if (stream_flush) begin
        s_axis_tvalid <= 1'b0;
        beat_index = 0;
        continue;
      end

      if (s_axis_tvalid && s_axis_tready) begin
        beat_index++;
        if (beat_index == packet_beats(packets[0])) begin
          void'(packets.pop_front());
          beat_index = 0;
        end else if (packets.size() != 0 && packets[0].kind == PacketMid && beat_index == packets[0].beats) begin
          stream_paused = 1'b1;
          stream_strobe_due = 1'b1;
        end
      end

      if (strobe_by_stream) begin
        slot_strobe <= 1'b0;
        strobe_by_stream   = 1'b0;
        stream_strobe_done = 1'b1;
      end

      if (s_axis_tvalid && !s_axis_tready) begin
        // hold the beat
      end else if (packets.size() == 0 || stream_paused) begin
        s_axis_tvalid <= 1'b0;
      end else if (packets[0].kind == PacketLast && beat_index == CceBeats - 1) begin
        // the TLAST beat goes out in the strobe cycle
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= beat_data(packets[0], beat_index);
        s_axis_tuser  <= packets[0].addr;
        s_axis_tlast  <= 1'b1;
        slot_strobe   <= 1'b1;
        last_strobe_cycle = cycle + 1;
        strobe_by_stream  = 1'b1;
        packets[0].kind   = PacketPlain;
      end else if (chance(gap_pct)) begin
        s_axis_tvalid <= 1'b0;
      end else begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= beat_data(packets[0], beat_index);
        s_axis_tuser  <= beat_user(packets[0], beat_index);
        s_axis_tlast  <= beat_last(packets[0], beat_index);
      end
    end
  end

  // ------------------------------------------------------------------
  // APB driver
  // ------------------------------------------------------------------

  logic [IrqW-1:0] irq_enable;
  bit              irq_at_setup;

  // One process owns the APB signals, so queued writes go out back to back
  typedef struct {
    bit                  write;
    logic [ApbAddrW-1:0] addr;
    logic [31:0]         wdata;
    logic [3:0]          strb;
    bit                  with_strobe;
    bit                  strobe_after;
    bit                  timed;
    bit                  expect_err;
    bit                  check_err;
    string               name;
  } apb_req_t;

  apb_req_t        apb_queue   [$];
  apb_req_t        apb_current;
  int              apb_state;
  int              apb_wait;
  int              apb_done;
  logic     [31:0] apb_rdata;
  bit              apb_err;
  bit              apb_flush;
  bit              strobe_after_q;

  function automatic bit apb_idle();
    return apb_queue.size() == 0 && apb_state == 0;
  endfunction

  initial begin
    apb_state = 0;
    apb_wait  = 0;
    apb_done  = 0;
    strobe_after_q = 1'b0;
    forever begin
      @(posedge clk);
      if (apb_flush) begin
        apb_state = 0;
        apb_psel    <= 1'b0;
        apb_penable <= 1'b0;
        continue;
      end
      if (strobe_after_q) begin
        slot_strobe <= 1'b0;
        strobe_after_q = 1'b0;
      end
      if (apb_state == 2 && apb_pready) begin
        apb_rdata = apb_prdata;
        apb_err   = apb_pslverr;
        if (apb_current.check_err && apb_err !== apb_current.expect_err) begin
          $fatal(1, "write of %s: PSLVERR %0b, expected %0b", apb_current.name, apb_err,
                 apb_current.expect_err);
        end
        if (apb_current.with_strobe) begin
          slot_strobe <= 1'b0;
        end
        if (apb_current.strobe_after) begin
          slot_strobe <= 1'b1;
          last_strobe_cycle = cycle + 1;
          strobe_after_q = 1'b1;
        end
        apb_done++;
        apb_state = 0;
        apb_wait  = apb_gap > 0 ? int'($urandom_range(apb_gap)) : 0;
      end else if (apb_state == 1) begin
        irq_at_setup = irq;
        apb_penable <= 1'b1;
        if (apb_current.with_strobe) begin
          slot_strobe <= 1'b1;
          last_strobe_cycle = cycle + 1;
        end
        apb_state = 2;
      end
      if (apb_state == 0) begin
        if (apb_queue.size() != 0 && (apb_wait == 0 || apb_queue[0].with_strobe || apb_queue[0].timed)) begin
          apb_current = apb_queue.pop_front();
          apb_psel    <= 1'b1;
          apb_penable <= 1'b0;
          apb_pwrite  <= apb_current.write;
          apb_paddr   <= apb_current.addr;
          apb_pwdata  <= apb_current.wdata;
          apb_pstrb   <= apb_current.strb;
          apb_pprot   <= 3'($urandom);
          apb_state = 1;
        end else begin
          if (apb_wait > 0) apb_wait--;
          apb_psel    <= 1'b0;
          apb_penable <= 1'b0;
          apb_pwrite  <= 1'b0;
          apb_pwdata  <= 32'($urandom);
        end
      end
    end
  end

  task automatic apb_access(input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output bit err,
                            input bit with_strobe = 1'b0, input bit strobe_after = 1'b0);
    apb_req_t req;
    int       ticket;
    req.write = write;
    req.addr = addr;
    req.wdata = wdata;
    req.strb = 4'hF;
    req.with_strobe = with_strobe;
    req.strobe_after = strobe_after;
    req.timed = 1'b0;
    req.check_err = 1'b0;
    req.expect_err = 1'b0;
    req.name = "";
    ticket = apb_done + apb_queue.size() + (apb_state != 0 ? 1 : 0) + 1;
    apb_queue.push_back(req);
    while (apb_done < ticket) @(posedge clk);
    rdata = apb_rdata;
    err   = apb_err;
  endtask

  // A write that nobody waits for; the driver checks its PSLVERR
  task automatic apb_post(string name, logic [ApbAddrW-1:0] addr, logic [31:0] wdata,
                          bit expect_err, bit timed = 1'b0, logic [3:0] strb = 4'hF);
    apb_req_t req;
    req.write = 1'b1;
    req.addr = addr;
    req.wdata = wdata;
    req.strb = strb;
    req.with_strobe = 1'b0;
    req.strobe_after = 1'b0;
    req.timed = timed;
    req.check_err = 1'b1;
    req.expect_err = expect_err;
    req.name = name;
    apb_queue.push_back(req);
  endtask

  task automatic apb_drain();
    while (!apb_idle()) @(posedge clk);
  endtask

  function automatic logic [ApbAddrW-1:0] offset_of(string name, int i, int j);
    int unsigned offset = tb_top_reg_offset(name, i, j);
    if (offset == NoOffset) begin
      $fatal(1, "register %s is not in the register header", name);
    end
    return ApbAddrW'(offset);
  endfunction

  // Ring registers as we program them
  logic [AxiAddrW-1:0] desc_base;
  logic [AxiAddrW-1:0] stat_base;
  int                  desc_size_log;
  int                  stat_size_log;
  logic [        15:0] desc_rd;
  logic [        15:0] stat_rd;

  function automatic void snoop_write(string name, logic [31:0] value);
    case (name)
      "DESC_BASE_LO":  desc_base[31:0] = value;
      "DESC_BASE_HI":  desc_base[39:32] = value[7:0];
      "DESC_SIZE_LOG": desc_size_log = int'(value[3:0]);
      "STAT_BASE_LO":  stat_base[31:0] = value;
      "STAT_BASE_HI":  stat_base[39:32] = value[7:0];
      "STAT_SIZE_LOG": stat_size_log = int'(value[3:0]);
      "DESC_RD_IDX":   desc_rd = value[15:0];
      "STAT_RD_IDX":   stat_rd = value[15:0];
      "IRQ_ENABLE":    irq_enable = value[IrqW-1:0];
      default:         ;
    endcase
  endfunction

  task automatic reg_write(string name, int i, int j, logic [31:0] value, bit expect_err = 1'b0,
                           logic [3:0] strb = 4'hF);
    apb_post(name, offset_of(name, i, j), value, expect_err, 1'b0, strb);
    checks++;
    if (!expect_err) begin
      snoop_write(name, value);
    end
  endtask

  task automatic reg_read(string name, int i, int j, output logic [31:0] value,
                          input bit expect_err = 1'b0);
    bit err;
    apb_access(1'b0, offset_of(name, i, j), 32'h0, value, err);
    if (err !== expect_err) begin
      $fatal(1, "read of %s(%0d, %0d): PSLVERR %0b, expected %0b", name, i, j, err, expect_err);
    end
    if ($isunknown(value)) begin
      $fatal(1, "read of %s(%0d, %0d) returned %h", name, i, j, value);
    end
  endtask

  task automatic reg_expect(string name, logic [31:0] expected, logic [31:0] mask = '1, int i = 0,
                            int j = 0);
    logic [31:0] value;
    reg_read(name, i, j, value);
    if ((value & mask) !== (expected & mask)) begin
      $fatal(1, "%s(%0d, %0d) reads %h, expected %h under mask %h", name, i, j, value, expected,
             mask);
    end
    checks++;
  endtask

  task automatic strobe_pulse(int length);
    @(posedge clk);
    slot_strobe <= 1'b1;
    last_strobe_cycle = cycle + 1;
    repeat (length) @(posedge clk);
    slot_strobe <= 1'b0;
  endtask

  // Bus trace for debugging
  bit trace_apb;
  initial trace_apb = $test$plusargs("trace_apb");
  always @(posedge clk) begin
    if (trace_apb && apb_psel) begin
      $display("[%0d] apb sel %b en %b wr %b addr %h wdata %h | ready %b rdata %h err %b", cycle,
               apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pready, apb_prdata,
               apb_pslverr);
    end
  end

  // ------------------------------------------------------------------
  // Strobes and live-register writes at the ports
  // ------------------------------------------------------------------

  // The metric-stop tables and boundaries are static, so CTRL and MARGIN_THRESH are the only
  // live registers
  typedef struct {
    string name;
    longint access;
  } live_write_t;

  logic        [ApbAddrW-1:0] ctrl_offset;
  logic        [ApbAddrW-1:0] margin_offset;
  live_write_t                live_writes       [$];
  longint                     strobe_cycles     [$];
  longint                     last_write_access;

  initial begin
    ctrl_offset   = offset_of("CTRL", 0, 0);
    margin_offset = offset_of("MARGIN_THRESH", 0, 0);
    last_write_access = -1;
  end

  // Both lists are emptied at the end of each check
  always @(posedge clk) begin
    logic [ApbAddrW-1:0] word;
    word = {apb_paddr[ApbAddrW-1:2], 2'b00};
    if (slot_strobe && !in_reset) strobe_cycles.push_back(port_cycle);
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && !in_reset) begin
      last_write_access = port_cycle;
      if (word == ctrl_offset) begin
        live_writes.push_back('{name: "CTRL", access : port_cycle});
      end else if (word == margin_offset) begin
        live_writes.push_back('{name: "MARGIN_THRESH", access : port_cycle});
      end
    end
  end

  // ------------------------------------------------------------------
  // Scoreboard
  // ------------------------------------------------------------------

  // Slot and decode budgets of the specification, judged on every measured slot. The cycles
  // field of an escalated job covers both of its passes, so its limit is the sum of the two.
  localparam int unsigned SlotCycleLimit = 41_600;
  localparam int unsigned DecodeCycleLimit = 800;
  localparam int unsigned ShortPassCycleLimit = 450;

  // Budget misses of the measured slots, failed only at the end of the case after every other
  // check
  int    budget_misses = 0;
  string budget_first;

  function automatic void note_budget_miss(string what);
    if (budget_misses == 0) budget_first = what;
    budget_misses++;
  endfunction

  localparam logic [127:0] Beat0Mask = ~(128'h3F << 112);
  localparam logic [127:0] Beat3Mask = ~128'hFFFF;

  // Fields that a PBCH match fixes
  localparam int PbchPayloadBits = 32;
  localparam int PbchAlCode = 3;

  function automatic string desc_kind_name(logic [127:0] beat0);
    return beat0[DescKindBit] ? "PBCH" : "RNTI";
  endfunction

  // A PBCH descriptor carries RNTI index and value 0, A = 32 and AL8, and nothing in the
  // reserved bits beside the kind. This is checked apart from the model so that a wrong kind
  // is reported as such rather than as an unexpected descriptor.
  function automatic void check_desc_form(logic [15:0] idx, logic [127:0] beat0);
    if (beat0[63:52] != '0) begin
      $fatal(1, "descriptor %0d: reserved bits [63:52] set: %h", idx, beat0);
    end
    if (beat0[DescKindBit] && (beat0[50:48] != '0 || beat0[79:64] != '0 ||
        int'(beat0[47:40]) != PbchPayloadBits || int'(beat0[34:32]) != PbchAlCode)) begin
      $fatal(1, "descriptor %0d: PBCH match with RNTI fields, size or AL of a DCI: %h", idx, beat0);
    end
  endfunction

  int max_decode_cycles;

  // Per-slot counters as read from the registers, or as CNTWAIT latched them for an earlier slot
  string cnt_names[CntRegs] = '{
      "CNT_SLOT",
      "CNT_JOBS",
      "CNT_MERGED",
      "CNT_DETECTED",
      "CNT_EARLY",
      "CNT_DROPPED",
      "CNT_INVALID",
      "CNT_MISSING",
      "CNT_ESCALATED",
      "CNT_SCREENED"
  };
  // Latched counters by slot number times CntRegs plus the register, and the slots latched
  int latched_cnt[int];
  bit latched_slot[int];

  // Expected value of counter n: the case file's, or what the records show (-1), or for
  // CNT_ESCALATED of a slot in which every job escalates the completed jobs (-3). -2 is not
  // judged, and -4 is a range (CNTRANGE). A screened job completes without an engine, so
  // CNT_JOBS leaves it out and CNT_SCREENED counts it.
  // A slot that met a live-register write, whose jobs each ran with the old or the new setting
  function automatic void judge_range(slot_exp_t slot, int n, int value);
    if (value < slot.cnt_lo[n] || value > slot.cnt_hi[n]) begin
      $fatal(1, "slot %0d: %s is %0d, expected %0d to %0d", slot.number, cnt_names[n], value,
             slot.cnt_lo[n], slot.cnt_hi[n]);
    end
    checks++;
  endfunction

  function automatic int counter_want(slot_exp_t slot, int n);
    int derived[CntRegs];
    derived[0] = slot.number;
    derived[1] = slot.jobs_completed();
    derived[2] = -2;
    derived[3] = slot.seen_outcome[OutDetected];
    derived[4] = slot.seen_outcome[OutEarlyTerm];
    derived[5] = slot.seen_outcome[OutDropped];
    derived[6] = slot.seen_invalid;
    derived[7] = slot.seen_missing;
    derived[8] = -2;
    derived[9] = slot.jobs_screened();
    if (slot.cnt[n] == -1) return derived[n];
    if (slot.cnt[n] == -3) begin
      if (n != 8) $fatal(1, "slot %0d: -3 given for %s", slot.number, cnt_names[n]);
      return derived[1];
    end
    return slot.cnt[n];
  endfunction


  function automatic logic [127:0] mem_word(logic [AxiAddrW-1:0] addr);
    longint word = longint'(addr >> 4);
    if (!mem.exists(word)) begin
      $fatal(1, "ring word at %h was never written", addr);
    end
    return mem[word];
  endfunction

  // Descriptors written by cut slots beyond the model's count
  int desc_shift = 0;

  // Handshake cycles of a ring word
  function automatic longint first_handshake(logic [AxiAddrW-1:0] addr);
    longint word = longint'(addr >> 4);
    if (!mem_aw_cycle.exists(word)) begin
      $fatal(1, "ring word at %h has no handshake cycles", addr);
    end
    return earliest(mem_aw_cycle[word], mem_w_cycle[word]);
  endfunction

  function automatic longint data_handshake(logic [AxiAddrW-1:0] addr);
    longint word = longint'(addr >> 4);
    if (!mem_w_cycle.exists(word)) begin
      $fatal(1, "ring word at %h has no handshake cycles", addr);
    end
    return mem_w_cycle[word];
  endfunction

  // Beat 3 of a descriptor: list size of the reporting pass and whether the job escalated
  function automatic int unsigned decode_limit(logic [127:0] beat3);
    if (beat3[27]) return ShortPassCycleLimit + DecodeCycleLimit;
    return int'(beat3[25:21]) == ShortListSize ? ShortPassCycleLimit : DecodeCycleLimit;
  endfunction

  function automatic bit desc_matches(logic [127:0] beat[4], desc_exp_t exp);
    return (beat[0] & Beat0Mask) === (exp.beat[0] & Beat0Mask) && beat[1] === exp.beat[1] &&
        beat[2] === exp.beat[2] && (beat[3] & Beat3Mask) === (exp.beat[3] & Beat3Mask);
  endfunction

  // A descriptor of a slot that met a live-register write names its job. For each setting we
  // note whether it is the next descriptor that the job writes under that setting, and we
  // narrow the write cycles from which the old value is due.
  function automatic bit switch_desc(slot_exp_t slot, logic [AxiAddrW-1:0] addr,
                                     logic [127:0] beat[4]);
    job_exp_t job = null;
    longint   cycles = longint'(beat[3][15:0]);
    longint   first = first_handshake(addr);
    longint   last = data_handshake(addr + AxiAddrW'(48));
    bit       hit                                         [2] = '{1'b0, 1'b0};
    foreach (slot.descs[d]) begin
      if (slot.descs[d].written && desc_matches(beat, slot.descs[d])) begin
        job = slot.find_job(slot.descs[d].job);
        break;
      end
    end
    if (job == null) return 1'b0;
    foreach (slot.descs[d]) begin
      desc_exp_t exp = slot.descs[d];
      if (exp.job == job.id && exp.written && exp.order == job.next_desc && desc_matches(
              beat, exp
          )) begin
        hit[exp.setting] = 1'b1;
      end
    end
    for (int s = 0; s < 2; s++) job.fits[s] &= hit[s];
    if (job.state == JobDropped) begin
      $fatal(1, "slot %0d job %0d: descriptor of a dropped job", slot.number, job.id);
    end
    job.state = JobCompleted;
    job.next_desc++;
    job.et_seen |= 1 << beat[3][20];
    job.decode_bound = earliest(job.decode_bound, earliest(first - cycles - 4, last - cycles - 7));
    slot.bind_job(job, int'(beat[0][117:112]));
    if (int'(cycles) > max_decode_cycles) max_decode_cycles = int'(cycles);
    if (cycles == 0) begin
      $fatal(1, "slot %0d job %0d: descriptor with zero decode cycles", slot.number, job.id);
    end
    return 1'b1;
  endfunction

  // The turn and the write that a slot met, placed at the ports
  task automatic place_write(slot_exp_t slot, check_t chk, output longint turn,
                             output longint write);
    int walked = 0;
    int writes = 0;
    foreach (chk.slots[s]) walked += int'(chk.slots[s].mode != "L");
    if (walked != 1 || strobe_cycles.size() != 1) begin
      $fatal(1, "slot %0d met a %s write, but %0d slots and %0d strobe cycles share its check",
             slot.number, slot.switch_reg, walked, strobe_cycles.size());
    end
    turn = strobe_cycles[0];
    foreach (live_writes[w]) begin
      if (live_writes[w].name == slot.switch_reg && live_writes[w].access >= turn) begin
        write = live_writes[w].access;
        writes++;
      end
    end
    if (writes != 1) begin
      $fatal(1, "slot %0d: %0d writes of %s since its turn, expected one", slot.number, writes,
             slot.switch_reg);
    end
  endtask

  // Classes of the live-register rule over the whole run, with the jobs whose old and new
  // results differ
  int live_jobs                [LiveClasses] = '{default: 0};
  int live_descs               [LiveClasses] = '{default: 0};
  int live_recs                [LiveClasses] = '{default: 0};
  int live_telling             [LiveClasses] = '{default: 0};
  int live_mixed_recs = 0;
  bit live_declared            [LiveClasses] = '{default: 1'b0};
  bit live_declared_any = 1'b0;

  // Every job of a slot that met a write gets the class that the interface specification's
  // table gives it, and what it wrote must fit the setting that the class demands. An engine
  // latches MARGIN_THRESH with the enables when it takes a job, so both registers follow the
  // decode row of the table.
  task automatic judge_live(slot_exp_t slot, check_t chk);
    longint turn;
    longint write;
    int     old_label = slot.et_old;
    int     new_label = slot.switch_reg == "CTRL" ? 1 - slot.et_old : 1;
    int     jobs                                                        [LiveClasses] = '{0, 0, 0};
    int     descs                                                       [LiveClasses] = '{0, 0, 0};
    int     recs                                                        [LiveClasses] = '{0, 0, 0};
    int     telling                                                     [LiveClasses] = '{0, 0, 0};
    int     mixed = 0;

    place_write(slot, chk, turn, write);
    foreach (slot.jobs[k]) begin
      job_exp_t job = slot.jobs[k];
      longint   bound = job.decode_bound;
      bit       new_due = write <= turn + 3;
      bit       old_due = write >= bound;
      if (new_due && old_due) begin
        $fatal(
            1,
            "slot %0d job %0d: %s write in cycle %0d is both before T + %0d (T = %0d) and after the bound %0d from its records",
            slot.number, job.id, slot.switch_reg, write, 3, turn, bound);
      end
      job.live = new_due ? LiveNew : old_due ? LiveOld : LiveEither;
      job.allowed = job.live == LiveNew ? 1 << new_label : job.live == LiveOld ? 1 << old_label : 3;
      for (int s = 0; s < 2; s++) begin
        if (!job.fits[s] || job.next_desc != job.written_by[s]) job.allowed &= ~(1 << s);
      end
      if (job.allowed == 0) begin
        $fatal(
            1,
            "slot %0d job %0d (%s, write %0d, T %0d, bound %0d): its %0d descriptors fit the old value %0b and the new value %0b",
            slot.number, job.id, live_name(job.live), write, turn, bound, job.next_desc,
            job.fits[old_label] && job.next_desc == job.written_by[old_label],
            job.fits[new_label] && job.next_desc == job.written_by[new_label]);
      end
      // the et_enabled field names the ET_ENABLE value of the decode
      if (slot.et_switch && job.live != LiveEither && job.et_seen != 0 &&
          job.et_seen != 1 << (job.live == LiveNew ? new_label : old_label)) begin
        $fatal(1, "slot %0d job %0d (%s): et_enabled values %b seen", slot.number, job.id,
               live_name(job.live), job.et_seen);
      end
      job.telling = slot.descs_differ(job);
    end

    slot.narrow_by_records();
    foreach (slot.recs[r]) begin
      rec_exp_t    rec = slot.recs[r];
      live_class_e value;
      bit          same = 1'b1;
      if (!rec.written || rec.jobs.size() == 0) continue;
      foreach (rec.jobs[k]) begin
        job_exp_t job = slot.find_job(rec.jobs[k]);
        if (job.allowed == 0) begin
          $fatal(1, "slot %0d entry %0d: status record %h does not fit job %0d (%s)", slot.number,
                 rec.entry, rec.seen, job.id, live_name(job.live));
        end
        if (slot.record_differs(rec, k)) job.telling = 1'b1;
      end
      value = slot.find_job(rec.jobs[0]).live;
      foreach (rec.jobs[k]) begin
        job_exp_t job = slot.find_job(rec.jobs[k]);
        if (job.live != value) same = 1'b0;
      end
      if (same) recs[value]++;
      else mixed++;
    end

    foreach (slot.jobs[k]) begin
      job_exp_t job = slot.jobs[k];
      if ($test$plusargs("live_detail")) begin
        $display(
            "  job %0d: %s, %0d descriptors, old value due from T + %0d, telling %0b, fits %b",
            job.id, live_name(job.live), job.next_desc,
            job.decode_bound - turn, job.telling, job.allowed[1:0]);
      end
      jobs[job.live]++;
      descs[job.live] += job.next_desc;
      telling[job.live] += int'(job.telling);
    end
    for (int c = 0; c < LiveClasses; c++) begin
      live_jobs[c] += jobs[c];
      live_descs[c] += descs[c];
      live_recs[c] += recs[c];
      live_telling[c] += telling[c];
    end
    live_mixed_recs += mixed;
    $display("slot %0d met a %s write in cycle T + %0d (T = %0d):", slot.number, slot.switch_reg,
             write - turn, turn);
    for (int c = LiveClasses - 1; c >= 0; c--) begin
      $display("  %-12s %2d jobs (%0d telling the values apart), %2d descriptors, %2d records",
               live_name(live_class_e'(c)), jobs[c], telling[c], descs[c], recs[c]);
    end
    if (mixed != 0) $display("  %0d records of jobs in different classes", mixed);
  endtask

  task automatic run_check(check_t chk);
    logic      [31:0] value;
    logic      [31:0] pending;
    logic      [15:0] desc_wr;
    logic      [15:0] stat_wr;
    int               slot_pos;
    int               descs_seen;
    bit               drop_seen;
    slot_exp_t        slot;
    bit               need_done;
    logic      [15:0] stat_first = stat_rd;

    // wait for the slots to finish
    need_done = 1'b0;
    foreach (chk.slots[s]) begin
      if (chk.slots[s].mode != "L") need_done = 1'b1;
    end
    forever begin
      reg_read("STAT_WR_IDX", 0, 0, value);
      stat_wr = value[15:0];
      reg_read("IRQ_PENDING", 0, 0, pending);
      if (stat_wr == chk.stat_wr && bus_idle() && !m_axi_bvalid && (pending[IrqSlotDone] || !need_done))
        break;
      if (trace && cycle % 4096 < PollGap + 8) begin
        reg_read("STATUS", 0, 0, value);
        $display("[%0d] waiting: STAT_WR_IDX %0d of %0d, IRQ_PENDING %h, STATUS %h, %0d bursts out",
                 cycle, stat_wr, chk.stat_wr, pending, value, outstanding);
      end
      repeat (PollGap) @(posedge clk);
    end
    repeat (8) @(posedge clk);
    reg_read("DESC_WR_IDX", 0, 0, value);
    desc_wr = value[15:0];

    // A cut slot may write more descriptors than the model's own count, which assumes
    // every cut job dropped, so later checks compare against the model shifted by that
    if (chk.desc_wr >= 0 && desc_wr != 16'(chk.desc_wr + desc_shift)) begin
      $fatal(1, "DESC_WR_IDX is %0d, expected %0d", desc_wr, chk.desc_wr + desc_shift);
    end
    if (chk.desc_wr < 0) desc_shift = int'(desc_wr) - chk.desc_model;

    // measurements come first, so they are reported also when a check below fails
    if (chk.measure) begin
      longint last_write = 0;
      int     largest = 0;
      int     escalated_seen = 0;
      bit     over_limit = 1'b0;
      logic [127:0] over_beat3;
      logic [15:0] over_idx;
      for (logic [15:0] idx = stat_rd; idx != stat_wr; idx++) begin
        logic [AxiAddrW-1:0] addr;
        addr = (stat_base & ~AxiAddrW'(15)) + AxiAddrW'((int'(idx) % (1 << stat_size_log)) * StatBytes);
        if (mem_cycle.exists(
                longint'(addr >> 4)
            ) && mem_cycle[longint'(addr>>4)] > last_write) begin
          last_write = mem_cycle[longint'(addr>>4)];
        end
      end
      for (logic [15:0] idx = desc_rd; idx != desc_wr; idx++) begin
        logic [AxiAddrW-1:0] addr;
        logic [       127:0] beat3;
        addr = (desc_base & ~AxiAddrW'(63)) + AxiAddrW'((int'(idx) % (1 << desc_size_log)) * DescBytes);
        beat3 = mem_word(addr + AxiAddrW'(48));
        if (int'(beat3[15:0]) > largest) largest = int'(beat3[15:0]);
        if (beat3[27]) escalated_seen++;
        if (int'(beat3[15:0]) > int'(decode_limit(beat3)) && !over_limit) begin
          over_limit = 1'b1;
          over_beat3 = beat3;
          over_idx   = idx;
        end
      end
      // Only the two-engine builds are held to the slot budget. The one-engine build's
      // figure is reported as measured.
      if (NumEngines == 2) begin
        $display("measure: slot %0d, strobe to last status record %0d cycles, limit %0d",
                 chk.slots[chk.slots.size()-1].number, last_write - last_strobe_cycle,
                 SlotCycleLimit);
      end else begin
        $display(
            "measure: slot %0d, strobe to last status record %0d cycles, no limit for %0d engine(s)",
            chk.slots[chk.slots.size()-1].number, last_write - last_strobe_cycle, NumEngines);
      end
      $display(
          "measure: largest decode cycles %0d over %0d descriptors (%0d escalated), limit %0d a pass, %0d for a pass with a list of %0d",
          largest, int'(desc_wr - desc_rd), escalated_seen, DecodeCycleLimit, ShortPassCycleLimit,
          ShortListSize);
      if (last_write == 0) $fatal(1, "no status record written in the measured slot");
      if (NumEngines == 2 && last_write - last_strobe_cycle > longint'(SlotCycleLimit)) begin
        note_budget_miss($sformatf(
                         "slot %0d took %0d cycles from the strobe, over the limit of %0d",
                         chk.slots[chk.slots.size()-1].number, last_write - last_strobe_cycle,
                         SlotCycleLimit));
      end
      if (over_limit) begin
        note_budget_miss($sformatf(
                         "descriptor %0d: a job with list %0d, escalated %0b, took %0d cycles, over the limit of %0d",
                         over_idx, over_beat3[25:21], over_beat3[27], over_beat3[15:0],
                         decode_limit(over_beat3)));
      end
    end

    // descriptors in ring order
    slot_pos   = 0;
    descs_seen = 0;
    for (logic [15:0] idx = desc_rd; idx != desc_wr; idx++) begin
      logic [AxiAddrW-1:0] addr;
      logic [       127:0] beat   [4];
      int                  number;
      bit                  found;
      addr = (desc_base & ~AxiAddrW'(63)) + AxiAddrW'((int'(idx) % (1 << desc_size_log)) * DescBytes);
      for (int b = 0; b < DescBeats; b++) beat[b] = mem_word(addr + AxiAddrW'(16 * b));
      number = int'(beat[0][15:0]);
      check_desc_form(idx, beat[0]);
      while (slot_pos < chk.slots.size() && chk.slots[slot_pos].number != number) slot_pos++;
      if (slot_pos == chk.slots.size()) begin
        $fatal(
            1,
            "descriptor %0d names slot %0d, not expected here (or out of slot order): %h %h %h %h",
            idx, number, beat[0], beat[1], beat[2], beat[3]);
      end
      slot  = chk.slots[slot_pos];
      found = 1'b0;
      begin
        job_exp_t screened = slot.screened_job(beat[0]);
        if (screened != null) begin
          $fatal(1, "descriptor %0d: slot %0d job %0d was screened and must write none: %h", idx,
                 number, screened.id, beat[0]);
        end
      end
      if (slot.et_old >= 0) begin
        found = switch_desc(slot, addr, beat);
      end
      foreach (slot.descs[d]) begin
        desc_exp_t exp = slot.descs[d];
        job_exp_t  job;
        if (found || exp.used || !exp.written) continue;
        if (!desc_matches(beat, exp)) continue;
        job = slot.find_job(exp.job);
        if (job.next_desc != exp.order) begin
          $fatal(1, "slot %0d job %0d: descriptors not in RNTI index order", number, exp.job);
        end
        if (job.state == JobDropped) begin
          $fatal(1, "slot %0d job %0d: descriptor of a dropped job", number, exp.job);
        end
        job.state = JobCompleted;
        job.next_desc++;
        slot.bind_job(job, int'(beat[0][117:112]));
        exp.used = 1'b1;
        found = 1'b1;
        if (int'(beat[3][15:0]) > max_decode_cycles) max_decode_cycles = int'(beat[3][15:0]);
        if (beat[3][15:0] == '0) begin
          $fatal(1, "slot %0d job %0d: descriptor with zero decode cycles", number, exp.job);
        end
        break;
      end
      if (!found) begin
        $display("expected descriptors of slot %0d:", number);
        foreach (slot.descs[d]) begin
          $display("  job %0d used %0b: %h %h %h %h", slot.descs[d].job, slot.descs[d].used,
                   slot.descs[d].beat[0], slot.descs[d].beat[1], slot.descs[d].beat[2],
                   slot.descs[d].beat[3]);
          if (!slot.descs[d].used && (beat[0] & Beat0Mask) ==
              ((slot.descs[d].beat[0] ^ (128'b1 << DescKindBit)) & Beat0Mask)) begin
            $display("  the descriptor seen differs from this one in its kind only (%s seen)",
                     desc_kind_name(beat[0]));
          end
        end
        $fatal(1, "descriptor %0d not expected: %h %h %h %h", idx, beat[0], beat[1], beat[2],
               beat[3]);
      end
      descs_seen++;
      checks++;
    end

    // status records in ring order against the expected records in table order
    drop_seen = 1'b0;
    begin
      logic [15:0] idx = stat_rd;
      foreach (chk.slots[s]) begin
        slot = chk.slots[s];
        foreach (slot.recs[r]) begin
          rec_exp_t                rec = slot.recs[r];
          logic     [AxiAddrW-1:0] addr;
          logic     [       127:0] seen;
          int                      hit;
          if (!rec.written) continue;
          if (idx == stat_wr) begin
            $fatal(1, "slot %0d: status record of entry %0d missing from the ring", slot.number,
                   rec.entry);
          end
          addr = (stat_base & ~AxiAddrW'(15)) + AxiAddrW'((int'(idx) % (1 << stat_size_log)) * StatBytes);
          seen = mem_word(addr);
          hit = -1;
          foreach (rec.words[a]) begin
            logic [127:0] want = rec.words[a];
            // which jobs lost a descriptor follows from the ring itself
            if (slot.lost_descs != 0) want[28] = slot.record_lost(rec, want[RecKindBit]);
            if (seen !== want) continue;
            hit = a;
            break;
          end
          if (hit < 0) begin
            foreach (rec.words[a])
            $display("  allowed %s %h: %h", rec.kinds[a], rec.masks[a], rec.words[a]);
            if (slot.lost_descs != 0) begin
              $display("  with lost_desc %0b of PDCCH and %0b of PBCH entries", slot.record_lost(
                       rec, 1'b0), slot.record_lost(rec, 1'b1));
            end
            $fatal(1, "slot %0d entry %0d: status record %h not allowed", slot.number, rec.entry,
                   seen);
          end
          if (rec.kinds[hit] == "N") begin
            slot.not_walked_seen = 1'b1;
          end else begin
            if (slot.not_walked_seen) begin
              $fatal(1, "slot %0d entry %0d: walked record after a not-walked one", slot.number,
                     rec.entry);
            end
            foreach (rec.jobs[k]) begin
              job_exp_t job = slot.find_job(rec.jobs[k]);
              job_state_e state = rec.kinds[hit] == "C" && rec.masks[hit][k] ? JobDropped : JobCompleted;
              if (job.state != JobUnknown && job.state != state) begin
                $fatal(1, "slot %0d entry %0d: job %0d seen both completed and dropped",
                       slot.number, rec.entry, rec.jobs[k]);
              end
              job.state = state;
              // the settings behind a record are judged once all of the slot is in
              if (rec.kinds[hit] == "E") begin
                job.decode_bound = earliest(job.decode_bound, first_handshake(addr) - 10);
              end
            end
            rec.seen = seen;
          end
          slot.count_record(seen);
          // A job dropped beside a detected size leaves the outcome detected, so the
          // size_dropped bits count as well
          if (seen[25:24] == OutDropped || seen[29] || seen[47:44] != '0) drop_seen = 1'b1;
          idx++;
          checks++;
        end
      end
      if (idx != stat_wr) begin
        $fatal(1, "%0d more status records in the ring than expected", int'(stat_wr - idx));
      end
    end

    // every completed job wrote all its descriptors, but for those lost at a full ring
    foreach (chk.slots[s]) begin
      int lost_total = 0;
      slot = chk.slots[s];
      if (slot.et_old >= 0) judge_live(slot, chk);
      foreach (slot.jobs[k]) begin
        job_exp_t job = slot.jobs[k];
        int       want = job.written_descs;
        int       lost = slot.lost_of(job.id);
        if (slot.et_old >= 0) continue;
        if (job.state != JobDropped && job.next_desc + lost != want &&
            (job.state == JobCompleted || slot.mode == "W")) begin
          $fatal(1, "slot %0d job %0d: %0d of %0d descriptors written, %0d lost", slot.number,
                 job.id, job.next_desc, want, lost);
        end
        lost_total += lost;
      end
      if (lost_total != slot.lost_descs) begin
        $fatal(1, "slot %0d: %0d descriptors missing from the ring, %0d lost at the full ring",
               slot.number, lost_total, slot.lost_descs);
      end
    end

    // per-slot counters of the last slot, and of every slot latched earlier by CNTWAIT
    begin
      slot_exp_t last = null;
      foreach (chk.slots[s]) if (chk.slots[s].mode != "L") last = chk.slots[s];
      if (last != null) begin
        for (int n = 0; n < CntRegs; n++) begin
          int want = counter_want(last, n);
          if (want == -2) continue;
          if (want == -4) begin
            reg_read(cnt_names[n], 0, 0, value);
            judge_range(last, n, int'(value[15:0]));
            continue;
          end
          reg_expect(cnt_names[n], 32'(want), 32'hFFFF);
        end
      end
      foreach (chk.slots[s]) begin
        slot = chk.slots[s];
        if (slot.mode == "L" || !latched_slot.exists(slot.number)) continue;
        for (int n = 0; n < CntRegs; n++) begin
          int want = counter_want(slot, n);
          if (want == -2) continue;
          if (!latched_cnt.exists(slot.number * CntRegs + n)) begin
            $fatal(1, "slot %0d: %s expected but not latched by CNTWAIT", slot.number,
                   cnt_names[n]);
          end
          if (want == -4) begin
            judge_range(slot, n, latched_cnt[slot.number*CntRegs+n]);
            continue;
          end
          if (latched_cnt[slot.number*CntRegs+n] != (want & 32'hFFFF)) begin
            $fatal(1, "slot %0d: %s latched %0d, expected %0d", slot.number, cnt_names[n],
                   latched_cnt[slot.number*CntRegs+n], want);
          end
          checks++;
        end
        latched_slot.delete(slot.number);
      end
      if (latched_slot.num() != 0) $fatal(1, "counters latched for a slot that no check names");
      latched_cnt.delete();
    end

    // interrupt causes
    reg_read("IRQ_PENDING", 0, 0, pending);
    begin
      logic [IrqW-1:0] want = IrqW'(chk.irq);
      logic [IrqW-1:0] care = IrqW'(chk.irq_care);
      want[IrqDescWritten] = descs_seen > 0;
      want[IrqBusError] = injected_since_clear > 0;
      want[IrqOverrun] = want[IrqOverrun] | drop_seen;
      care |= (IrqW'(1) << IrqDescWritten) | (IrqW'(1) << IrqBusError) | (IrqW'(1) << IrqOverrun);
      if ((pending[IrqW-1:0] & care) !== (want & care)) begin
        $fatal(1, "IRQ_PENDING %h, expected %h under %h", pending, want, care);
      end
      if (irq_at_setup !== |(pending[IrqW-1:0] & irq_enable)) begin
        $fatal(1, "irq_o %0b with pending %h and enable %h", irq_at_setup, pending, irq_enable);
      end
      checks++;
    end
    reg_expect("BUS_ERR_STATUS", 32'(injected_since_clear > 0), 32'h1);
    reg_write("IRQ_PENDING", 0, 0, 32'h3F);
    reg_write("BUS_ERR_STATUS", 0, 0, 32'h1);
    injected_since_clear = 0;
    reg_read("IRQ_PENDING", 0, 0, pending);
    if ((pending & 32'h2F) != 0 || irq_at_setup !== |(pending[IrqW-1:0] & irq_enable)) begin
      $fatal(1, "after clearing, IRQ_PENDING %h and irq_o %0b", pending, irq_at_setup);
    end
    reg_expect("BUS_ERR_STATUS", 32'h0, 32'h1);

    // error counters
    reg_expect("ERR_FRAMING", 32'(chk.errs[0]));
    reg_expect("ERR_STROBE", 32'(chk.errs[1]));
    reg_expect("ERR_DESC_OVF", 32'(chk.errs[2]));
    reg_expect("ERR_STAT_OVF", 32'(chk.errs[3]));
    reg_expect("ERR_SLOT_LOST", 32'(chk.errs[4]));
    reg_expect("ERR_BUS", 32'(injected_total));

    // hand the rings back
    reg_write("DESC_RD_IDX", 0, 0, 32'(desc_wr));
    reg_write("STAT_RD_IDX", 0, 0, 32'(stat_wr));
    strobe_cycles.delete();
    live_writes.delete();
    $display("[%0d] check of %0d slot(s) passed: %0d descriptors, %0d status records", cycle,
             chk.slots.size(), descs_seen, int'(stat_wr - stat_first));
    foreach (chk.slots[s]) begin
      int dropped = 0;
      foreach (chk.slots[s].jobs[k]) dropped += int'(chk.slots[s].jobs[k].state == JobDropped);
      $display("  slot %0d (%s): %0d jobs, %0d completed, %0d dropped, %0d records not walked",
               chk.slots[s].number, chk.slots[s].mode, chk.slots[s].jobs.size(),
               chk.slots[s].jobs_completed(), dropped, chk.slots[s].seen_not_walked);
    end
  endtask

  // ------------------------------------------------------------------
  // Reset
  // ------------------------------------------------------------------

  task automatic do_reset(packet_t first, string when, bit tail, string hold_reg,
                          logic [31:0] hold_value);
    logic [31:0] value;
    bit          err;
    bit          hold = hold_reg != "-";
    int          saved_gap;

    // the point to reset at
    case (when)
      "NOW":   #2;
      "BURST": begin
        do begin
          @(posedge clk);
          #1;
        end while (w_open == 0);
      end
      "PACKET": begin
        do begin
          @(posedge clk);
          #1;
        end while (packets.size() == 0 || beat_index != 2);
        stream_paused = 1'b1;
      end
      default: $fatal(1, "RESET at %s: unknown point", when);
    endcase
    if (hold) begin
      apb_post(hold_reg, offset_of(hold_reg, 0, 0), hold_value, 1'b0);
      do begin
        @(posedge clk);
        #1;
      end while (apb_state != 2);
    end
    if (tail && beat_index == 0) begin
      $fatal(1, "RESET at %s: no packet part-way in", when);
    end

    rst_n = 1'b0;
    mem_flush = 1'b1;
    apb_flush = !hold;
    apb_queue.delete();
    slot_strobe <= 1'b0;
    if (tail) begin
      while (packets.size() > 1) void'(packets.pop_back());
    end else begin
      stream_flush = 1'b1;
      packets.delete();
    end
    stream_paused = 1'b0;
    apb_wait = 0;
    repeat (2) @(posedge clk);
    mem.delete();
    mem_cycle.delete();
    mem_aw_cycle.delete();
    mem_w_cycle.delete();
    slverr_left = 0;
    injected_total = 0;
    injected_since_clear = 0;
    desc_rd = '0;
    stat_rd = '0;
    // the ring indices restart, so a shift left by an earlier cut slot no longer applies
    desc_shift = 0;
    irq_enable = '0;
    stream_flush = 1'b0;
    mem_flush = 1'b0;
    apb_flush = 1'b0;
    // the next beat is offered while in reset, so it waits through the first cycle after it
    saved_gap = gap_pct;
    gap_pct = 0;
    packets.push_back(first);
    repeat (2) @(posedge clk);
    #2;
    rst_n = 1'b1;

    // APB read queued at the release (behind a held write), strobe in the first cycle out of
    // reset; the port checks hold TREADY and PREADY low in that cycle
    fork
      begin
        apb_access(1'b0, offset_of("ID", 0, 0), 32'h0, value, err);
      end
      begin
        do @(posedge clk); while (!sync_q[0]);
        slot_strobe <= 1'b1;
        #1;
        if (in_reset || !settling || !s_axis_tvalid || !(apb_psel && apb_penable)) begin
          $fatal(1, "first cycle after reset: in reset %0b, TVALID %0b, APB access phase %0b",
                 in_reset, s_axis_tvalid, apb_psel && apb_penable);
        end
        @(posedge clk);
        slot_strobe <= 1'b0;
      end
    join
    gap_pct = saved_gap;
    if (err || value !== tb_top_id_value()) begin
      $fatal(1, "ID read across reset: %h, error %0b", value, err);
    end
    checks++;
  endtask

  // ------------------------------------------------------------------
  // Case script
  // ------------------------------------------------------------------

  initial begin
    string  path;
    int     fd;
    string  line;
    string  toks    [$];
    check_t chk;
    int     line_no;
    bit     ended;

    // a real falling edge, so every asynchronous reset is applied before the first clock edge
    rst_n = 1'b1;
    #1;
    rst_n                = 1'b0;
    slot_strobe          = 1'b0;
    apb_psel             = 1'b0;
    apb_penable          = 1'b0;
    apb_pwrite           = 1'b0;
    apb_paddr            = '0;
    apb_pwdata           = '0;
    apb_pstrb            = '0;
    apb_pprot            = '0;
    aw_busy              = 0;
    w_busy               = 0;
    b_delay              = 0;
    gap_pct              = 0;
    apb_gap              = 0;
    aw_hold              = 1'b0;
    checks               = 0;
    stream_flush         = 1'b0;
    mem_flush            = 1'b0;
    apb_flush            = 1'b0;
    stream_paused        = 1'b0;
    stream_strobe_due    = 1'b0;
    stream_strobe_done   = 1'b0;
    strobe_by_stream     = 1'b0;
    slverr_left          = 0;
    injected_total       = 0;
    injected_since_clear = 0;
    desc_base            = '0;
    stat_base            = '0;
    desc_size_log        = 0;
    stat_size_log        = 0;
    desc_rd              = '0;
    stat_rd              = '0;
    irq_enable           = '0;
    max_decode_cycles    = 0;
    last_strobe_cycle    = 0;

    trace                = $test$plusargs("trace");
    if (!$value$plusargs("case=%s", path)) begin
      $fatal(1, "no +case=<file>");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end

    repeat (5) @(posedge clk);
    #2;
    rst_n = 1'b1;
    do @(posedge clk); while (in_reset);

    line_no = 0;
    ended = 1'b0;
    while ($fgets(
        line, fd
    ) != 0) begin
      string kw;
      line_no++;
      split(line, toks);
      if (toks.size() == 0 || toks[0].getc(0) == 8'h23) continue;
      kw = toks[0];
      script_line = line_no;
      script_command = kw;
      if (trace) $display("[%0d] line %0d: %s", cycle, line_no, kw);
      if (kw != "W" && kw != "CCE" && kw != "CCEBAD" && kw != "BUS") apb_drain();
      case (kw)
        "CASE": $display("case %s", toks[1]);
        "BUS": begin
          aw_busy = toks[1].atoi();
          w_busy  = toks[2].atoi();
          b_delay = toks[3].atoi();
          gap_pct = toks[4].atoi();
          apb_gap = toks[5].atoi();
        end
        "WATCHDOG": watchdog_limit = longint'(toks[1].atoi());
        "W":
        reg_write(toks[1], toks[2].atoi(), toks[3].atoi(), toks[4].atohex(), toks[5].atoi() != 0,
                  toks.size() > 6 ? 4'(toks[6].atohex()) : 4'hF);
        "R": begin
          logic [31:0] value;
          bit          err;
          err = toks[6].atoi() != 0;
          reg_read(toks[1], toks[2].atoi(), toks[3].atoi(), value, err);
          if (trace) $display("[%0d] %s(%s, %s) = %h", cycle, toks[1], toks[2], toks[3], value);
          if ((value & toks[5].atohex()) !== toks[4].atohex()) begin
            $fatal(1, "line %0d: %s(%s, %s) reads %h, expected %s under %s", line_no, toks[1],
                   toks[2], toks[3], value, toks[4], toks[5]);
          end
          checks++;
        end
        "CCE": packets.push_back(make_packet(toks[1].atohex(), toks[2], PacketPlain, 0));
        "CCEBAD": begin
          packet_kind_e kind;
          case (toks[2])
            "SHORT":  kind = PacketShort;
            "NOLAST": kind = PacketNoLast;
            "TUSER":  kind = PacketTuser;
            default:  $fatal(1, "line %0d: bad packet kind %s", line_no, toks[2]);
          endcase
          if (kind == PacketShort && toks[3].atoi() >= CceBeats - 1) begin
            $fatal(1, "line %0d: a short packet ends before beat %0d", line_no, CceBeats - 1);
          end
          packets.push_back(make_packet(
                            toks[1].atohex(), toks[5], kind, toks[3].atoi(), toks[4].atohex()));
        end
        "CCEX": begin
          packet_kind_e kind;
          kind = toks[2] == "MID" ? PacketMid : PacketLast;
          packets.push_back(make_packet(toks[1].atohex(), toks[4], kind, toks[3].atoi()));
          if (kind == PacketMid) begin
            while (!stream_strobe_due) @(posedge clk);
            strobe_pulse(1);
            stream_strobe_due = 1'b0;
            stream_paused = 1'b0;
          end else begin
            while (!stream_strobe_done) @(posedge clk);
            stream_strobe_done = 1'b0;
          end
          while (!stream_empty()) @(posedge clk);
        end
        "SYNC": begin
          while (!stream_empty()) @(posedge clk);
          @(posedge clk);
        end
        "IDLE": repeat (toks[1].atoi()) @(posedge clk);
        "STROBE": strobe_pulse(toks[1].atoi());
        "WAT": begin
          longint target;
          // past the edge, so the port monitor has seen it
          #1;
          if (strobe_cycles.size() == 0) begin
            $fatal(1, "line %0d: no strobe since the last check to time the write from", line_no);
          end
          target = strobe_cycles[$] + longint'(toks[5].atoi());
          // A write posted between two edges is taken at the next edge, which makes the
          // following cycle its setup phase
          if (port_cycle > target - 2) begin
            $fatal(1, "line %0d: too late for an access in cycle T + %s", line_no, toks[5]);
          end
          while (port_cycle < target - 2) begin
            @(posedge clk);
            #1;
          end
          apb_post(toks[1], offset_of(toks[1], toks[2].atoi(), toks[3].atoi()), toks[4].atohex(),
                   toks.size() > 6 && toks[6].atoi() != 0, 1'b1);
          if (toks.size() <= 6 || toks[6].atoi() == 0) snoop_write(toks[1], toks[4].atohex());
          checks++;
          apb_drain();
          #1;
          if (last_write_access != target) begin
            $fatal(1, "line %0d: write of %s not in cycle T + %s", line_no, toks[1], toks[5]);
          end
        end
        "CNTWAIT": begin
          // Counters of a slot that a later slot's end overwrites, read as software would: CNT_SLOT
          // before and after the others
          int          number;
          longint      start;
          logic [31:0] value;
          int          seen  [CntRegs];
          number = toks[1].atoi();
          start  = cycle;
          do begin
            if (cycle - start > longint'(toks[2].atoi())) begin
              $fatal(1, "line %0d: CNT_SLOT not %0d after %s cycles", line_no, number, toks[2]);
            end
            reg_read("CNT_SLOT", 0, 0, value);
            if (trace) $display("[%0d] CNT_SLOT %0d", cycle, value[15:0]);
          end while (value[15:0] != 16'(number));
          for (int n = 0; n < CntRegs; n++) begin
            reg_read(cnt_names[n], 0, 0, value);
            seen[n] = int'(value[15:0]);
            latched_cnt[number*CntRegs+n] = seen[n];
          end
          reg_read("CNT_SLOT", 0, 0, value);
          if (value[15:0] != 16'(number)) begin
            $fatal(1, "line %0d: CNT_SLOT changed from %0d to %0d while the counters were read",
                   line_no, number, value[15:0]);
          end
          if (trace) $display("[%0d] counters of slot %0d: %p", cycle, number, seen);
          latched_slot[number] = 1'b1;
          checks++;
        end
        "WAITIDLE": begin
          logic   [31:0] value;
          longint        start;
          // Set here rather than in the declaration, whose initializer runs once at time 0 in
          // this static block
          start = cycle;
          do begin
            if (cycle - start > IdleWaitLimit) begin
              $fatal(1, "line %0d: STATUS.CFG_IDLE still clear after %0d cycles", line_no,
                     IdleWaitLimit);
            end
            reg_read("STATUS", 0, 0, value);
          end while (!value[StatusCfgIdleBit]);
          checks++;
        end
        "LIVECLASSES": begin
          for (int n = 1; n < toks.size(); n++) begin
            case (toks[n])
              "new":    live_declared[LiveNew] = 1'b1;
              "old":    live_declared[LiveOld] = 1'b1;
              "either": live_declared[LiveEither] = 1'b1;
              default:  $fatal(1, "line %0d: no class %s", line_no, toks[n]);
            endcase
          end
          live_declared_any = 1'b1;
        end
        "STROBEW": begin
          logic [31:0] value;
          bit          err;
          apb_access(1'b1, offset_of(toks[1], toks[2].atoi(), toks[3].atoi()), toks[4].atohex(),
                     value, err, 1'b1);
          if (err) $fatal(1, "line %0d: write in the strobe cycle failed", line_no);
          snoop_write(toks[1], toks[4].atohex());
        end
        "STROBEA": begin
          logic [31:0] value;
          bit          err;
          apb_access(1'b1, offset_of(toks[1], toks[2].atoi(), toks[3].atoi()), toks[4].atohex(),
                     value, err, 1'b0, 1'b1);
          if (err) $fatal(1, "line %0d: write before the strobe failed", line_no);
          snoop_write(toks[1], toks[4].atohex());
          @(posedge clk);
          #1;
          if (strobe_cycles.size() == 0 || strobe_cycles[$] != last_write_access + 1) begin
            $fatal(1, "line %0d: the strobe does not follow the access cycle of the write", line_no);
          end
          checks++;
        end
        "AWHOLD": aw_hold = toks[1].atoi() != 0;
        "SLVERR": slverr_left += toks[1].atoi();
        "RESET": begin
          if (toks.size() > 3) begin
            do_reset(make_packet(toks[1].atohex(), toks[2], PacketPlain, 0), toks[3],
                     toks[4].atoi() != 0, toks[5], toks[6].atohex());
          end else begin
            do_reset(make_packet(toks[1].atohex(), toks[2], PacketPlain, 0), "NOW", 1'b0, "-", '0);
          end
        end
        "CHECK": begin
          chk = read_check(fd, toks, line_no);
          run_check(chk);
        end
        "END": begin
          ended = 1'b1;
          break;
        end
        default: $fatal(1, "line %0d: unknown command %s", line_no, kw);
      endcase
    end
    $fclose(fd);

    // A case file cut short would otherwise pass on the checks it reached
    if (!ended) begin
      $fatal(1, "%s ends at line %0d without END", path, line_no);
    end

    if (checks == 0) begin
      $fatal(1, "nothing was checked");
    end

    // A class that the case is meant to exercise must have a descriptor and a job whose
    // results tell the old and the new value apart
    if (live_declared_any || live_jobs.sum() != 0) begin
      $display("live-register classes over the run:");
      for (int c = LiveClasses - 1; c >= 0; c--) begin
        $display("  %-12s %3d jobs (%0d telling the values apart), %3d descriptors, %3d records",
                 live_name(live_class_e'(c)), live_jobs[c], live_telling[c], live_descs[c],
                 live_recs[c]);
      end
      if (live_mixed_recs != 0)
        $display("  %0d records of jobs in different classes", live_mixed_recs);
    end
    for (int c = 0; c < LiveClasses; c++) begin
      if (live_declared[c] && (live_descs[c] == 0 || live_telling[c] == 0)) begin
        $fatal(1, "class %s is declared but has %0d descriptors and %0d telling jobs", live_name(
               live_class_e'(c)), live_descs[c], live_telling[c]);
      end
    end
    $display("measure: largest decode cycles seen in the case %0d", max_decode_cycles);
    $display("%0d checks in %0d cycles", checks, cycle);

    // Budget verdict
    if (budget_misses != 0) begin
      $fatal(1, "budget miss: %s (%0d misses in the case)", budget_first, budget_misses);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
