// ============================================================================
// tb_gate_activity.sv : switching activity dump of the tb_core netlist run
// ============================================================================

module tb_gate_activity;

  string path;

  // SAIF or VCD, as the image was built (--trace-saif or --trace-vcd)
  initial begin
    if ($value$plusargs("activity=%s", path)) begin
      $dumpfile(path);
      $dumpvars(0, tb_core.dut);
    end
  end

endmodule

bind tb_core tb_gate_activity u_activity ();
