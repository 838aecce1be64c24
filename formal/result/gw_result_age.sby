# ============================================================================
# gw_result_age.sby : result age order proofs
# ============================================================================

[tasks]
prove11
prove9

[options]
prove11: mode prove
prove11: depth 2
prove9: mode prove
prove9: depth 2

[engines]
smtbmc yices

[script]
prove11: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/result/gw_result_age.sv formal/result/gw_result_age_formal.sv --top gw_result_age_formal -G NUM_SRC=11
prove9: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/result/gw_result_age.sv formal/result/gw_result_age_formal.sv --top gw_result_age_formal -G NUM_SRC=9
prep -top gw_result_age_formal

[files]
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/result/gw_result_age.sv rtl/result/gw_result_age.sv
formal/result/gw_result_age_formal.sv formal/result/gw_result_age_formal.sv
