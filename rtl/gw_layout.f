+incdir+rtl/common
rtl/common/gw_cfg_layout_pkg.sv
rtl/common/gw_pkg.sv
rtl/construct/gw_tables_pkg.sv
rtl/common/gw_rst_sync.sv
rtl/common/gw_clk_gate.sv
rtl/common/gw_ram_1p.sv
rtl/common/gw_ram_1r1w.sv
rtl/path/gw_path_pkg.sv
rtl/path/gw_path_sort.sv
rtl/path/gw_path.sv
rtl/select/gw_select_trace.sv
rtl/select/gw_select.sv
rtl/scl/gw_scl_pkg.sv
rtl/scl/gw_scl_walk.sv
rtl/scl/gw_scl_chan.sv
rtl/scl/gw_scl_sram.sv
rtl/scl/gw_scl_regs.sv
rtl/scl/gw_scl_lanes.sv
rtl/scl/gw_scl_node.sv
rtl/scl/gw_scl_spc.sv
rtl/scl/gw_scl_psum.sv
rtl/scl/gw_scl.sv
rtl/core/gw_core_attempt.sv
rtl/core/gw_core.sv
