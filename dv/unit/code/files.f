rtl/hnd_pkg.sv
rtl/hnd_tables.sv
rtl/hnd_code.sv
dv/unit/code/tb_code.sv
