# ============================================================================
# sta.tcl : timing of a synthesized netlist at the slow corner
# ============================================================================

foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
report_checks -path_delay max -group_path_count 3 -digits 1
report_wns -digits 1
report_tns -digits 1
