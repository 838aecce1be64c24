# ============================================================================
# signoff.tcl : corner slacks, clock gates and routing after layout
# ============================================================================

# The flow sources this file inside a procedure, so its names are global
set ::signoff_rpt $::env(REPORTS_DIR)/6_signoff.rpt

proc signoff_puts { line } {
  set handle [open $::signoff_rpt a]
  puts $handle $line
  close $handle
}

close [open $::signoff_rpt w]

# Worst path of each check and corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    signoff_puts "\n=== corner $corner $check"
    report_checks -scenes $corner -path_delay $delay -group_path_count 1 \
      -fields {slew cap fanout} -digits 1 >> $::signoff_rpt
  }
}

# Enable checks of the clock gates
# The ICG cells carry their own setup and hold arcs on ENA, so OpenSTA
# reports them as library checks at a clock gating end point and not under
# report_check_types -clock_gating_setup.
set gate_enables {}
foreach cell [get_cells -hierarchical -quiet -filter "ref_name =~ ICG*"] {
  foreach pin [get_pins -of_objects $cell] {
    if { [get_property $pin lib_pin_name] eq "ENA" } {
      lappend gate_enables $pin
    }
  }
}
signoff_puts "\n=== clock gates [llength $gate_enables]"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    signoff_puts "\n=== corner $corner gating $check"
    if { [llength $gate_enables] > 0 } {
      report_checks -scenes $corner -path_delay $delay -to $gate_enables -group_path_count 1 \
        -fields {slew cap fanout} -digits 1 >> $::signoff_rpt
    }
  }
}

# Recovery and removal checks of the asynchronous reset pins
set reset_pins {}
foreach cell [get_cells -hierarchical -quiet -filter "ref_name =~ DFFASR*"] {
  foreach pin [get_pins -of_objects $cell] {
    if { [get_property $pin lib_pin_name] in {RESETN SETN} } {
      lappend reset_pins $pin
    }
  }
}
signoff_puts "\n=== reset pins [llength $reset_pins]"
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    signoff_puts "\n=== corner $corner reset $check"
    if { [llength $reset_pins] > 0 } {
      report_checks -scenes $corner -path_delay $delay -to $reset_pins -group_path_count 1 \
        -fields {slew cap fanout} -digits 1 >> $::signoff_rpt
    }
  }
}

# Signal nets with two or more pins and no routed wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pin_count [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pin_count >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
signoff_puts "\n=== unrouted nets $unrouted"

# Core area
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]
signoff_puts "=== core area [format %.1f $core_area] um2"
