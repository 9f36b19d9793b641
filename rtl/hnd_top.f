+incdir+rtl/include
rtl/hnd_pkg.sv
rtl/hnd_tables.sv
rtl/hnd_rst_sync.sv
rtl/hnd_ram_1p.sv
rtl/hnd_code.sv
rtl/hnd_crc.sv
rtl/hnd_crc_apply.sv
rtl/hnd_crc_fetch.sv
rtl/hnd_crc_final.sv
rtl/hnd_crc_payload.sv
rtl/hnd_crc_pos.sv
rtl/hnd_csr.sv
rtl/hnd_csr_bank.sv
rtl/hnd_csr_mstop.sv
rtl/hnd_ingest_store.sv
rtl/hnd_ingest_energy.sv
rtl/hnd_ingest.sv
rtl/hnd_pathmem.sv
rtl/hnd_pmsort.sv
rtl/hnd_ratercv.sv
rtl/hnd_result.sv
rtl/hnd_result_beats.sv
rtl/hnd_fifo.sv
rtl/hnd_sched_screen.sv
rtl/hnd_sched.sv
rtl/hnd_sched_jobs.sv
rtl/hnd_sched_rob.sv
rtl/hnd_sched_walk.sv
rtl/hnd_scl.sv
rtl/hnd_scl_chbuf.sv
rtl/hnd_scl_evtq.sv
rtl/hnd_scl_walk.sv
rtl/hnd_scl_ctrl.sv
rtl/hnd_scl_list.sv
rtl/hnd_scl_mstop.sv
rtl/hnd_scl_gate.sv
rtl/hnd_scl_rank.sv
rtl/hnd_scl_nodecap.sv
rtl/hnd_scl_beta.sv
rtl/hnd_scl_fork.sv
rtl/hnd_scl_node.sv
rtl/hnd_scl_nodeseq.sv
rtl/hnd_scl_llrslice.sv
rtl/hnd_scl_llrmem.sv
rtl/hnd_scl_pe.sv
rtl/hnd_scl_psum.sv
rtl/hnd_scl_result.sv
rtl/hnd_port_checks.sv
rtl/hnd_top.sv
