// ============================================================================
// gw_gate_stats_pkg.sv : clock pulses offered and removed per core
// ============================================================================

package gw_gate_stats_pkg;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------

  class core_record;
    string  path;
    int     index;

    // sums of the last rising edge, folded in at the falling edge
    bit     edge_seen;
    bit     edge_busy;
    bit     edge_reset;
    longint edge_offered;
    longint edge_removed;

    longint busy_cycles;
    longint busy_offered;
    longint busy_removed;
    longint run_cycles;
    longint run_offered;
    longint run_removed;

    function new(string path, int index);
      this.path  = path;
      this.index = index;
    endfunction

    function void fold();
      if (!edge_seen) return;
      if (!edge_reset) begin
        run_cycles++;
        run_offered += edge_offered;
        run_removed += edge_removed;
        if (edge_busy) begin
          busy_cycles++;
          busy_offered += edge_offered;
          busy_removed += edge_removed;
        end
      end
      edge_seen    = 1'b0;
      edge_offered = 0;
      edge_removed = 0;
    endfunction
  endclass

  class gate_record;
    string       path;
    int unsigned bits;
    bit          resolved;
    core_record  core;
    longint      edges;
    longint      enabled;
    longint      pulses;

    function new(string path, int unsigned bits);
      this.path = path;
      this.bits = bits;
    endfunction
  endclass

  core_record cores[$];
  gate_record gates[$];

  // --------------------------------------------------------------------------
  // Names
  // --------------------------------------------------------------------------

  function automatic string parent_of(string path);
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == ".") return path.substr(0, i - 1);
    end
    return "";
  endfunction

  // A core outside a g_core generate block is the single core of tb_core
  function automatic int core_index(string path);
    string key = "g_core[";
    int    value;
    for (int i = 0; i + key.len() <= path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) == key) begin
        value = 0;
        for (int j = i + key.len(); j < path.len() && path[j] >= "0" && path[j] <= "9"; j++) begin
          value = 10 * value + int'(path[j] - "0");
        end
        return value;
      end
    end
    return 0;
  endfunction

  function automatic bit inside_of(string path, string scope);
    string prefix = {scope, "."};
    return (path.len() > prefix.len()) && (path.substr(0, prefix.len() - 1) == prefix);
  endfunction

  function automatic void resolve(gate_record gate);
    gate.resolved = 1'b1;
    foreach (cores[c]) begin
      if (inside_of(gate.path, cores[c].path)) begin
        gate.core = cores[c];
        return;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  function automatic string fraction(longint removed, longint offered);
    if (offered == 0) return "na";
    return $sformatf("%.6f", real'(removed) / real'(offered));
  endfunction

  // Every gate of a core must see every edge of that core, so the offered
  // sums are fixed by the cycle counts. A gate on another clock breaks this.
  function automatic int check(core_record core_list[$], gate_record gate_list[$], bit expect_zero);
    int errors;
    int busy_cores;

    errors     = 0;
    busy_cores = 0;

    if (gate_list.size() == 0) begin
      $display("gate_stats error: no gw_clk_gate instance was seen");
      errors++;
    end

    foreach (gate_list[g]) begin
      if (gate_list[g].bits == 0) begin
        $display("gate_stats error: %s has BITS = 0", gate_list[g].path);
        errors++;
      end
      if (gate_list[g].pulses != gate_list[g].enabled) begin
        $display("gate_stats error: %s gave %0d clock pulses on %0d enabled edges", gate_list[g].path,
                 gate_list[g].pulses, gate_list[g].enabled);
        errors++;
      end
    end

    foreach (core_list[c]) begin
      int     gate_count;
      longint bits;
      gate_count = 0;
      bits       = 0;
      foreach (gate_list[g]) begin
        if (gate_list[g].core == core_list[c]) begin
          gate_count++;
          bits += gate_list[g].bits;
        end
      end
      if (gate_count == 0) begin
        $display("gate_stats error: core %0d (%s) holds no gw_clk_gate", core_list[c].index, core_list[c].path);
        errors++;
      end
      if (core_list[c].run_offered != bits * core_list[c].run_cycles ||
          core_list[c].busy_offered != bits * core_list[c].busy_cycles) begin
        $display("gate_stats error: core %0d offered %0d and %0d pulses, %0d bits over %0d and %0d cycles",
                 core_list[c].index, core_list[c].run_offered, core_list[c].busy_offered, bits,
                 core_list[c].run_cycles, core_list[c].busy_cycles);
        errors++;
      end
      if (core_list[c].busy_cycles != 0) busy_cores++;
      if (expect_zero && core_list[c].busy_removed != 0) begin
        $display("gate_stats error: core %0d removed %0d pulses while busy with the clocks held on",
                 core_list[c].index, core_list[c].busy_removed);
        errors++;
      end
    end

    if (core_list.size() != 0 && busy_cores == 0) begin
      $display("gate_stats error: no core was busy");
      errors++;
    end
    return errors;
  endfunction

  // --------------------------------------------------------------------------
  // Report
  // --------------------------------------------------------------------------

  // Call between a falling and the next rising edge, so that the pulse
  // counts of the last edge are complete.
  function automatic int summary(bit expect_zero);
    core_record ordered[$];
    string      line;
    int         outside_gates;
    longint     outside_bits;
    longint     outside_offered;
    longint     outside_removed;

    outside_gates   = 0;
    outside_bits    = 0;
    outside_offered = 0;
    outside_removed = 0;

    foreach (gates[g]) begin
      if (!gates[g].resolved) resolve(gates[g]);
    end
    foreach (cores[c]) cores[c].fold();

    // queue methods with a with clause misbehave on class handles in Verilator 5.052
    foreach (cores[c]) begin
      int place;
      place = ordered.size();
      while (place > 0 && ordered[place-1].index > cores[c].index) place--;
      ordered.insert(place, cores[c]);
    end
    foreach (ordered[c]) begin
      int     gate_count;
      longint bits;
      gate_count = 0;
      bits       = 0;
      foreach (gates[g]) begin
        if (gates[g].core == ordered[c]) begin
          gate_count++;
          bits += gates[g].bits;
        end
      end
      line = $sformatf("gate_stats core=%0d gates=%0d bits=%0d", ordered[c].index, gate_count, bits);
      line = {line, $sformatf(" busy_cycles=%0d busy_offered=%0d busy_removed=%0d busy_fraction=%s",
                              ordered[c].busy_cycles, ordered[c].busy_offered, ordered[c].busy_removed,
                              fraction(ordered[c].busy_removed, ordered[c].busy_offered))};
      line = {line, $sformatf(" run_cycles=%0d run_offered=%0d run_removed=%0d run_fraction=%s",
                              ordered[c].run_cycles, ordered[c].run_offered, ordered[c].run_removed,
                              fraction(ordered[c].run_removed, ordered[c].run_offered))};
      $display("%s", line);
    end

    // Gates outside every core have no busy window, and their edges include reset
    foreach (gates[g]) begin
      if (gates[g].core == null) begin
        outside_gates++;
        outside_bits += gates[g].bits;
        outside_offered += gates[g].bits * gates[g].edges;
        outside_removed += gates[g].bits * (gates[g].edges - gates[g].enabled);
      end
    end
    if (outside_gates != 0) begin
      $display("gate_stats outside gates=%0d bits=%0d run_offered=%0d run_removed=%0d run_fraction=%s",
               outside_gates, outside_bits, outside_offered, outside_removed,
               fraction(outside_removed, outside_offered));
    end

    return check(cores, gates, expect_zero);
  endfunction

  // +gate_stats_zero expects no pulse removed while a core is busy
  function automatic int report();
    return summary($test$plusargs("gate_stats_zero"));
  endfunction

endpackage
