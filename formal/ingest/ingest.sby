# Soft-bit store ownership, with both store RAMs as black boxes
[options]
mode prove
timeout 300

[engines]
# The second -l switches off the anytime schedule that sby adds, so that pdr takes the same
# path under any load
abc pdr -l

[script]
read_slang -D FORMAL -D SYNTHESIS -I include --blackboxed-module hnd_ram_1p hnd_pkg.sv hnd_ram_1p.sv hnd_ingest_store.sv hnd_ingest_energy.sv hnd_ingest.sv fv_ingest.sv --top fv_ingest
prep -top fv_ingest

[files]
../../rtl/include
../../rtl/hnd_pkg.sv
../../rtl/hnd_ram_1p.sv
../../rtl/hnd_ingest_store.sv
../../rtl/hnd_ingest_energy.sv
../../rtl/hnd_ingest.sv
fv_ingest.sv
