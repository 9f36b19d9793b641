-f dv/top/files.f
dv/top/figures/tb_top_figures.sv
