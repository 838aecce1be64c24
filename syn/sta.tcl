# ============================================================================
# sta.tcl : timing of a synthesized netlist at one corner
# ============================================================================

set corner WC
if {[info exists ::env(STA_CORNER)]} {
  set corner $::env(STA_CORNER)
}
foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty $lib
}
set models {}
if {[info exists ::env(MODEL_LIBS)]} {
  set models $::env(MODEL_LIBS)
}
foreach lib $models {
  read_liberty $lib
}

# ----------------------------------------------------------------------------
# Release of the reset synchronizer
# ----------------------------------------------------------------------------

# A unit's own run takes its earliest reset release from the clock-to-output
# delay of gw_rst_sync's last flop. That delay is timed here on a copy of
# the flop loaded by INVx1, the smallest inverter that synthesis may use,
# with the corner's Liberty, and handed to the SDC. The copy is linked first
# and then replaced by the netlist of the run.
set ::rst_sync_cell DFFASRHQNx1_ASAP7_75t_R
set handle [file tempfile release_path gw_release.v]
puts $handle "module gw_release (clk, d, q);
  input clk;
  input d;
  output q;
  wire qn;
  $::rst_sync_cell stage (.CLK(clk), .D(d), .RESETN(1'b1), .SETN(1'b1), .QN(qn));
  INVx1_ASAP7_75t_R root (.A(qn), .Y(q));
endmodule"
close $handle
read_verilog $release_path
file delete $release_path
link_design gw_release
create_clock -name clk -period 1000 [get_ports clk]
set arc [get_timing_edges -from [get_pins stage/CLK] -to [get_pins stage/QN]]
set ::rst_sync_release [expr {min([get_property $arc delay_min_rise], [get_property $arc delay_min_fall])}]
puts [format "Earliest release of gw_rst_sync at %s: %.1f ps, CLK to QN of %s" \
  $corner $::rst_sync_release $::rst_sync_cell]

read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
puts "GW_CORNER $corner"

# ----------------------------------------------------------------------------
# Reset pins
# ----------------------------------------------------------------------------

# Recovery and removal of every asynchronous reset pin, one tagged line
# each. A modelled unit's pins are left to its own runs.
set reset_pins [get_pins -hierarchical -quiet {*/RESETN */SETN}]
puts "GW_RESET pins [llength $reset_pins]"
foreach {check delay} {recovery max removal min} {
  set ends {}
  if {[llength $reset_pins] > 0} {
    set ends [find_timing_paths -path_delay $delay -to $reset_pins -group_path_count 1 -sort_by_slack]
  }
  if {[llength $ends] == 0} {
    puts "GW_RESET $check none"
    continue
  }
  set end [lindex $ends 0]
  puts [format "GW_RESET %s %.1f %s %s" $check [get_property $end slack] \
    [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
  report_checks -path_delay $delay -to $reset_pins -digits 1 -fields {fanout}
}

# The fast corner checks the reset only
if {$corner ne "WC"} {
  exit
}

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

# A design without a constrained path has an infinite worst slack
set worst [sta::worst_slack -max]
puts [format "GW_TNS %.1f" [sta::total_negative_slack -max]]
if {$worst > 1e20} {
  puts "GW_WNS none"
} else {
  puts [format "GW_WNS %.1f" $worst]
}

# ----------------------------------------------------------------------------
# Timing model of the netlist for a hierarchical run
# ----------------------------------------------------------------------------

# The model is written at WC only. It holds setup and hold arcs on every
# input, rst_ni included, but the hierarchical run reports setup and the
# reset pins of library cells only, so hold across the boundary of a
# modelled unit, and the removal at its rst_ni pin, are not checked there.
if {[info exists ::env(MODEL_OUT)] && $::env(MODEL_OUT) ne ""} {
  write_timing_model -library_name $::env(DESIGN_NAME)_model -cell_name $::env(DESIGN_NAME) \
    $::env(MODEL_OUT)
  puts "GW_MODEL $::env(MODEL_OUT)"
}
