-f dv/unit/sched/tb_sched.f
formal/sched/gw_sched_pool_check.sv
formal/sched/gw_sched_pool_bind.sv
