# ============================================================================
# gw_sched_dispatch.sby : job binding proofs
# ============================================================================

[tasks]
prove3
prove2
cover3

[options]
prove3: mode prove
prove3: depth 1
prove2: mode prove
prove2: depth 1
cover3: mode cover
cover3: depth 1

[engines]
smtbmc boolector

[script]
~prove2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_smallcell_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pkg.sv rtl/sched/gw_sched_dispatch.sv formal/sched/gw_sched_dispatch_formal.sv --top gw_sched_dispatch_formal
prove2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pkg.sv rtl/sched/gw_sched_dispatch.sv formal/sched/gw_sched_dispatch_formal.sv --top gw_sched_dispatch_formal
prep -top gw_sched_dispatch_formal

[files]
rtl/common/gw_cfg_smallcell_pkg.sv rtl/common/gw_cfg_smallcell_pkg.sv
rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_pkg.sv rtl/common/gw_pkg.sv
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/sched/gw_sched_pkg.sv rtl/sched/gw_sched_pkg.sv
rtl/sched/gw_sched_dispatch.sv rtl/sched/gw_sched_dispatch.sv
formal/sched/gw_sched_dispatch_formal.sv formal/sched/gw_sched_dispatch_formal.sv
