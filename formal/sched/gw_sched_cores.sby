# ============================================================================
# gw_sched_cores.sby : per-core start queue proofs on the whole scheduler
# ============================================================================

[tasks]
prove3
prove2

[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
~prove2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_smallcell_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pkg.sv rtl/sched/gw_sched_pool.sv rtl/sched/gw_sched_intake.sv rtl/sched/gw_sched_order.sv rtl/sched/gw_sched_entries.sv rtl/sched/gw_sched_check.sv rtl/sched/gw_sched_dispatch.sv rtl/sched/gw_sched_halves.sv rtl/sched/gw_sched_slots.sv rtl/sched/gw_sched_admit.sv rtl/sched/gw_sched_predict.sv rtl/sched/gw_sched_retire.sv rtl/sched/gw_sched_records.sv rtl/sched/gw_sched_core_queue.sv rtl/sched/gw_sched_enc.sv rtl/sched/gw_sched.sv formal/sched/gw_sched_cores_formal.sv --top gw_sched_cores_formal
prove2: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pkg.sv rtl/sched/gw_sched_pool.sv rtl/sched/gw_sched_intake.sv rtl/sched/gw_sched_order.sv rtl/sched/gw_sched_entries.sv rtl/sched/gw_sched_check.sv rtl/sched/gw_sched_dispatch.sv rtl/sched/gw_sched_halves.sv rtl/sched/gw_sched_slots.sv rtl/sched/gw_sched_admit.sv rtl/sched/gw_sched_predict.sv rtl/sched/gw_sched_retire.sv rtl/sched/gw_sched_records.sv rtl/sched/gw_sched_core_queue.sv rtl/sched/gw_sched_enc.sv rtl/sched/gw_sched.sv formal/sched/gw_sched_cores_formal.sv --top gw_sched_cores_formal
prep -top gw_sched_cores_formal

[files]
rtl/common/gw_cfg_smallcell_pkg.sv rtl/common/gw_cfg_smallcell_pkg.sv
rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_pkg.sv rtl/common/gw_pkg.sv
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/sched/gw_sched_pkg.sv rtl/sched/gw_sched_pkg.sv
rtl/sched/gw_sched_pool.sv rtl/sched/gw_sched_pool.sv
rtl/sched/gw_sched_intake.sv rtl/sched/gw_sched_intake.sv
rtl/sched/gw_sched_order.sv rtl/sched/gw_sched_order.sv
rtl/sched/gw_sched_entries.sv rtl/sched/gw_sched_entries.sv
rtl/sched/gw_sched_check.sv rtl/sched/gw_sched_check.sv
rtl/sched/gw_sched_dispatch.sv rtl/sched/gw_sched_dispatch.sv
rtl/sched/gw_sched_halves.sv rtl/sched/gw_sched_halves.sv
rtl/sched/gw_sched_slots.sv rtl/sched/gw_sched_slots.sv
rtl/sched/gw_sched_admit.sv rtl/sched/gw_sched_admit.sv
rtl/sched/gw_sched_predict.sv rtl/sched/gw_sched_predict.sv
rtl/sched/gw_sched_retire.sv rtl/sched/gw_sched_retire.sv
rtl/sched/gw_sched_records.sv rtl/sched/gw_sched_records.sv
rtl/sched/gw_sched_core_queue.sv rtl/sched/gw_sched_core_queue.sv
rtl/sched/gw_sched_enc.sv rtl/sched/gw_sched_enc.sv
rtl/sched/gw_sched.sv rtl/sched/gw_sched.sv
formal/sched/gw_sched_cores_formal.sv formal/sched/gw_sched_cores_formal.sv
