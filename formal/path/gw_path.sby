# ============================================================================
# gw_path.sby : path manager slot and metric proofs
# ============================================================================

[tasks]
bmc2
prove2
bmc4
bmc8
cover2
slots8
metric8
cover8
slots16
metric16
cover16
gate2: gate
gate8: gate
gate16: gate

[options]
bmc2: mode bmc
bmc2: depth 12
prove2: mode prove
prove2: depth 6
bmc4: mode bmc
bmc4: depth 9
bmc8: mode bmc
bmc8: depth 8
cover2: mode cover
cover2: depth 12
slots8: mode prove
slots8: depth 6
metric8: mode prove
metric8: depth 3
cover8: mode cover
cover8: depth 12
slots16: mode prove
slots16: depth 7
metric16: mode prove
metric16: depth 4
cover16: mode cover
cover16: depth 14
gate2: mode prove
gate2: depth 1
gate8: mode prove
gate8: depth 1
gate16: mode prove
gate16: depth 1

[engines]
bmc2: smtbmc yices
prove2: smtbmc yices
bmc4: abc bmc3
bmc8: abc bmc3
cover2: smtbmc yices
slots8: smtbmc yices
metric8: smtbmc bitwuzla
cover8: smtbmc yices
slots16: smtbmc bitwuzla
metric16: smtbmc bitwuzla
cover16: smtbmc yices
gate2: smtbmc yices
gate8: smtbmc yices
gate16: smtbmc yices

[script]
bmc2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_check.sv formal/path/gw_path_formal.sv --top gw_path_formal -G LIST_MAX=2
prove2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_check.sv formal/path/gw_path_formal.sv --top gw_path_formal -G LIST_MAX=2
bmc4: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_check.sv formal/path/gw_path_formal.sv --top gw_path_formal -G LIST_MAX=4 -G PENALTY_W=2
bmc8: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_check.sv formal/path/gw_path_formal.sv --top gw_path_formal -G PENALTY_W=1
cover2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_check.sv formal/path/gw_path_formal.sv --top gw_path_formal -G LIST_MAX=2
slots8: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_check.sv formal/path/gw_path_formal.sv --top gw_path_formal -G SORT_CUT=1 -G METRIC=0
metric8: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_check.sv formal/path/gw_path_formal.sv --top gw_path_formal -G SORT_CUT=1
cover8: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_check.sv formal/path/gw_path_formal.sv --top gw_path_formal -G SORT_CUT=1
slots16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_check.sv formal/path/gw_path_formal.sv --top gw_path_formal -G SORT_CUT=1 -G METRIC=0
metric16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_check.sv formal/path/gw_path_formal.sv --top gw_path_formal -G SORT_CUT=1
cover16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_check.sv formal/path/gw_path_formal.sv --top gw_path_formal -G SORT_CUT=1
gate2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_layout_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_gate_formal.sv --top gw_path_gate_formal
gate8: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_gate_formal.sv --top gw_path_gate_formal
gate16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv rtl/path/gw_path.sv formal/path/gw_path_gate_formal.sv --top gw_path_gate_formal
slots8: cutpoint gw_path_formal/w:u_path.sort_valid gw_path_formal/w:u_path.sort_sel gw_path_formal/w:u_path.sort_inf gw_path_formal/w:u_path.sort_pm
metric8: cutpoint gw_path_formal/w:u_path.sort_valid gw_path_formal/w:u_path.sort_sel gw_path_formal/w:u_path.sort_inf gw_path_formal/w:u_path.sort_pm
cover8: cutpoint gw_path_formal/w:u_path.sort_valid gw_path_formal/w:u_path.sort_sel gw_path_formal/w:u_path.sort_inf gw_path_formal/w:u_path.sort_pm
slots16: cutpoint gw_path_formal/w:u_path.sort_valid gw_path_formal/w:u_path.sort_sel gw_path_formal/w:u_path.sort_inf gw_path_formal/w:u_path.sort_pm
metric16: cutpoint gw_path_formal/w:u_path.sort_valid gw_path_formal/w:u_path.sort_sel gw_path_formal/w:u_path.sort_inf gw_path_formal/w:u_path.sort_pm
cover16: cutpoint gw_path_formal/w:u_path.sort_valid gw_path_formal/w:u_path.sort_sel gw_path_formal/w:u_path.sort_inf gw_path_formal/w:u_path.sort_pm
~gate: prep -top gw_path_formal
gate: prep -top gw_path_gate_formal

[files]
rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_cfg_l16_pkg.sv
rtl/common/gw_cfg_layout_pkg.sv rtl/common/gw_cfg_layout_pkg.sv
rtl/common/gw_pkg.sv rtl/common/gw_pkg.sv
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/common/gw_clk_gate.sv rtl/common/gw_clk_gate.sv
rtl/common/gw_ram_1p.sv rtl/common/gw_ram_1p.sv
rtl/path/gw_path_pkg.sv rtl/path/gw_path_pkg.sv
rtl/path/gw_path_sort.sv rtl/path/gw_path_sort.sv
rtl/path/gw_path.sv rtl/path/gw_path.sv
formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_spec.sv
formal/path/gw_path_check.sv formal/path/gw_path_check.sv
formal/path/gw_path_formal.sv formal/path/gw_path_formal.sv
formal/path/gw_path_gate_formal.sv formal/path/gw_path_gate_formal.sv
