rtl/hnd_pkg.sv
rtl/hnd_sched_walk.sv
rtl/hnd_sched_jobs.sv
rtl/hnd_sched_rob.sv
rtl/hnd_sched_screen.sv
rtl/hnd_sched.sv
dv/unit/sched/tb_sched.sv
