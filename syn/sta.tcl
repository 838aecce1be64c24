# ============================================================================
# sta.tcl : setup timing of a synthesized netlist, slow corner
# ============================================================================

foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
set models {}
if {[info exists ::env(MODEL_LIBS)]} {
  set models $::env(MODEL_LIBS)
}
foreach lib $models {
  read_liberty $lib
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
  report_checks -path_delay max -digits 1 -fields {fanout} {*}$args
}

# A unit model has setup checks and clock-to-output arcs, so the analyzer
# counts it as a register, as it does a RAM macro.
set box_names {}
if {[info exists ::env(BLACKBOXES)]} {
  set box_names $::env(BLACKBOXES)
}
set regs   [all_registers -cells]
set macros [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"]

worst_path reg2reg -from $regs -to $regs
worst_path input   -from [all_inputs -no_clocks] -to $regs
worst_path output  -from $regs -to [all_outputs]
worst_path through -from [all_inputs -no_clocks] -to [all_outputs]
if {[llength $macros] > 0} {
  worst_path macro_out -from $macros
  worst_path macro_in  -to $macros
}

# ----------------------------------------------------------------------------
# Per unit: paths inside each top-level instance and across its boundary
# ----------------------------------------------------------------------------

# Registers are grouped by the top-level instance that holds them. A black
# box is one group of its own, whose inside paths come from its own run.
if {[llength $box_names] > 0} {
  set groups [dict create]
  foreach cell $regs {
    set name [get_full_name $cell]
    set unit [lindex [split $name "/"] 0]
    if {$unit eq $name && [lsearch -exact $box_names [get_property $cell ref_name]] < 0} {
      set unit top
    }
    dict lappend groups $unit $cell
  }
  if {[dict exists $groups top]} {
    set own [dict get $groups top]
    worst_path inside:top -from $own -to $own
  }
  foreach inst [get_cells *] {
    set unit [get_full_name $inst]
    if {![dict exists $groups $unit]} {
      continue
    }
    set own [dict get $groups $unit]
    if {[lsearch -exact $box_names [get_property $inst ref_name]] < 0} {
      worst_path inside:$unit -from $own -to $own
    }
    worst_path boundary:$unit -from $regs -through [get_pins -of_objects $inst] -to $regs
  }
}

puts [format "GW_TNS %.1f" [sta::total_negative_slack -max]]
puts [format "GW_WNS %.1f" [sta::worst_slack -max]]

# ----------------------------------------------------------------------------
# Timing model of the netlist for a hierarchical run
# ----------------------------------------------------------------------------

# The model keeps one corner and setup only, so hold across the boundary of
# a modelled unit is not checked by the hierarchical run.
if {[info exists ::env(MODEL_OUT)] && $::env(MODEL_OUT) ne ""} {
  write_timing_model -library_name $::env(DESIGN_NAME)_model -cell_name $::env(DESIGN_NAME) \
    $::env(MODEL_OUT)
  puts "GW_MODEL $::env(MODEL_OUT)"
}
