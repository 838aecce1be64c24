`verilator_config
// Both build packages are named gw_cfg_pkg so one RTL tree serves both builds.
lint_off -rule DECLFILENAME -file "*/gw_cfg_*_pkg.sv"
