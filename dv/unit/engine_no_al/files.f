-f dv/unit/engine/files.f
dv/unit/engine_no_al/tb_engine_no_al.sv
