# ============================================================================
# blackbox_cost.tcl : cost and parameters of the black-boxed modules
# ============================================================================

# keep_hierarchy needs a cost on every instanced black box, and a black box
# is selected only with the = prefix. The value only decides whether the
# parent keeps its hierarchy, which it does anyway.
foreach module $::env(SYNTH_BLACKBOXES) {
  setattr -mod -set gate_cost_equivalent 1 =$module
}

# The netlist readers of OpenROAD and OpenSTA take no parameters on an
# instance, so they are dropped from every black-box instance. A black box
# has no contents for them to select.
set dump $::env(RESULTS_DIR)/blackbox_ports.rtlil
foreach module $::env(SYNTH_BLACKBOXES) {
  select =$module
  write_rtlil -selected $dump
  select -clear
  set handle [open $dump r]
  set names {}
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^\s*parameter\s+\\(\S+)} $line -> name]} {
      lappend names $name
    }
  }
  close $handle
  foreach name $names {
    setparam -unset $name t:$module
  }
}
