# ============================================================================
# constraint.sdc : gw_core layout, one clock at 384 MHz (ps)
# ============================================================================

set clk_period 2604
set io_max     [expr {$clk_period * 0.3}]
set io_min     20

create_clock -name clk -period $clk_period [get_ports clk_i]

# Ports
# Every port is driven or sampled by a flop of gw_top on the same clock tree,
# so the port delays are taken from the clock at a leaf flop of this block.
# Against the ideal clock every input would need hold buffers as long as the
# insertion delay of the built tree.
# The reference is taken from a flop on the ungated clock net where there is
# one (the netlist before clock-tree synthesis), since a flop behind an ICG
# cell would add the gate's delay to every port.
set io_flops {}
foreach pin [get_pins -quiet -of_objects [get_nets -quiet clk_i]] {
  set cell [get_cells -of_objects $pin]
  if {[string match DFF* [get_property $cell ref_name]]} {
    lappend io_flops $cell
  }
}
if {[llength $io_flops] == 0} {
  set io_flops [get_cells -hierarchical -filter "ref_name =~ DFF*"]
}
set io_flop      [lindex $io_flops 0]
set io_reference [get_pins [get_full_name $io_flop]/CLK]

set_input_delay  -max $io_max -clock clk -reference_pin $io_reference [all_inputs -no_clocks]
set_input_delay  -min $io_min -clock clk -reference_pin $io_reference [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk -reference_pin $io_reference [all_outputs]
set_output_delay -min $io_min -clock clk -reference_pin $io_reference [all_outputs]

# Reset
# rst_ni comes from the reset synchronizer of gw_top, a flop on the same
# clock tree, so it takes the port delays above like every other input, and
# its release is timed by the recovery and removal checks of the reset pins
# and by the enable checks of the clock gates.
