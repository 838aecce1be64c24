# ============================================================================
# gw_sched_pool.sby : pending pool proofs
# ============================================================================

[tasks]
prove4
prove8
groups16
counts16
prove16
cover16

[options]
prove4: mode prove
prove4: depth 8
prove8: mode prove
prove8: depth 8
groups16: mode prove
groups16: depth 2
counts16: mode prove
counts16: depth 2
prove16: mode prove
prove16: depth 3
cover16: mode cover
cover16: depth 20

[engines]
prove4: smtbmc boolector
prove8: smtbmc boolector
groups16: smtbmc yices
counts16: smtbmc bitwuzla
prove16: smtbmc yices
cover16: smtbmc yices

[script]
prove4: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pool.sv formal/sched/gw_sched_pool_formal.sv --top gw_sched_pool_formal -G COUNTS=2
prove8: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pool.sv formal/sched/gw_sched_pool_formal.sv --top gw_sched_pool_formal -G SIZE=8 -G RINGS=4 -G RSVD=1
groups16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pool.sv formal/sched/gw_sched_pool_formal.sv --top gw_sched_pool_formal -G SIZE=16 -G RINGS=4 -G RSVD=2 -G COUNTS=4
counts16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pool.sv formal/sched/gw_sched_pool_formal.sv --top gw_sched_pool_formal -G SIZE=16 -G RINGS=4 -G RSVD=2 -G COUNTS=3
prove16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pool.sv formal/sched/gw_sched_pool_formal.sv --top gw_sched_pool_formal -G SIZE=16 -G RINGS=4 -G RSVD=2 -G COUNTS=1
cover16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/sched/gw_sched_pool.sv formal/sched/gw_sched_pool_formal.sv --top gw_sched_pool_formal -G SIZE=16 -G RINGS=4 -G RSVD=2 -G COUNTS=1
prep -top gw_sched_pool_formal

[files]
rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_pkg.sv rtl/common/gw_pkg.sv
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/sched/gw_sched_pool.sv rtl/sched/gw_sched_pool.sv
formal/sched/gw_sched_pool_formal.sv formal/sched/gw_sched_pool_formal.sv
