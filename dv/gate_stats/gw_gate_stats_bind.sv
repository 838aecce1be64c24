// ============================================================================
// gw_gate_stats_bind.sv : binds of the pulse count probes
// ============================================================================

bind gw_clk_gate gw_gate_stats_gate #(
    .BITS(BITS)
) u_gate_stats (
    .clk_i  (clk_i),
    .en_i   (en_i),
    .force_i(force_i),
    .clk_o  (clk_o)
);

bind gw_core gw_gate_stats_core u_gate_stats (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .busy_i(busy_o)
);
