# ============================================================================
# gw_sched_queue.sby : core start queue proof
# ============================================================================

[tasks]
prove
prove_encoder: prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc boolector

[script]
~prove_encoder: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_core_queue.sv formal/sched/gw_sched_queue_formal.sv --top gw_sched_queue_formal
prove_encoder: read_slang -G START_LEAD=0 -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_core_queue.sv formal/sched/gw_sched_queue_formal.sv --top gw_sched_queue_formal
prep -top gw_sched_queue_formal

[files]
rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_pkg.sv rtl/common/gw_pkg.sv
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/sched/gw_sched_core_queue.sv rtl/sched/gw_sched_core_queue.sv
formal/sched/gw_sched_queue_formal.sv formal/sched/gw_sched_queue_formal.sv
