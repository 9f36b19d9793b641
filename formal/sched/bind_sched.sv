// Scheduler proof properties, checked in the unit testbench with the completion bound of the proof
bind tb_sched fv_sched #(
    .NumEngines(NumEngines),
    .MaxCount  (1),
    .MaxSizes  (1),
    .RetireWait(2),
    .StatWait  (1),
    .JobWait   (1),
    .IdleWait  (1),
    .SlotBound (26)
) u_fv_sched (
    .clk_i           (dut.clk_i),
    .rst_ni          (dut.rst_ni),
    .slot_strobe_i   (dut.slot_strobe_i),
    .enable_i        (dut.enable_i),
    .bank_i          (dut.bank_i),
    .dec_valid_i     (dut.dec_valid_i),
    .rcv_idle_i      (dut.rcv_idle_i),
    .screen_enable_i (dut.screen_enable_i),
    .screen_thresh_i (dut.screen_thresh_i),
    .mstop_bounds_i  (dut.mstop_bounds_i),
    .energy_i        (dut.energy_i),
    .energy_pending_i(dut.energy_pending_i),
    .job_ready_i     (dut.job_ready_i),
    .res_valid_i     (dut.res_valid_i),
    .res_job_i       (dut.res_job_i),
    .retire_valid_i  (dut.retire_valid_i),
    .retire_i        (dut.retire_i),
    .stat_ready_i    (dut.stat_ready_i)
);
