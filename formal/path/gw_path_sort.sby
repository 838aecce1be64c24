# ============================================================================
# gw_path_sort.sby : candidate sorter proofs
# ============================================================================

[tasks]
prove2
prove4
cover4
compare8
count8
select8
order8
best8
prove4_l16
compare16
count16
select16
order16_low
order16_high
best16_low
best16_high

[options]
prove2: mode prove
prove2: depth 5
prove4: mode prove
prove4: depth 2
cover4: mode cover
cover4: depth 6
compare8: mode prove
compare8: depth 2
count8: mode prove
count8: depth 2
select8: mode prove
select8: depth 2
order8: mode prove
order8: depth 2
best8: mode prove
best8: depth 2
prove4_l16: mode prove
prove4_l16: depth 3
compare16: mode prove
compare16: depth 2
count16: mode prove
count16: depth 1
select16: mode prove
select16: depth 3
order16_low: mode prove
order16_low: depth 2
order16_high: mode prove
order16_high: depth 2
best16_low: mode prove
best16_low: depth 2
best16_high: mode prove
best16_high: depth 2

[engines]
prove2: smtbmc yices
prove4: smtbmc bitwuzla
cover4: smtbmc yices
compare8: smtbmc yices
count8: smtbmc yices
select8: smtbmc bitwuzla
order8: smtbmc bitwuzla
best8: smtbmc bitwuzla
prove4_l16: smtbmc bitwuzla
compare16: smtbmc bitwuzla
count16: smtbmc bitwuzla
select16: smtbmc bitwuzla
order16_low: smtbmc bitwuzla
order16_high: smtbmc bitwuzla
best16_low: smtbmc bitwuzla
best16_high: smtbmc bitwuzla

[script]
prove2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=2
prove4: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=4
cover4: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=4
compare8: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=8 -G PART=1
count8: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=8 -G PART=2
select8: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=8 -G PART=3 -G METRIC_W=5 -G CHECKS=1
order8: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=8 -G PART=3 -G METRIC_W=5 -G CHECKS=2
best8: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=8 -G PART=3 -G METRIC_W=5 -G CHECKS=3
prove4_l16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=4
compare16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=1
count16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=2
select16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=1
order16_low: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=4
order16_high: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=7
best16_low: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=5
best16_high: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=6
count8: cutpoint gw_path_sort_formal/w:u_sort.ahead
select8: cutpoint gw_path_sort_formal/w:u_sort.rank
order8: cutpoint gw_path_sort_formal/w:u_sort.rank
best8: cutpoint gw_path_sort_formal/w:u_sort.rank
count16: cutpoint gw_path_sort_formal/w:u_sort.ahead
select16: cutpoint gw_path_sort_formal/w:u_sort.rank
order16_low: cutpoint gw_path_sort_formal/w:u_sort.rank
order16_high: cutpoint gw_path_sort_formal/w:u_sort.rank
best16_low: cutpoint gw_path_sort_formal/w:u_sort.rank
best16_high: cutpoint gw_path_sort_formal/w:u_sort.rank
prep -top gw_path_sort_formal

[files]
rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_cfg_l16_pkg.sv
rtl/common/gw_pkg.sv rtl/common/gw_pkg.sv
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/path/gw_path_pkg.sv rtl/path/gw_path_pkg.sv
rtl/path/gw_path_sort.sv rtl/path/gw_path_sort.sv
formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_spec.sv
formal/path/gw_path_sort_formal.sv formal/path/gw_path_sort_formal.sv
