// ============================================================================
// asap7_icg.v : integrated clock gate model of ASAP7
// ============================================================================

// The latch is open while CLK is low, so an enable that changes after the
// rising edge reaches GCLK only at the next rising edge. Used in place of the
// library model in both simulators.

module ICGx1_ASAP7_75t_R (
  output GCLK,
  input  ENA,
  input  SE,
  input  CLK
);

  reg enable;

  always @(CLK or ENA or SE)
    if (!CLK) enable = ENA | SE;

  assign GCLK = CLK & enable;

endmodule
