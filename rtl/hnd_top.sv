// Hunedoara-SCL top level
//
// The soft-bit store, the slot scheduler with code construction and rate recovery,
// one or two list engines and the result writer, all on one clock. The reset is
// asserted asynchronously and released through the synchronizer, and every unit
// runs from the synchronized reset. The adaptive list needs the fast nodes, so a
// plain build leaves it out whatever AdaptiveList says.
module hnd_top
  import hnd_pkg::*;
#(
    parameter int unsigned NumEngines = DefaultNumEngines,
    parameter bit FastNodes = DefaultFastNodes,
    parameter bit EarlyTerm = DefaultEarlyTerm,
    parameter bit AdaptiveList = DefaultAdaptiveList
) (
    input logic clk_i,
    input logic rst_ni,

    // Soft bits
    input  logic               s_axis_tvalid_i,
    output logic               s_axis_tready_o,
    input  logic [StreamW-1:0] s_axis_tdata_i,
    input  logic [   CceW-1:0] s_axis_tuser_i,
    input  logic               s_axis_tlast_i,

    // Frame timer
    input logic slot_strobe_i,

    // Registers
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    // Result writes
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,

    output logic irq_o
);

  localparam bit Adaptive = AdaptiveList && FastNodes;

  // Reset release
  logic rst_n;

  hnd_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Fixed write attributes
  assign m_axi_awid_o    = '0;
  assign m_axi_awsize_o  = 3'($clog2(AxiStrbW));
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o  = 3'b000;
  assign m_axi_wstrb_o   = '1;

  // Registers and configuration banks
  ctrl_t                          ctrl;
  bank_t                          bank;
  logic                           turn_start;
  logic                           swap;
  logic                           abort;
  logic                           turn_active;
  logic                           walking;
  logic                           in_flight;
  logic                           ingest_half;
  logic          [  SlotNumW-1:0] slot_count;
  logic                           slot_stats_valid;
  slot_stats_t                    slot_stats;
  logic          [  RingIdxW-1:0] desc_wr_idx;
  logic          [  RingIdxW-1:0] stat_wr_idx;
  logic                           sched_idle;

  // Metric-stop file and its read port
  reg_req_t                       mstop_reg_req;
  reg_rsp_t                       mstop_reg_rsp;
  logic          [NumEngines-1:0] mstop_req_valid;
  mstop_req_t    [NumEngines-1:0] mstop_req;
  logic          [NumEngines-1:0] mstop_gnt;
  logic          [NumEngines-1:0] mstop_rsp_valid;
  mstop_copy_t                    mstop_rsp;
  logic          [NumEngines-1:0] eng_busy;

  // Static screen configuration
  screen_file_t                   screen_thresh;
  mstop_bounds_t                  mstop_bounds;

  // Events
  logic                           evt_framing_err;
  logic                           evt_strobe_err;
  logic                           evt_slot_lost;
  logic                           evt_overrun;
  logic                           evt_desc_ovf;
  logic                           evt_stat_ovf;
  logic                           evt_bus_err;
  logic                           evt_slot_done;
  logic                           evt_desc_written;

  hnd_csr #(
      .NumEngines  (NumEngines),
      .FastNodes   (FastNodes),
      .EarlyTerm   (EarlyTerm),
      .AdaptiveList(Adaptive)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .apb_psel_i        (apb_psel_i),
      .apb_penable_i     (apb_penable_i),
      .apb_pwrite_i      (apb_pwrite_i),
      .apb_paddr_i       (apb_paddr_i),
      .apb_pwdata_i      (apb_pwdata_i),
      .apb_pstrb_i       (apb_pstrb_i),
      .apb_prdata_o      (apb_prdata_o),
      .apb_pready_o      (apb_pready_o),
      .apb_pslverr_o     (apb_pslverr_o),
      .turn_start_i      (turn_start),
      .ctrl_o            (ctrl),
      .bank_o            (bank),
      .turn_active_i     (turn_active),
      .sched_idle_i      (sched_idle),
      .walking_i         (walking),
      .in_flight_i       (in_flight),
      .ingest_half_i     (ingest_half),
      .slot_count_i      (slot_count),
      .slot_stats_valid_i(slot_stats_valid),
      .slot_stats_i      (slot_stats),
      .desc_wr_idx_i     (desc_wr_idx),
      .stat_wr_idx_i     (stat_wr_idx),
      .evt_framing_err_i (evt_framing_err),
      .evt_strobe_err_i  (evt_strobe_err),
      .evt_slot_lost_i   (evt_slot_lost),
      .evt_overrun_i     (evt_overrun),
      .evt_desc_ovf_i    (evt_desc_ovf),
      .evt_stat_ovf_i    (evt_stat_ovf),
      .evt_bus_err_i     (evt_bus_err),
      .evt_slot_done_i   (evt_slot_done),
      .evt_desc_written_i(evt_desc_written),
      .mstop_reg_req_o   (mstop_reg_req),
      .mstop_reg_rsp_i   (mstop_reg_rsp),
      .engines_busy_i    (|eng_busy),
      .irq_o             (irq_o)
  );

  hnd_csr_mstop #(
      .NumEngines  (NumEngines),
      .EarlyTerm   (EarlyTerm),
      .AdaptiveList(Adaptive)
  ) u_csr_mstop (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .reg_req_i      (mstop_reg_req),
      .reg_rsp_o      (mstop_reg_rsp),
      .req_valid_i    (mstop_req_valid),
      .req_i          (mstop_req),
      .gnt_o          (mstop_gnt),
      .rsp_valid_o    (mstop_rsp_valid),
      .rsp_o          (mstop_rsp),
      .screen_thresh_o(screen_thresh),
      .bounds_o       (mstop_bounds),
      .engines_busy_i (|eng_busy)
  );

  // Soft-bit store
  logic                                              store_rd_en;
  logic        [     StoreAddrW-1:0]                 store_rd_addr;
  logic        [        StreamW-1:0]                 store_rd_data;
  logic        [    CcesPerHalf-1:0]                 dec_valid;

  // CCE energies of the decode half
  logic        [EnergyReadPorts-1:0][EnergyRowW-1:0] energy_row;
  energy_row_t [EnergyReadPorts-1:0]                 energy;
  logic                                              energy_pending;

  hnd_ingest u_ingest (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axis_tvalid_i (s_axis_tvalid_i),
      .s_axis_tready_o (s_axis_tready_o),
      .s_axis_tdata_i  (s_axis_tdata_i),
      .s_axis_tuser_i  (s_axis_tuser_i),
      .s_axis_tlast_i  (s_axis_tlast_i),
      .turn_start_i    (turn_start),
      .swap_i          (swap),
      .store_rd_en_i   (store_rd_en),
      .store_rd_addr_i (store_rd_addr),
      .store_rd_data_o (store_rd_data),
      .dec_valid_o     (dec_valid),
      .energy_row_i    (energy_row),
      .energy_o        (energy),
      .energy_pending_o(energy_pending),
      .ingest_half_o   (ingest_half),
      .framing_err_o   (evt_framing_err)
  );

  // Scheduler
  logic                                 job_valid;
  logic                                 job_ready;
  job_t                                 job;
  logic      [NumEngines-1:0]           res_valid;
  logic      [NumEngines-1:0]           res_ready;
  eng_res_t  [NumEngines-1:0]           res;
  logic      [NumEngines-1:0][JobW-1:0] res_job;
  logic                                 retire_valid;
  retire_t                              retire;
  logic                                 stat_valid;
  logic                                 stat_ready;
  stat_req_t                            stat;
  logic                                 rcv_idle;

  for (genvar e = 0; e < NumEngines; e++) begin : gen_res_job
    assign res_job[e] = res[e].job.job;
  end

  hnd_sched #(
      .NumEngines(NumEngines)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .slot_strobe_i     (slot_strobe_i),
      .enable_i          (ctrl.enable),
      .screen_enable_i   (ctrl.screen_enable),
      .screen_thresh_i   (screen_thresh),
      .mstop_bounds_i    (mstop_bounds),
      .bank_i            (bank),
      .turn_start_o      (turn_start),
      .swap_o            (swap),
      .abort_o           (abort),
      .dec_valid_i       (dec_valid),
      .rcv_idle_i        (rcv_idle),
      .energy_row_o      (energy_row),
      .energy_i          (energy),
      .energy_pending_i  (energy_pending),
      .job_valid_o       (job_valid),
      .job_ready_i       (job_ready),
      .job_o             (job),
      .res_valid_i       (res_valid),
      .res_job_i         (res_job),
      .retire_valid_i    (retire_valid),
      .retire_i          (retire),
      .stat_valid_o      (stat_valid),
      .stat_ready_i      (stat_ready),
      .stat_o            (stat),
      .slot_count_o      (slot_count),
      .turn_active_o     (turn_active),
      .walking_o         (walking),
      .in_flight_o       (in_flight),
      .idle_o            (sched_idle),
      .slot_stats_valid_o(slot_stats_valid),
      .slot_stats_o      (slot_stats),
      .evt_strobe_err_o  (evt_strobe_err),
      .evt_slot_lost_o   (evt_slot_lost),
      .evt_overrun_o     (evt_overrun)
  );

  // Code construction
  logic      cjob_valid;
  logic      cjob_ready;
  code_job_t cjob;

  hnd_code u_code (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .abort_i     (abort),
      .job_valid_i (job_valid),
      .job_ready_o (job_ready),
      .job_i       (job),
      .cjob_valid_o(cjob_valid),
      .cjob_ready_i(cjob_ready),
      .cjob_o      (cjob)
  );

  // Rate recovery and channel-buffer loads
  logic      [NumEngines-1:0][1:0] eng_free_bufs;
  logic      [NumEngines-1:0]      eng_load_buf;
  logic      [NumEngines-1:0]      chbuf_wr_valid;
  chbuf_wr_t                       chbuf_wr;
  logic      [NumEngines-1:0]      load_done;
  logic                            load_buf;
  code_job_t                       load_job;

  hnd_ratercv #(
      .NumEngines(NumEngines)
  ) u_ratercv (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .abort_i         (abort),
      .cjob_valid_i    (cjob_valid),
      .cjob_ready_o    (cjob_ready),
      .cjob_i          (cjob),
      .store_rd_en_o   (store_rd_en),
      .store_rd_addr_o (store_rd_addr),
      .store_rd_data_i (store_rd_data),
      .eng_free_bufs_i (eng_free_bufs),
      .eng_load_buf_i  (eng_load_buf),
      .chbuf_wr_valid_o(chbuf_wr_valid),
      .chbuf_wr_o      (chbuf_wr),
      .load_done_o     (load_done),
      .load_buf_o      (load_buf),
      .load_job_o      (load_job),
      .idle_o          (rcv_idle)
  );

  // List engines
  for (genvar e = 0; e < NumEngines; e++) begin : gen_engine
    hnd_scl #(
        .FastNodes   (FastNodes),
        .EarlyTerm   (EarlyTerm),
        .AdaptiveList(Adaptive)
    ) u_scl (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .abort_i          (abort),
        .et_enable_i      (ctrl.et_enable),
        .al_enable_i      (ctrl.al_enable),
        .margin_thresh_i  (ctrl.margin_thresh),
        .busy_o           (eng_busy[e]),
        .mstop_req_valid_o(mstop_req_valid[e]),
        .mstop_req_o      (mstop_req[e]),
        .mstop_gnt_i      (mstop_gnt[e]),
        .mstop_rsp_valid_i(mstop_rsp_valid[e]),
        .mstop_rsp_i      (mstop_rsp),
        .free_bufs_o      (eng_free_bufs[e]),
        .load_buf_o       (eng_load_buf[e]),
        .chbuf_wr_valid_i (chbuf_wr_valid[e]),
        .chbuf_wr_i       (chbuf_wr),
        .load_done_i      (load_done[e]),
        .load_buf_i       (load_buf),
        .load_job_i       (load_job),
        .res_valid_o      (res_valid[e]),
        .res_ready_i      (res_ready[e]),
        .res_o            (res[e])
    );
  end

  // Result writer
  hnd_result #(
      .NumEngines(NumEngines),
      .EarlyTerm (EarlyTerm)
  ) u_result (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .ctrl_i            (ctrl),
      .res_valid_i       (res_valid),
      .res_ready_o       (res_ready),
      .res_i             (res),
      .stat_valid_i      (stat_valid),
      .stat_ready_o      (stat_ready),
      .stat_i            (stat),
      .retire_valid_o    (retire_valid),
      .retire_o          (retire),
      .m_axi_awvalid_o   (m_axi_awvalid_o),
      .m_axi_awready_i   (m_axi_awready_i),
      .m_axi_awaddr_o    (m_axi_awaddr_o),
      .m_axi_awlen_o     (m_axi_awlen_o),
      .m_axi_wvalid_o    (m_axi_wvalid_o),
      .m_axi_wready_i    (m_axi_wready_i),
      .m_axi_wdata_o     (m_axi_wdata_o),
      .m_axi_wlast_o     (m_axi_wlast_o),
      .m_axi_bvalid_i    (m_axi_bvalid_i),
      .m_axi_bready_o    (m_axi_bready_o),
      .m_axi_bresp_i     (m_axi_bresp_i),
      .desc_wr_idx_o     (desc_wr_idx),
      .stat_wr_idx_o     (stat_wr_idx),
      .evt_slot_done_o   (evt_slot_done),
      .evt_desc_written_o(evt_desc_written),
      .evt_desc_ovf_o    (evt_desc_ovf),
      .evt_stat_ovf_o    (evt_stat_ovf),
      .evt_bus_err_o     (evt_bus_err)
  );

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{apb_pprot_i, m_axi_bid_i};

  // Port protocols, in simulation only
