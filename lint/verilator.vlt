`verilator_config
// Both build packages are named gw_cfg_pkg so one RTL tree serves both builds.
lint_off -rule DECLFILENAME -file "*/gw_cfg_*_pkg.sv"
// Host and result units leave unused FIFO status outputs open on purpose.
lint_off -rule PINCONNECTEMPTY -file "*rtl/host/*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/result/*"
// Shared packages hold constants for every unit, so each unit uses only some.
lint_off -rule UNUSEDPARAM -file "*/gw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/gw_tables_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/gw_cfg_*_pkg.sv"
// Package functions take whole structs and read only the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*/gw_pkg.sv"
// Assertion disable conditions sample the asynchronous reset synchronously.
lint_off -rule SYNCASYNCNET
// Scheduler queues leave status and data outputs open where a queue's user has no use for them.
lint_off -rule PINCONNECTEMPTY -file "*rtl/sched/*"
// Units receive whole packed structs and shared buses and read only the fields
// they need, so partly used signals are expected across unit boundaries.
lint_off -rule UNUSEDSIGNAL
// Module parameters kept for reduced layout configurations may go unused in
// some submodules.
lint_off -rule UNUSEDPARAM -file "*rtl/select/gw_select_trace.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/path/gw_path_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/construct/gw_construct_pkg.sv"
// BITS of the clock gate is read only by the activity counters of the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/common/gw_clk_gate.sv"
