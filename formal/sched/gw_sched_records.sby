# ============================================================================
# gw_sched_records.sby : result record slot proofs
# ============================================================================

[tasks]
prove3
prove2
cover3

[options]
prove3: mode prove
prove3: depth 4
prove2: mode prove
prove2: depth 4
cover3: mode cover
cover3: depth 16

[engines]
smtbmc boolector

[script]
~prove2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_smallcell_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pkg.sv rtl/sched/gw_sched_records.sv rtl/sched/gw_sched_retire.sv formal/sched/gw_sched_records_formal.sv --top gw_sched_records_formal
prove2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pkg.sv rtl/sched/gw_sched_records.sv rtl/sched/gw_sched_retire.sv formal/sched/gw_sched_records_formal.sv --top gw_sched_records_formal
prep -top gw_sched_records_formal

[files]
rtl/common/gw_cfg_smallcell_pkg.sv rtl/common/gw_cfg_smallcell_pkg.sv
rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_pkg.sv rtl/common/gw_pkg.sv
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/sched/gw_sched_pkg.sv rtl/sched/gw_sched_pkg.sv
rtl/sched/gw_sched_records.sv rtl/sched/gw_sched_records.sv
rtl/sched/gw_sched_retire.sv rtl/sched/gw_sched_retire.sv
formal/sched/gw_sched_records_formal.sv formal/sched/gw_sched_records_formal.sv
