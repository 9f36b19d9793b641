-f dv/unit/engine/files.f
dv/unit/engine_figures/tb_engine_figures.sv
