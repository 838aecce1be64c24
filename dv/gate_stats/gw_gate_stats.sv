// ============================================================================
// gw_gate_stats.sv : clock gate and core probes for pulse counts
// ============================================================================

// ----------------------------------------------------------------------------
// One clock gate
// ----------------------------------------------------------------------------

module gw_gate_stats_gate #(
    parameter int unsigned BITS = 1
) (
    input logic clk_i,
    input logic en_i,
    input logic force_i,
    input logic clk_o
);

  import gw_gate_stats_pkg::*;

  gate_record record;

  initial begin
    record = new($sformatf("%m"), BITS);
    gates.push_back(record);
  end

  // The core probes register at time 0, so the owner is looked up at the
  // first edge rather than in the initial block.
  always @(posedge clk_i) begin
    if (!record.resolved) resolve(record);
    record.edges++;
    if (en_i || force_i) record.enabled++;
    if (record.core != null) begin
      record.core.edge_offered += BITS;
      if (!(en_i || force_i)) record.core.edge_removed += BITS;
    end
  end

  always @(posedge clk_o) record.pulses++;

endmodule

// ----------------------------------------------------------------------------
// Busy window of one core
// ----------------------------------------------------------------------------

module gw_gate_stats_core (
    input logic clk_i,
    input logic rst_ni,
    input logic busy_i
);

  import gw_gate_stats_pkg::*;

  core_record record;
  string      scope;

  // a declaration inside the initial block would add its own scope to %m
  initial begin
    scope  = parent_of($sformatf("%m"));
    record = new(scope, core_index(scope));
    cores.push_back(record);
  end

  // The gate probes add to the edge sums on the rising edge, and the sums
  // are folded in on the falling edge, so neither side races the other.
  always @(posedge clk_i) begin
    record.edge_seen  = 1'b1;
    record.edge_busy  = busy_i;
    record.edge_reset = !rst_ni;
  end

  always @(negedge clk_i) record.fold();

endmodule
