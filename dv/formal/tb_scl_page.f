-f dv/unit/scl/tb_scl.f
formal/scl/gw_scl_page_check.sv
formal/scl/gw_scl_page_bind.sv
