# Sorter at NumOut = 4: the best 4 of 8 candidates under the tie rule
[options]
mode prove
timeout 300
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I include hnd_pkg.sv hnd_pmsort.sv fv_pmsort.sv --top fv_pmsort
prep -top fv_pmsort

[files]
../../rtl/include
../../rtl/hnd_pkg.sv
../../rtl/hnd_pmsort.sv
fv_pmsort.sv
