# Pointer tables at 4 slots and 3 stages, and at the engine size of 8 slots and 9 stages
[tasks]
small
full

[options]
mode prove
timeout 300

[engines]
# The second -l switches off the anytime schedule that sby adds, so that pdr takes the same
# path under any load
abc pdr -l

[script]
small: read_slang -D FORMAL -D SYNTHESIS -I include hnd_pkg.sv hnd_pathmem.sv fv_pathmem.sv --top fv_pathmem
full: read_slang -D FORMAL -D SYNTHESIS -I include -G NumSlots=8 -G NumStages=9 hnd_pkg.sv hnd_pathmem.sv fv_pathmem.sv --top fv_pathmem
prep -top fv_pathmem

[files]
../../rtl/include
../../rtl/hnd_pkg.sv
../../rtl/hnd_pathmem.sv
fv_pathmem.sv
