// ============================================================================
// tb_top.f : top-level testbench file list
// ============================================================================
+incdir+dv/top
-f dv/gate_stats/gw_gate_stats.f
dv/top/tb_axi_mem.sv
dv/top/tb_llr_source.sv
dv/top/tb_slot_timer.sv
dv/top/tb_top.sv
