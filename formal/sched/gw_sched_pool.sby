# ============================================================================
# gw_sched_pool.sby : pending pool proof, small sizes
# ============================================================================

[tasks]
prove
full prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc boolector

[script]
~full: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pool.sv formal/sched/gw_sched_pool_formal.sv --top gw_sched_pool_formal
full: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pool.sv formal/sched/gw_sched_pool_formal.sv --top gw_sched_pool_formal -G SIZE=8 -G RINGS=4 -G RSVD=1
prep -top gw_sched_pool_formal

[files]
rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_pkg.sv rtl/common/gw_pkg.sv
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/sched/gw_sched_pool.sv rtl/sched/gw_sched_pool.sv
formal/sched/gw_sched_pool_formal.sv formal/sched/gw_sched_pool_formal.sv
