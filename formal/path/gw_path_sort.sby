[tasks]
prove2
bmc4
cover4

[options]
prove2: mode prove
prove2: depth 5
bmc4: mode bmc
bmc4: depth 5
cover4: mode cover
cover4: depth 6

[engines]
prove2: smtbmc yices
bmc4: abc bmc3
cover4: smtbmc yices

[script]
prove2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=2
bmc4: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=4
cover4: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=4
prep -top gw_path_sort_formal

[files]
rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_pkg.sv rtl/common/gw_pkg.sv
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/path/gw_path_pkg.sv rtl/path/gw_path_pkg.sv
rtl/path/gw_path_sort.sv rtl/path/gw_path_sort.sv
formal/path/gw_path_sort_formal.sv formal/path/gw_path_sort_formal.sv
