rtl/hnd_pkg.sv
rtl/hnd_tables.sv
rtl/hnd_crc_pos.sv
rtl/hnd_crc_final.sv
rtl/hnd_fifo.sv
rtl/hnd_crc_fetch.sv
rtl/hnd_crc_apply.sv
rtl/hnd_crc_payload.sv
rtl/hnd_crc.sv
dv/unit/crc/tb_crc.sv
