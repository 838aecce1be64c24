// ============================================================================
// tb_gate_stats.sv : unit test of the pulse count probes
// ============================================================================

// ----------------------------------------------------------------------------
// Stand-in core with its own gates
// ----------------------------------------------------------------------------

module tb_gate_stats_core #(
    parameter int unsigned GATES     = 3,
    parameter int unsigned BITS_BASE = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             busy,
    input logic             force_on,
    input logic [GATES-1:0] en
);

  logic [GATES-1:0] gated;
  logic [GATES-1:0] en_q;
  logic             busy_q;

  // enables and busy from flops, so that they change at the edge they are sampled on, as in gw_core
  always_ff @(posedge clk) begin
    en_q   <= en;
    busy_q <= busy;
  end

  gw_gate_stats_core u_probe (
      .clk_i (clk),
      .rst_ni(rst_n),
      .busy_i(busy_q)
  );

  for (genvar g = 0; g < GATES; g++) begin : g_gate
    gw_clk_gate #(
        .BITS(BITS_BASE + 7 * g)
    ) u_gate (
        .clk_i  (clk),
        .en_i   (en_q[g]),
        .force_i(force_on),
        .clk_o  (gated[g])
    );
  end

endmodule

// ----------------------------------------------------------------------------
// Testbench
// ----------------------------------------------------------------------------

