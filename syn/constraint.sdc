# ============================================================================
# constraint.sdc : one clock at 384 MHz, ASAP7 time unit ps
# ============================================================================

set clk_period    2604
set io_max        [expr {$clk_period * 0.3}]
set io_min        20
set rst_tree_max  400
set rst_tree_min  10

create_clock -name clk -period $clk_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $io_max -clock clk $data_inputs
set_input_delay  -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# rst_ni of gw_top only clears gw_rst_sync, whose first flop takes the
# asynchronous release, so that is the one false path. In a unit's own run
# rst_ni is the synchronized reset and is timed as a data input.
set rst_sync [get_cells -quiet {u_rst_sync.* u_rst_sync/*}]
if {[llength $rst_sync] > 0} {
  set_false_path -from [get_ports rst_ni] -to $rst_sync
}

# Reset tree
# Before placement the synchronized reset reaches every reset pin over one
# unbuffered net, timed at several nanoseconds from a cell and at none from
# an ideal port, and this OpenSTA ignores set_ideal_network. So that net
# gets a budget for the buffer tree that placement builds, with an ideal
# transition: 400 ps for five stages of 16 loads at WC, and 10 ps for one
# buffer with a single load at BC. In gw_top the budget replaces the arc of
# the cell that leaves the synchronizer, so the clock-to-output delay is
# still timed, and in a unit's own run it adds to the port delays of rst_ni.
proc rst_fanout {driver} {
  set loads {}
  foreach pin [get_fanout -from $driver -flat -pin_levels 1 -trace_arcs all] {
    if {[get_property $pin direction] eq "input"} {
      lappend loads $pin
    }
  }
  return $loads
}

if {[llength $rst_sync] > 0} {

  # Outputs of the synchronizer's cells and of the cells they drive (the
  # inverter after a flop's inverted output). The one that drives none of
  # these cells leaves the synchronizer.
  set stage_cells [dict create]
  foreach cell $rst_sync {
    dict set stage_cells [get_full_name $cell] 1
  }
  set stage_outputs {}
  set sync_outputs [get_pins -of_objects $rst_sync -filter "direction == output"]
  foreach pin [get_fanout -from $sync_outputs -flat -pin_levels 2 -trace_arcs all] {
    if {[get_property $pin direction] eq "output"} {
      lappend stage_outputs $pin
      dict set stage_cells [get_full_name [get_cells -of_objects $pin]] 1
    }
  }
  set rst_roots {}
  foreach pin $stage_outputs {
    set inside 0
    foreach load [rst_fanout $pin] {
      if {[dict exists $stage_cells [get_full_name [get_cells -of_objects $load]]]} {
        set inside 1
        break
      }
    }
    if {!$inside} {
      lappend rst_roots $pin
    }
  }
  if {[llength $rst_roots] == 0} {
    error "constraint.sdc: no output leaves u_rst_sync"
  }

  # Budget in place of the arc into that output
  foreach root $rst_roots {
    set cell [get_cells -of_objects $root]
    set from {}
    foreach pin [get_fanin -to $root -flat -pin_levels 1 -trace_arcs all] {
      if {[get_property $pin direction] eq "input" && [get_cells -of_objects $pin] eq $cell} {
        lappend from $pin
      }
    }
    foreach scene [get_scenes] {
      set_assigned_delay -cell -scene $scene -max -from $from -to $root $rst_tree_max
      set_assigned_delay -cell -scene $scene -min -from $from -to $root $rst_tree_min
      set_assigned_transition -scene $scene 0 $root
    }
  }
} elseif {[llength [get_ports -quiet rst_ni]] > 0} {
  set_input_delay -max [expr {$io_max + $rst_tree_max}] -clock clk [get_ports rst_ni]
  set_input_delay -min [expr {$io_min + $rst_tree_min}] -clock clk [get_ports rst_ni]
}
