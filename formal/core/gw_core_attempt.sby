# ============================================================================
# gw_core_attempt.sby : attempt sequencing proofs
# ============================================================================

[tasks]
prove
prove_l16
bmc_l16
cover_l16

[options]
prove: mode prove
prove: depth 4
prove_l16: mode prove
prove_l16: depth 4
bmc_l16: mode bmc
bmc_l16: depth 40
cover_l16: mode cover
cover_l16: depth 32

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/core/gw_core_attempt.sv formal/core/gw_core_attempt_check.sv formal/core/gw_core_attempt_formal.sv --top gw_core_attempt_formal
prove_l16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/core/gw_core_attempt.sv formal/core/gw_core_attempt_check.sv formal/core/gw_core_attempt_formal.sv --top gw_core_attempt_formal
bmc_l16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/core/gw_core_attempt.sv formal/core/gw_core_attempt_check.sv formal/core/gw_core_attempt_formal.sv --top gw_core_attempt_formal
cover_l16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/core/gw_core_attempt.sv formal/core/gw_core_attempt_check.sv formal/core/gw_core_attempt_formal.sv --top gw_core_attempt_formal
prep -top gw_core_attempt_formal

[files]
rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_cfg_l16_pkg.sv
rtl/common/gw_pkg.sv rtl/common/gw_pkg.sv
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/core/gw_core_attempt.sv rtl/core/gw_core_attempt.sv
formal/core/gw_core_attempt_check.sv formal/core/gw_core_attempt_check.sv
formal/core/gw_core_attempt_formal.sv formal/core/gw_core_attempt_formal.sv
