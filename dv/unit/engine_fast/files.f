-f dv/unit/engine/files.f
dv/unit/engine_fast/tb_engine_fast.sv