`ifndef SYNTHESIS
  hnd_port_checks #(
      .AdaptiveList(Adaptive)
  ) u_port_checks (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_i(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .apb_psel_i     (apb_psel_i),
      .apb_penable_i  (apb_penable_i),
      .apb_pwrite_i   (apb_pwrite_i),
      .apb_paddr_i    (apb_paddr_i),
      .apb_pwdata_i   (apb_pwdata_i),
      .apb_pstrb_i    (apb_pstrb_i),
      .apb_pprot_i    (apb_pprot_i),
      .apb_prdata_i   (apb_prdata_o),
      .apb_pready_i   (apb_pready_o),
      .apb_pslverr_i  (apb_pslverr_o),
      .m_axi_awvalid_i(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_i   (m_axi_awid_o),
      .m_axi_awaddr_i (m_axi_awaddr_o),
      .m_axi_awlen_i  (m_axi_awlen_o),
      .m_axi_awsize_i (m_axi_awsize_o),
      .m_axi_awburst_i(m_axi_awburst_o),
      .m_axi_awcache_i(m_axi_awcache_o),
      .m_axi_awprot_i (m_axi_awprot_o),
      .m_axi_wvalid_i (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_i  (m_axi_wdata_o),
      .m_axi_wstrb_i  (m_axi_wstrb_o),
      .m_axi_wlast_i  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_i (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .irq_i          (irq_o)
  );
`endif

endmodule
