// ============================================================================
// gw_gate_stats.f : pulse count package, probes and binds
// ============================================================================
+define+GW_GATE_STATS
dv/gate_stats/gw_gate_stats_pkg.sv
dv/gate_stats/gw_gate_stats.sv
dv/gate_stats/gw_gate_stats_bind.sv
