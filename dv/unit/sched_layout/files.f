-f dv/unit/sched/files.f
