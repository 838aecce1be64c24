// ============================================================================
// tb_gate_stats.f : unit testbench of the pulse count probes
// ============================================================================
-f dv/gate_stats/gw_gate_stats.f
dv/gate_stats/tb_gate_stats.sv
