rtl/hnd_pkg.sv
rtl/hnd_tables.sv
-y rtl
rtl/hnd_top.sv
dv/top/tb_top_pkg.sv
dv/top/tb_top_checks.sv
dv/top/tb_top_cover.sv
dv/top/tb_top.sv
dv/top/tb_top_regs.c
