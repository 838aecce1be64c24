# ============================================================================
# gw_scl_gate.sby : clock gate enable proofs of the SCL datapath
# ============================================================================

[tasks]
gates
gates_layout

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
gates: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/common/gw_ram_1r1w.sv rtl/scl/gw_scl_pkg.sv rtl/scl/gw_scl_walk.sv rtl/scl/gw_scl_chan.sv rtl/scl/gw_scl_sram.sv rtl/scl/gw_scl_regs.sv rtl/scl/gw_scl_lanes.sv rtl/scl/gw_scl_node.sv rtl/scl/gw_scl_spc.sv rtl/scl/gw_scl_psum.sv rtl/scl/gw_scl.sv --top gw_scl
gates_layout: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_layout_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/common/gw_ram_1r1w.sv rtl/scl/gw_scl_pkg.sv rtl/scl/gw_scl_walk.sv rtl/scl/gw_scl_chan.sv rtl/scl/gw_scl_sram.sv rtl/scl/gw_scl_regs.sv rtl/scl/gw_scl_lanes.sv rtl/scl/gw_scl_node.sv rtl/scl/gw_scl_spc.sv rtl/scl/gw_scl_psum.sv rtl/scl/gw_scl.sv --top gw_scl
prep -top gw_scl

[files]
rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_cfg_layout_pkg.sv rtl/common/gw_cfg_layout_pkg.sv
rtl/common/gw_pkg.sv rtl/common/gw_pkg.sv
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/common/gw_clk_gate.sv rtl/common/gw_clk_gate.sv
rtl/common/gw_ram_1p.sv rtl/common/gw_ram_1p.sv
rtl/common/gw_ram_1r1w.sv rtl/common/gw_ram_1r1w.sv
rtl/scl/gw_scl_pkg.sv rtl/scl/gw_scl_pkg.sv
rtl/scl/gw_scl_walk.sv rtl/scl/gw_scl_walk.sv
rtl/scl/gw_scl_chan.sv rtl/scl/gw_scl_chan.sv
rtl/scl/gw_scl_sram.sv rtl/scl/gw_scl_sram.sv
rtl/scl/gw_scl_regs.sv rtl/scl/gw_scl_regs.sv
rtl/scl/gw_scl_lanes.sv rtl/scl/gw_scl_lanes.sv
rtl/scl/gw_scl_node.sv rtl/scl/gw_scl_node.sv
rtl/scl/gw_scl_spc.sv rtl/scl/gw_scl_spc.sv
rtl/scl/gw_scl_psum.sv rtl/scl/gw_scl_psum.sv
rtl/scl/gw_scl.sv rtl/scl/gw_scl.sv
