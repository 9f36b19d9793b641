-f dv/unit/engine/files.f
dv/unit/engine_no_et/tb_engine_no_et.sv
