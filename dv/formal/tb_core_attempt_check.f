-f dv/unit/core/tb_core.f
formal/core/gw_core_attempt_check.sv
formal/core/gw_core_attempt_bind.sv
