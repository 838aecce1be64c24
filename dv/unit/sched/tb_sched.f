dv/unit/sched/tb_sched.sv
formal/sched/gw_sched_pool_check.sv
formal/sched/gw_sched_queue_check.sv
dv/unit/sched/tb_sched_bind.sv
