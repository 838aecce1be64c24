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
# the inverter or buffer after the synchronizer's last flop, whose
# clock-to-output delay stays timed with its real load. A last flop that
# drives reset pins itself would lose that delay, so it stops the run.
proc rst_fanout {driver} {
  set loads {}
  foreach pin [get_fanout -from $driver -flat -pin_levels 1 -trace_arcs all] {
    if {[get_property $pin direction] eq "input"} {
      lappend loads $pin
    }
  }
  return $loads
}

proc reset_pin {pin} {
  return [expr {[get_property $pin lib_pin_name] in {RESETN SETN}}]
}

if {[llength $rst_sync] > 0} {

  # Last flop: no other flop of the synchronizer within one cell after it
  set sync_names [dict create]
  foreach cell $rst_sync {
    dict set sync_names [get_full_name $cell] 0
  }
  set sync_regs {}
  foreach cell [all_registers -cells] {
    if {[dict exists $sync_names [get_full_name $cell]]} {
      lappend sync_regs $cell
      dict set sync_names [get_full_name $cell] 1
    }
  }
  set last_regs {}
  foreach reg $sync_regs {
    set name [get_full_name $reg]
    set outputs [get_pins -of_objects $reg -filter "direction == output"]
    set feeds 0
    foreach pin [get_fanout -from $outputs -flat -pin_levels 3 -trace_arcs all] {
      set other [get_full_name [get_cells -of_objects $pin]]
      if {$other ne $name && [dict exists $sync_names $other] && [dict get $sync_names $other]} {
        set feeds 1
        break
      }
    }
    if {!$feeds} {
      lappend last_regs $reg
    }
  }
  if {[llength $last_regs] != 1} {
    error "constraint.sdc: u_rst_sync has [llength $last_regs] last flops, expected one"
  }
  set last_reg [lindex $last_regs 0]
  if {[info exists ::rst_sync_cell] && [get_property $last_reg ref_name] ne $::rst_sync_cell} {
    error "constraint.sdc: the last flop of u_rst_sync is a [get_property $last_reg ref_name],\
      the release of the units' own runs is that of a $::rst_sync_cell"
  }

  # Root of the tree: a one-input cell after the last flop that drives reset pins
  set rst_roots {}
  foreach load [rst_fanout [get_pins -of_objects $last_reg -filter "direction == output"]] {
    if {[reset_pin $load]} {
      error "constraint.sdc: [get_full_name $last_reg] drives the reset pin [get_full_name $load] itself"
    }
    set cell [get_cells -of_objects $load]
    foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
      foreach sink [rst_fanout $pin] {
        if {[reset_pin $sink]} {
          lappend rst_roots $pin
          break
        }
      }
    }
  }
  if {[llength $rst_roots] == 0} {
    error "constraint.sdc: no reset pin is driven after the last flop of u_rst_sync"
  }

  # Budget in place of the root cell's arc
  foreach root $rst_roots {
    set cell [get_cells -of_objects $root]
    set from [get_pins -of_objects $cell -filter "direction == input"]
    if {[llength $from] != 1} {
      error "constraint.sdc: [get_full_name $root] after u_rst_sync is not an inverter or buffer"
    }
    foreach scene [get_scenes] {
      set_assigned_delay -cell -scene $scene -max -from $from -to $root $rst_tree_max
      set_assigned_delay -cell -scene $scene -min -from $from -to $root $rst_tree_min
      set_assigned_transition -scene $scene 0 $root
    }
  }
} elseif {[llength [get_ports -quiet rst_ni]] > 0} {

  # Unit's own run
  # The latest release keeps the port delay of the other inputs. The earliest
  # is the clock-to-output delay of the synchronizer's last flop, which
  # syn/sta.tcl times before it reads this file. The flow's own load of this
  # file after synthesis times nothing, so there rst_ni keeps the port minimum.
  set_input_delay -max [expr {$io_max + $rst_tree_max}] -clock clk [get_ports rst_ni]
  if {[info exists ::rst_sync_release]} {
    set_input_delay -min [expr {$::rst_sync_release + $rst_tree_min}] -clock clk [get_ports rst_ni]
  } elseif {![namespace exists ::ord]} {
    error "constraint.sdc: no release of the synchronizer, read this file through syn/sta.tcl"
  }
}
