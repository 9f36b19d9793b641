# Scheduler at full size (full, bounded), its safety properties unbounded with reduced tables
# (small, tiny), and its completion bound with a fair environment (live, unbounded), which takes
# the invariants proved by tiny as assumptions
[tasks]
full
small reduced
tiny smallest
live smallest

[options]
full: mode bmc
full: depth 20
small: mode prove
small: depth 6
tiny: mode prove
tiny: depth 6
live: mode prove
timeout 300

[engines]
# Rewrite level 1 needs less solver time at full size than the default level 2
full: smtbmc bitwuzla --rewrite-level=1
small: smtbmc bitwuzla
tiny: smtbmc bitwuzla
# sby always adds -l, the anytime schedule of pdr, and the second -l switches it off. That
# schedule gives each property a slice of elapsed time, so under load pdr takes another path,
# which once ran past the time-out.
live: abc pdr -l

[script]
reduced: tcl reduce.tcl hnd_pkg_reduced.sv TableDepth 4 NumJobs 4 MaxInFlight 2 ClosedSlotDepth 2 SlotNumW 3
smallest: tcl reduce.tcl hnd_pkg_reduced.sv TableDepth 2 NumJobs 2 MaxInFlight 1 ClosedSlotDepth 2 SlotNumW 3
full: read_slang -D FORMAL -D SYNTHESIS -D HND_FORMAL -I include hnd_pkg.sv hnd_sched_walk.sv hnd_sched_jobs.sv hnd_sched_rob.sv hnd_sched_screen.sv hnd_sched.sv fv_sched.sv --top fv_sched
small: read_slang -D FORMAL -D SYNTHESIS -D HND_FORMAL -D FV_INVARIANTS -I include hnd_pkg_reduced.sv hnd_sched_walk.sv hnd_sched_jobs.sv hnd_sched_rob.sv hnd_sched_screen.sv hnd_sched.sv fv_sched.sv --top fv_sched
tiny: read_slang -D FORMAL -D SYNTHESIS -D HND_FORMAL -D FV_INVARIANTS -I include hnd_pkg_reduced.sv hnd_sched_walk.sv hnd_sched_jobs.sv hnd_sched_rob.sv hnd_sched_screen.sv hnd_sched.sv fv_sched.sv --top fv_sched
live: read_slang -D FORMAL -D SYNTHESIS -D HND_FORMAL -D FV_FAIR -D FV_ASSUME_INVARIANTS -I include -G MaxCount=1 -G MaxSizes=1 -G RetireWait=2 -G StatWait=1 -G JobWait=1 -G IdleWait=1 -G SlotBound=26 hnd_pkg_reduced.sv hnd_sched_walk.sv hnd_sched_jobs.sv hnd_sched_rob.sv hnd_sched_screen.sv hnd_sched.sv fv_sched.sv --top fv_sched
prep -top fv_sched

[files]
../../rtl/include
../../rtl/hnd_pkg.sv
../../rtl/hnd_sched_walk.sv
../../rtl/hnd_sched_jobs.sv
../../rtl/hnd_sched_rob.sv
../../rtl/hnd_sched_screen.sv
../../rtl/hnd_sched.sv
fv_sched.sv
reduce.tcl
