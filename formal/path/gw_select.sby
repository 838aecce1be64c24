# ============================================================================
# gw_select.sby : selection clock gate proofs
# ============================================================================

[tasks]
gate2
gate8
gate16

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
gate2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_layout_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/select/gw_select_trace.sv rtl/select/gw_select.sv formal/path/gw_select_gate_formal.sv --top gw_select_gate_formal
gate8: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/select/gw_select_trace.sv rtl/select/gw_select.sv formal/path/gw_select_gate_formal.sv --top gw_select_gate_formal
gate16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/select/gw_select_trace.sv rtl/select/gw_select.sv formal/path/gw_select_gate_formal.sv --top gw_select_gate_formal
prep -top gw_select_gate_formal

[files]
rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_cfg_l16_pkg.sv
rtl/common/gw_cfg_layout_pkg.sv rtl/common/gw_cfg_layout_pkg.sv
rtl/common/gw_pkg.sv rtl/common/gw_pkg.sv
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/common/gw_clk_gate.sv rtl/common/gw_clk_gate.sv
rtl/common/gw_ram_1p.sv rtl/common/gw_ram_1p.sv
rtl/path/gw_path_pkg.sv rtl/path/gw_path_pkg.sv
rtl/select/gw_select_trace.sv rtl/select/gw_select_trace.sv
rtl/select/gw_select.sv rtl/select/gw_select.sv
formal/path/gw_select_gate_formal.sv formal/path/gw_select_gate_formal.sv
