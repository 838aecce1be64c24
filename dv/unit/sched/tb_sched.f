dv/unit/sched/tb_sched.sv
formal/sched/gw_sched_pool_check.sv
formal/sched/gw_sched_queue_check.sv
dv/unit/sched/tb_sched_bind.sv
formal/sched/gw_sched_slots_check.sv
formal/sched/gw_sched_halves_check.sv
formal/sched/gw_sched_dispatch_check.sv
formal/sched/gw_sched_records_check.sv
formal/sched/gw_sched_cores_check.sv
formal/sched/gw_sched_alloc_bind.sv