module tb_gate_stats;

  import gw_gate_stats_pkg::*;

  localparam int unsigned Cores       = 2;
  localparam int unsigned Gates       = 3;
  localparam int unsigned BitsBase    = 16;
  localparam int unsigned OutsideBits = 5;
  localparam int unsigned Cycles      = 4000;

  logic             clk = 1'b0;
  logic             rst_n;
  logic [Cores-1:0] busy;
  logic [Cores-1:0] force_on;
  logic [Gates-1:0] en           [Cores];
  logic             outside_en;
  logic             outside_clk;

  always #5 clk = ~clk;

  for (genvar c = 0; c < Cores; c++) begin : g_core
    tb_gate_stats_core #(
        .GATES    (Gates),
        .BITS_BASE(BitsBase)
    ) u_core (
        .clk     (clk),
        .rst_n   (rst_n),
        .busy    (busy[c]),
        .force_on(force_on[c]),
        .en      (en[c])
    );
  end

  gw_clk_gate #(
      .BITS(OutsideBits)
  ) u_outside_gate (
      .clk_i  (clk),
      .en_i   (outside_en),
      .force_i(1'b0),
      .clk_o  (outside_clk)
  );

  // --------------------------------------------------------------------------
  // Expected counts
  // --------------------------------------------------------------------------

  longint busy_cycles    [Cores];
  longint busy_offered   [Cores];
  longint busy_removed   [Cores];
  longint run_cycles     [Cores];
  longint run_offered    [Cores];
  longint run_removed    [Cores];
  longint outside_edges;
  longint outside_removed;
  logic   [Gates-1:0] en_last   [Cores];
  logic   [Cores-1:0] busy_last;

  initial begin
    for (int c = 0; c < Cores; c++) begin
      busy_cycles[c]  = 0;
      busy_offered[c] = 0;
      busy_removed[c] = 0;
      run_cycles[c]   = 0;
      run_offered[c]  = 0;
      run_removed[c]  = 0;
    end
    outside_edges   = 0;
    outside_removed = 0;
  end

  // Inputs change on the falling edge only, so they are stable here. The
  // stand-in cores see them through a flop, one edge later.
  always @(posedge clk) begin
    outside_edges++;
    if (!outside_en) outside_removed++;
    if (rst_n) begin
      for (int c = 0; c < Cores; c++) begin
        longint offered;
        longint removed;
        offered = 0;
        removed = 0;
        for (int g = 0; g < Gates; g++) begin
          offered += BitsBase + 7 * g;
          if (!en_last[c][g] && !force_on[c]) removed += BitsBase + 7 * g;
        end
        run_cycles[c]++;
        run_offered[c] += offered;
        run_removed[c] += removed;
        if (busy_last[c]) begin
          busy_cycles[c]++;
          busy_offered[c] += offered;
          busy_removed[c] += removed;
        end
      end
    end
    for (int c = 0; c < Cores; c++) en_last[c] = en[c];
    busy_last = busy;
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  int errors = 0;

  task automatic expect_count(string what, longint got, longint want);
    if (got != want) begin
      $display("%%Error: %s is %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  task automatic expect_errors(string what, int got, int want);
    if (got != want) begin
      $display("%%Error: %s gave %0d errors, expected %0d", what, got, want);
      errors++;
    end else begin
      $display("check: %s gave %0d errors as expected", what, got);
    end
  endtask

  task automatic check_records();
    core_record found[$];
    gate_record outside[$];
    int         reported;

    reported = report();
    expect_errors("report", reported, 0);
    expect_count("cores registered", cores.size(), Cores);
    expect_count("gates registered", gates.size(), Cores * Gates + 1);

    for (int c = 0; c < Cores; c++) begin
      found.delete();
      foreach (cores[i]) if (cores[i].index == c) found.push_back(cores[i]);
      if (found.size() != 1) begin
        $display("%%Error: core %0d registered %0d times", c, found.size());
        errors++;
        continue;
      end
      expect_count($sformatf("core %0d busy cycles", c), found[0].busy_cycles, busy_cycles[c]);
      expect_count($sformatf("core %0d busy offered", c), found[0].busy_offered, busy_offered[c]);
      expect_count($sformatf("core %0d busy removed", c), found[0].busy_removed, busy_removed[c]);
      expect_count($sformatf("core %0d run cycles", c), found[0].run_cycles, run_cycles[c]);
      expect_count($sformatf("core %0d run offered", c), found[0].run_offered, run_offered[c]);
      expect_count($sformatf("core %0d run removed", c), found[0].run_removed, run_removed[c]);
    end

    foreach (gates[i]) if (gates[i].core == null) outside.push_back(gates[i]);
    if (outside.size() != 1) begin
      $display("%%Error: %0d gates outside the cores, expected 1", outside.size());
      errors++;
    end else begin
      expect_count("outside gate edges", outside[0].edges, outside_edges);
      expect_count("outside gate removed edges", outside[0].edges - outside[0].enabled, outside_removed);
    end

    if (busy_removed[0] == 0 || busy_removed[1] != 0 || run_removed[1] == 0)
      $display("%%Error: the stimulus left the removed counts without their intended pattern");
  endtask

  // Each case must give its exact error count, to show that a missing
  // gate, a lost edge or a removed pulse with the clocks held on fails.
  task automatic check_failures();
    core_record none[$];
    gate_record no_gates[$];
    core_record idle_core;
    core_record short_core;
    gate_record lone_gate;
    gate_record bad_gate;
    core_record with_idle[$];
    core_record with_short[$];
    gate_record with_lone[$];
    gate_record with_bad[$];

    expect_errors("no gate and no core", check(none, no_gates, 1'b0), 1);
    expect_errors("clocks held on, core 0 gated", check(cores, gates, 1'b1), 1);

    idle_core = new("tb_gate_stats.u_idle", 7);
    idle_core.busy_cycles = 10;
    idle_core.run_cycles  = 10;
    with_idle = cores;
    with_idle.push_back(idle_core);
    expect_errors("core without gates", check(with_idle, gates, 1'b0), 1);

    short_core = new("tb_gate_stats.u_short", 8);
    short_core.run_cycles  = 3;
    short_core.run_offered = 8;
    lone_gate = new("tb_gate_stats.u_short.u_gate", 4);
    lone_gate.core = short_core;
    with_short.push_back(short_core);
    with_lone.push_back(lone_gate);
    expect_errors("edges missed by a gate", check(with_short, with_lone, 1'b0), 2);

    bad_gate = new("tb_gate_stats.u_bad", 0);
    bad_gate.enabled = 12;
    bad_gate.pulses  = 11;
    with_bad = gates;
    with_bad.push_back(bad_gate);
    expect_errors("pulse count and BITS = 0", check(cores, with_bad, 1'b0), 2);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    void'($urandom(7));
    rst_n      = 1'b0;
    busy       = '0;
    force_on   = '0;
    outside_en = 1'b0;
    for (int c = 0; c < Cores; c++) en[c] = '0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Core 0 runs gated throughout. Core 1 has its clocks held on from the
    // middle of its first idle gap, so its busy windows remove nothing.
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      busy[0]    = ((cycle / 150) % 3) != 2;
      busy[1]    = (cycle >= 200) && ((cycle / 97) % 2 == 1);
      force_on[0] = ($urandom_range(0, 9) == 0);
      force_on[1] = (cycle >= 130);
      for (int c = 0; c < Cores; c++) begin
        for (int g = 0; g < Gates; g++) begin
          en[c][g] = busy[c] ? ($urandom_range(0, 2) != 0) : ($urandom_range(0, 15) == 0);
        end
      end
      outside_en = $urandom_range(0, 1);
      if (cycle == 1000) rst_n = 1'b0;
      if (cycle == 1010) rst_n = 1'b1;
    end
    @(negedge clk);

    check_records();
    check_failures();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
