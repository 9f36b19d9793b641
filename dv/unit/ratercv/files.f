rtl/hnd_pkg.sv
rtl/hnd_tables.sv
rtl/hnd_ratercv.sv
dv/unit/ratercv/tb_ratercv.sv
