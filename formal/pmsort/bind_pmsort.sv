// Sorter proof properties, checked on both sorters of the unit testbench
bind tb_pmsort fv_pmsort #(
    .NumOut(4)
) u_fv_small (
    .clk_i   (u_small.clk_i),
    .rst_ni  (u_small.rst_ni),
    .flush_i (u_small.flush_i),
    .valid_i (u_small.valid_i),
    .short_i (u_small.short_i),
    .active_i(u_small.active_i),
    .metric_i(u_small.metric_i)
);

bind tb_pmsort fv_pmsort #(
    .NumOut(8)
) u_fv_big (
    .clk_i   (u_big.clk_i),
    .rst_ni  (u_big.rst_ni),
    .flush_i (u_big.flush_i),
    .valid_i (u_big.valid_i),
    .short_i (u_big.short_i),
    .active_i(u_big.active_i),
    .metric_i(u_big.metric_i)
);
