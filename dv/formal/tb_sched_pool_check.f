-f dv/unit/sched/tb_sched.f
