# ============================================================================
# constraint.sdc : one clock at 384 MHz, ASAP7 time unit ps
# ============================================================================

set clk_period 2604
set io_max     [expr {$clk_period * 0.3}]
set io_min     20

create_clock -name clk -period $clk_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $io_max -clock clk $data_inputs
set_input_delay  -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The asynchronous reset goes through gw_rst_sync and is not buffered before
# placement, so neither the port nor the synchronized reset is timed here.
set_false_path -from [get_ports rst_ni]
set rst_sync_out [get_pins -quiet u_rst_sync/rst_no]
if {[llength $rst_sync_out] > 0} {
  set_false_path -through $rst_sync_out
}
set rst_sync_regs [get_cells -quiet {u_rst_sync.*}]
if {[llength $rst_sync_regs] > 0} {
  set_false_path -from $rst_sync_regs
}
