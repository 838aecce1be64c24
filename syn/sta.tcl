# ============================================================================
# sta.tcl : timing of a synthesized netlist at the slow corner
# ============================================================================

foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
if {[info exists ::env(BUDGET_LIB)] && $::env(BUDGET_LIB) ne ""} {
  read_liberty $::env(BUDGET_LIB)
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# ----------------------------------------------------------------------------
# Full report
# ----------------------------------------------------------------------------

report_checks -path_delay max -group_path_count 3 -digits 1
report_wns -digits 1
report_tns -digits 1

# ----------------------------------------------------------------------------
# Worst path per class, one tagged line each for the summary
# ----------------------------------------------------------------------------

set box_names {}
if {[info exists ::env(BLACKBOXES)]} {
  set box_names $::env(BLACKBOXES)
}
set macros [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"]
set boxes  {}
foreach name $box_names {
  foreach box [get_cells -hierarchical -quiet -filter "ref_name == $name"] {
    lappend boxes $box
  }
}

proc worst_path {tag args} {
  set ends [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack {*}$args]
  if {[llength $ends] == 0} {
    puts "GW_PATH $tag none"
    return
  }
  set end [lindex $ends 0]
  set slack [get_property $end slack]
  set from  [get_full_name [get_property $end startpoint]]
  set to    [get_full_name [get_property $end endpoint]]
  puts [format "GW_PATH %s %.1f %s %s" $tag $slack $from $to]
  report_checks -path_delay max -digits 1 {*}$args
}

# The budget model of a black box has setup checks, so the analyzer counts
# it as a register. It is kept out of the register class here.
set regs {}
foreach cell [all_registers -cells] {
  if {[lsearch -exact $box_names [get_property $cell ref_name]] < 0} {
    lappend regs $cell
  }
}
worst_path reg2reg -from $regs -to $regs
worst_path input   -from [all_inputs -no_clocks] -to $regs
worst_path output  -from $regs -to [all_outputs]
worst_path through -from [all_inputs -no_clocks] -to [all_outputs]
if {[llength $macros] > 0} {
  worst_path macro_out -from $macros
  worst_path macro_in  -to $macros
}
if {[llength $boxes] > 0} {
  worst_path box_out -from $boxes
  worst_path box_in  -to $boxes
}

puts [format "GW_TNS %.1f" [sta::total_negative_slack -max]]
puts [format "GW_WNS %.1f" [sta::worst_slack -max]]
