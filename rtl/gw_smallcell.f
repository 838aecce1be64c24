+incdir+rtl/common
rtl/common/gw_cfg_smallcell_pkg.sv
rtl/common/gw_pkg.sv
rtl/common/gw_rst_sync.sv
rtl/common/gw_ram_1p.sv
rtl/common/gw_ram_1r1w.sv
rtl/host/gw_host.sv
rtl/sched/gw_sched.sv
rtl/intake/gw_intake.sv
rtl/recovery/gw_recovery.sv
rtl/construct/gw_construct.sv
rtl/core/gw_core.sv
rtl/enc/gw_enc.sv
rtl/result/gw_result.sv
rtl/gw_top.sv
