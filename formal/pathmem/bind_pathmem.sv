// Pointer table proof properties, checked in every engine
bind hnd_scl fv_pathmem #(
    .NumSlots (ListSize),
    .NumStages(NMaxLog)
) u_fv_pathmem (
    .clk_i     (u_pathmem.clk_i),
    .rst_ni    (u_pathmem.rst_ni),
    .init_i    (u_pathmem.init_i),
    .live_i    (u_pathmem.live_i),
    .fork_i    (u_pathmem.fork_i),
    .parent_i  (u_pathmem.parent_i),
    .wr_i      (u_pathmem.wr_i),
    .wr_stage_i(u_pathmem.wr_stage_i),
    .wr_mask_i (u_pathmem.wr_mask_i),
    .rd_i      (u_pathmem.rd_i),
    .rd_stage_i(u_pathmem.rd_stage_i)
);
