rtl/hnd_pkg.sv
rtl/hnd_pmsort.sv
dv/unit/pmsort/tb_pmsort.sv
