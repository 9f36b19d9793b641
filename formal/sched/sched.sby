# Scheduler at full size (full), with reduced tables (small), and its completion bound with a
# fair environment (bound)
[tasks]
full
small
bound

[options]
mode bmc
timeout 300
full: depth 20
small: depth 26
bound: depth 29

[engines]
smtbmc bitwuzla

[script]
tcl reduce.tcl
full: read_slang -D FORMAL -D SYNTHESIS -D HND_FORMAL -I include hnd_pkg.sv hnd_sched_walk.sv hnd_sched_jobs.sv hnd_sched_rob.sv hnd_sched.sv fv_sched.sv --top fv_sched
small: read_slang -D FORMAL -D SYNTHESIS -D HND_FORMAL -I include hnd_pkg_small.sv hnd_sched_walk.sv hnd_sched_jobs.sv hnd_sched_rob.sv hnd_sched.sv fv_sched.sv --top fv_sched
bound: read_slang -D FORMAL -D SYNTHESIS -D HND_FORMAL -D FV_FAIR -I include -G MaxCount=1 -G MaxSizes=1 -G RetireWait=2 -G StatWait=1 -G JobWait=1 -G IdleWait=1 -G SlotBound=26 hnd_pkg_small.sv hnd_sched_walk.sv hnd_sched_jobs.sv hnd_sched_rob.sv hnd_sched.sv fv_sched.sv --top fv_sched
prep -top fv_sched

[files]
../../rtl/include
../../rtl/hnd_pkg.sv
../../rtl/hnd_sched_walk.sv
../../rtl/hnd_sched_jobs.sv
../../rtl/hnd_sched_rob.sv
../../rtl/hnd_sched.sv
fv_sched.sv
reduce.tcl
