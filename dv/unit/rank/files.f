rtl/hnd_pkg.sv
rtl/hnd_scl_rank.sv
dv/unit/rank/tb_rank.sv
