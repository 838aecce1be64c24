// ============================================================================
// tb_core_gates.sv : clock gate activity and force check for tb_core
// ============================================================================

package tb_core_gates_pkg;

  int     gates;
  longint bits;
  longint gated_bit_cycles;
  longint clocked_bit_cycles;
  longint idle_enabled_bit_cycles;
  int     force_misses;
  int     clk_on_run;
  int     idle_run;

endpackage

// ----------------------------------------------------------------------------
// One probe per gw_clk_gate
// ----------------------------------------------------------------------------

module tb_core_gate_probe #(
    parameter int unsigned BITS = 1
) (
    input logic clk_i,
    input logic en_i,
    input logic force_i
);

  import tb_core_gates_pkg::*;

  initial begin
    gates++;
    bits += BITS;
  end

  // clk_on_i passes one boundary register, so three cycles of margin suffice
  always @(posedge clk_i) begin
    if (en_i || force_i) begin
      clocked_bit_cycles += BITS;
    end else begin
      gated_bit_cycles += BITS;
    end
    if (idle_run >= 8 && en_i) idle_enabled_bit_cycles += BITS;
    if (clk_on_run >= 3 && force_i !== 1'b1) begin
      if (force_misses < 5) $display("%%Error: %m has force_i low with clk_on_i high at %0t", $time);
      force_misses++;
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Summary
// ----------------------------------------------------------------------------

module tb_core_gate_report (
    input logic clk,
    input logic rst_n,
    input logic clk_on,
    input logic start,
    input logic busy
);

  import tb_core_gates_pkg::*;

  always @(posedge clk) begin
    clk_on_run <= (clk_on && rst_n) ? clk_on_run + 1 : 0;
    idle_run   <= (!busy && !start) ? idle_run + 1 : 0;
  end

  final begin
    real share;
    share = 0.0;
    if (gated_bit_cycles + clocked_bit_cycles > 0) begin
      share = 100.0 * real'(gated_bit_cycles) / real'(gated_bit_cycles + clocked_bit_cycles);
    end
    $display("clock gates: %0d gates over %0d register bits, %.1f %% of bit cycles gated", gates, bits,
             share);
    $display("clock gates: %0d bit cycles enabled with the core idle for 8 cycles or more",
             idle_enabled_bit_cycles);
    if (force_misses != 0) begin
      $display("%%Error: %0d gate cycles with force_i low while clk_on_i was high", force_misses);
    end
  end

endmodule

bind gw_clk_gate tb_core_gate_probe #(.BITS(BITS)) gate_probe (
    .clk_i  (clk_i),
    .en_i   (en_i),
    .force_i(force_i)
);

bind tb_core tb_core_gate_report gate_report (
    .clk   (clk),
    .rst_n (rst_n),
    .clk_on(clk_on),
    .start (start),
    .busy  (busy)
);
