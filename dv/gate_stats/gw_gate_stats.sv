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
  core_record owner;
  bit         counting;

  // Without +gate_stats the probes only register, to keep the other tests fast
  initial begin
    counting = $test$plusargs("gate_stats");
    record   = new($sformatf("%m"), BITS);
    gates.push_back(record);
  end

  // The core probes register at time 0, so the owner is looked up at the
  // first edge rather than in the initial block.
  always @(posedge clk_i) begin
    if (counting) begin
      if (!record.resolved) begin
        resolve(record);
        owner = record.core;
      end
      record.edges++;
      if (en_i || force_i) begin
        record.enabled++;
      end else if (owner != null) begin
        owner.edge_removed += BITS;
      end
      if (owner != null) owner.edge_offered += BITS;
    end
  end

  always @(posedge clk_o) begin
    if (counting) record.pulses++;
  end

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
  bit         counting;

  // a declaration inside the initial block would add its own scope to %m
  initial begin
    counting = $test$plusargs("gate_stats");
    scope    = parent_of($sformatf("%m"));
    record = new(scope, core_index(scope));
    cores.push_back(record);
  end

  // The gate probes add to the edge sums on the rising edge, and the sums
  // are folded in on the falling edge, so neither side races the other.
  always @(posedge clk_i) begin
    if (counting) begin
      record.edge_seen  = 1'b1;
      record.edge_busy  = busy_i;
      record.edge_reset = !rst_ni;
    end
  end

  always @(negedge clk_i) begin
    if (counting) record.fold();
  end

endmodule
