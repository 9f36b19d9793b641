rtl/hnd_pkg.sv
rtl/hnd_fifo.sv
rtl/hnd_result.sv
rtl/hnd_result_beats.sv
dv/unit/result/tb_result_env.sv
dv/unit/result/tb_result.sv
