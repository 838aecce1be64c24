// ============================================================================
// gw_clk_gate.sv : integrated clock gate wrapper
// ============================================================================

module gw_clk_gate #(
    // register bits behind the gate, read by the activity counters of the testbench
    parameter int unsigned BITS = 1
) (
    input  logic clk_i,
    input  logic en_i,
    input  logic force_i,
    output logic clk_o
);

  logic enable;

  assign enable = en_i || force_i;

`ifdef GW_ICG

  // The flow maps this module to the platform's integrated clock gate.
  OPENROAD_CLKGATE u_cell (
      .CK (clk_i),
      .E  (enable),
      .GCK(clk_o)
  );

`elsif FORMAL

  // The proofs run on one clock. The gate is transparent there, and the
  // rule that every data enable of a bank implies its gate enable is proven
  // on its own, so a proof on ungated clocks also holds for gated ones.
  assign clk_o = clk_i;

`else

  // The latch is transparent while the clock is low, so the enable is
  // sampled at the rising edge and clk_o cannot glitch.
  logic enable_latch;

  always_latch begin
    if (!clk_i) begin
      enable_latch = enable;
    end
  end

  assign clk_o = clk_i && enable_latch;

`endif

endmodule
