// Soft-bit store proof properties, checked in the unit testbench
bind tb_ingest fv_ingest u_fv_ingest (
    .clk_i          (u_dut.clk_i),
    .rst_ni         (u_dut.rst_ni),
    .s_axis_tvalid_i(u_dut.s_axis_tvalid_i),
    .s_axis_tdata_i (u_dut.s_axis_tdata_i),
    .s_axis_tuser_i (u_dut.s_axis_tuser_i),
    .s_axis_tlast_i (u_dut.s_axis_tlast_i),
    .turn_start_i   (u_dut.turn_start_i),
    .swap_i         (u_dut.swap_i),
    .store_rd_en_i  (u_dut.store_rd_en_i),
    .store_rd_addr_i(u_dut.store_rd_addr_i),
    .energy_row_i   (u_dut.energy_row_i)
);
