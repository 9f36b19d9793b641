rtl/hnd_pkg.sv
rtl/hnd_ram_1p.sv
rtl/hnd_ingest_store.sv
rtl/hnd_ingest_energy.sv
rtl/hnd_ingest.sv
dv/unit/ingest/tb_ingest.sv
