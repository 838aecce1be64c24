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

# Registers are grouped by the top-level instance that holds them, which is
# the name up to the first dot or slash, because the flow flattens small
# units into the top. A modelled unit is one group of its own, whose inside
# paths come from its own run.
# A path end is freed by the next search, so only its values are kept.
proc worst_of {tag args} {
  set best {}
  foreach query $args {
    set ends [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack {*}$query]
    if {[llength $ends] > 0} {
      set end [lindex $ends 0]
      set slack [get_property $end slack]
      if {$best eq {} || $slack < [lindex $best 0]} {
        set best [list $slack [get_full_name [get_property $end startpoint]] \
          [get_full_name [get_property $end endpoint]] $query]
      }
    }
  }
  if {$best eq {}} {
    puts "GW_PATH $tag none"
    return
  }
  lassign $best slack from to query
  puts [format "GW_PATH %s %.1f %s %s" $tag $slack $from $to]
  report_checks -path_delay max -digits 1 -fields {fanout} {*}$query
}

if {[llength $box_names] > 0} {
  set groups [dict create]
  foreach cell $regs {
    set name [get_full_name $cell]
    if {[lsearch -exact $box_names [get_property $cell ref_name]] >= 0} {
      set unit $name
    } elseif {![regexp {^([^./]+)[./]} $name -> unit]} {
      set unit top
    }
    dict lappend groups $unit $cell
  }
  foreach unit [lsort [dict keys $groups]] {
    set own [dict get $groups $unit]
    set rest {}
    foreach other [dict keys $groups] {
      if {$other ne $unit} {
        lappend rest {*}[dict get $groups $other]
      }
    }
    set cell [lindex $own 0]
    if {[get_full_name $cell] ne $unit || [lsearch -exact $box_names [get_property $cell ref_name]] < 0} {
      worst_path inside:$unit -from $own -to $own
    }
    worst_of boundary:$unit [list -from $own -to $rest] [list -from $rest -to $own]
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
