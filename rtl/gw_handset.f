+incdir+rtl/common
rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_pkg.sv
rtl/construct/gw_tables_pkg.sv
rtl/common/gw_rst_sync.sv
rtl/common/gw_clk_gate.sv
rtl/common/gw_ram_1p.sv
rtl/common/gw_ram_1r1w.sv
rtl/host/gw_host_fifo.sv
rtl/host/gw_host_skid.sv
rtl/host/gw_host_regs.sv
rtl/host/gw_host_fetch.sv
rtl/host/gw_host_arb.sv
rtl/host/gw_host.sv
rtl/sched/gw_sched_pkg.sv
rtl/sched/gw_sched_pool.sv
rtl/sched/gw_sched_order.sv
rtl/sched/gw_sched_halves.sv
rtl/sched/gw_sched_slots.sv
rtl/sched/gw_sched_predict.sv
rtl/sched/gw_sched_core_queue.sv
rtl/sched/gw_sched_intake.sv
rtl/sched/gw_sched_records.sv
rtl/sched/gw_sched_enc.sv
rtl/sched/gw_sched_entries.sv
rtl/sched/gw_sched_check.sv
rtl/sched/gw_sched_dispatch.sv
rtl/sched/gw_sched_admit.sv
rtl/sched/gw_sched_retire.sv
rtl/sched/gw_sched.sv
rtl/intake/gw_intake_fifo.sv
rtl/intake/gw_intake_pack.sv
rtl/intake/gw_intake_write.sv
rtl/intake/gw_intake.sv
rtl/recovery/gw_recovery_fetch.sv
rtl/recovery/gw_recovery_merge.sv
rtl/recovery/gw_recovery_fold.sv
rtl/recovery/gw_recovery.sv
rtl/construct/gw_construct_pkg.sv
rtl/construct/gw_construct_stream.sv
rtl/construct/gw_construct_chunk.sv
rtl/construct/gw_construct_info.sv
rtl/construct/gw_construct_known.sv
rtl/construct/gw_construct.sv
rtl/path/gw_path_pkg.sv
rtl/path/gw_path_sort.sv
rtl/path/gw_path.sv
rtl/select/gw_select_trace.sv
rtl/select/gw_select.sv
rtl/scl/gw_scl_pkg.sv
rtl/scl/gw_scl_walk.sv
rtl/scl/gw_scl_chan.sv
rtl/scl/gw_scl_sram.sv
rtl/scl/gw_scl_regs.sv
rtl/scl/gw_scl_lanes.sv
rtl/scl/gw_scl_node.sv
rtl/scl/gw_scl_spc.sv
rtl/scl/gw_scl_psum.sv
rtl/scl/gw_scl.sv
rtl/core/gw_core_attempt.sv
rtl/core/gw_core.sv
rtl/enc/gw_enc_xform.sv
rtl/enc/gw_enc_ilv.sv
rtl/enc/gw_enc_ufill.sv
rtl/enc/gw_enc_out.sv
rtl/enc/gw_enc_tri.sv
rtl/enc/gw_enc_mem.sv
rtl/enc/gw_enc.sv
rtl/result/gw_result_pkg.sv
rtl/result/gw_result_irq.sv
rtl/result/gw_result_writer.sv
rtl/result/gw_result_slice.sv
rtl/result/gw_result_age.sv
rtl/result/gw_result.sv
rtl/gw_top.sv
