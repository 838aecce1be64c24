// ============================================================================
// tb_ram_probe.sv : macro enable counter bound into the fakeram models
// ============================================================================

module tb_ram_probe (
    input logic clk,
    input logic ce_in
);

  always @(posedge clk) begin
    if (ce_in) tb_ram_pkg::macro_active++;
  end

endmodule

bind fakeram7_64x256 tb_ram_probe probe (
    .clk  (clk),
    .ce_in(ce_in)
);

bind fakeram7_256x256 tb_ram_probe probe (
    .clk  (clk),
    .ce_in(ce_in)
);
