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
select16_1
select16_2
select16_3
select16_4
order16_1
order16_2
order16_3
order16_4
order16_5
order16_6
order16_7
best16_1
best16_2
best16_3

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
select8: depth 1
order8: mode prove
order8: depth 1
best8: mode prove
best8: depth 1
prove4_l16: mode prove
prove4_l16: depth 3
compare16: mode prove
compare16: depth 2
count16: mode prove
count16: depth 1
select16_1: mode prove
select16_1: depth 1
select16_2: mode prove
select16_2: depth 1
select16_3: mode prove
select16_3: depth 1
select16_4: mode prove
select16_4: depth 1
order16_1: mode prove
order16_1: depth 1
order16_2: mode prove
order16_2: depth 1
order16_3: mode prove
order16_3: depth 1
order16_4: mode prove
order16_4: depth 1
order16_5: mode prove
order16_5: depth 1
order16_6: mode prove
order16_6: depth 1
order16_7: mode prove
order16_7: depth 1
best16_1: mode prove
best16_1: depth 1
best16_2: mode prove
best16_2: depth 1
best16_3: mode prove
best16_3: depth 1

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
select16_1: smtbmc bitwuzla
select16_2: smtbmc bitwuzla
select16_3: smtbmc bitwuzla
select16_4: smtbmc bitwuzla
order16_1: smtbmc bitwuzla
order16_2: smtbmc bitwuzla
order16_3: smtbmc bitwuzla
order16_4: smtbmc bitwuzla
order16_5: smtbmc bitwuzla
order16_6: smtbmc bitwuzla
order16_7: smtbmc bitwuzla
best16_1: smtbmc bitwuzla
best16_2: smtbmc bitwuzla
best16_3: smtbmc bitwuzla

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
select16_1: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=1 -G FIRST=0 -G LAST=1
select16_2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=1 -G FIRST=2 -G LAST=4
select16_3: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=1 -G FIRST=5 -G LAST=9
select16_4: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=1 -G FIRST=10 -G LAST=15
order16_1: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=4 -G FIRST=0 -G LAST=1
order16_2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=4 -G FIRST=2 -G LAST=3
order16_3: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=4 -G FIRST=4 -G LAST=5
order16_4: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=4 -G FIRST=6 -G LAST=7
order16_5: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=4 -G FIRST=8 -G LAST=9
order16_6: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=4 -G FIRST=10 -G LAST=11
order16_7: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=4 -G FIRST=12 -G LAST=15
best16_1: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=3 -G FIRST=0 -G LAST=10
best16_2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=3 -G FIRST=11 -G LAST=21
best16_3: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/path/gw_path_pkg.sv rtl/path/gw_path_sort.sv formal/path/gw_path_sort_spec.sv formal/path/gw_path_sort_formal.sv --top gw_path_sort_formal -G LMAX=16 -G PART=3 -G METRIC_W=6 -G CHECKS=3 -G FIRST=22 -G LAST=31
count8: cutpoint gw_path_sort_formal/w:u_sort.ahead
select8: cutpoint gw_path_sort_formal/w:u_sort.rank
order8: cutpoint gw_path_sort_formal/w:u_sort.rank
best8: cutpoint gw_path_sort_formal/w:u_sort.rank
count16: cutpoint gw_path_sort_formal/w:u_sort.ahead
select16_1: cutpoint gw_path_sort_formal/w:u_sort.rank
select16_2: cutpoint gw_path_sort_formal/w:u_sort.rank
select16_3: cutpoint gw_path_sort_formal/w:u_sort.rank
select16_4: cutpoint gw_path_sort_formal/w:u_sort.rank
order16_1: cutpoint gw_path_sort_formal/w:u_sort.rank
order16_2: cutpoint gw_path_sort_formal/w:u_sort.rank
order16_3: cutpoint gw_path_sort_formal/w:u_sort.rank
order16_4: cutpoint gw_path_sort_formal/w:u_sort.rank
order16_5: cutpoint gw_path_sort_formal/w:u_sort.rank
order16_6: cutpoint gw_path_sort_formal/w:u_sort.rank
order16_7: cutpoint gw_path_sort_formal/w:u_sort.rank
best16_1: cutpoint gw_path_sort_formal/w:u_sort.rank
best16_2: cutpoint gw_path_sort_formal/w:u_sort.rank
best16_3: cutpoint gw_path_sort_formal/w:u_sort.rank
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
