rtl/hnd_pkg.sv
rtl/hnd_csr_bank.sv
rtl/hnd_csr_mstop.sv
rtl/hnd_csr.sv
dv/unit/csr/hnd_regs_dpi.c
dv/unit/csr/tb_csr.sv
