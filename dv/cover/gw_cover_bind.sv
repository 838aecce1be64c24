// ============================================================================
// gw_cover_bind.sv : binds of the cover point modules
// ============================================================================

bind gw_top gw_cover_top u_cover_top (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_bid_i    (m_axi_bid_i),
    .m_axi_bresp_i  (m_axi_bresp_i),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (m_axi_bready_o),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rresp_i  (m_axi_rresp_i),
    .m_axi_rlast_i  (m_axi_rlast_i),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (m_axi_rready_o),
    .s_axis_tlast_i (s_axis_tlast_i),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tready_o(s_axis_tready_o)
);

bind gw_construct gw_cover_construct u_cover_construct (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready_o),
    .req_i      (req_i)
);

bind gw_enc gw_cover_enc u_cover_enc (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .job_valid_i(job_valid_i),
    .job_ready_o(job_ready_o),
    .job_i      (job_i)
);

bind gw_recovery gw_cover_recovery u_cover_recovery (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready_o),
    .req_i      (req_i)
);

bind gw_core gw_cover_core u_cover_core (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .slot_wr_valid_i(slot_wr_valid_i),
    .slot_wr_i      (slot_wr_i),
    .start_i        (start_i),
    .job_i          (job_i),
    .res_valid_o    (res_valid_o),
    .res_ready_i    (res_ready_i),
    .res_o          (res_o)
);

bind gw_scl_walk gw_cover_walk u_cover_walk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (start_i),
    .start_n_log2_o(start_n_log2_o),
    .op_valid_o    (op_valid_o),
    .op_o          (op_o),
    .op_pop_i      (op_pop_i)
);

bind gw_path gw_cover_path #(
    .LMAX(LMAX)
) u_cover_path (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (start_i),
    .job_i       (job_i),
    .evt_valid_i (evt_valid_i),
    .evt_i       (evt_i),
    .pen0_i      (pen0_i),
    .surv_valid_o(surv_valid_o),
    .surv_o      (surv_o),
    .inf_o       (inf_o)
);

bind gw_path_sort gw_cover_sort #(
    .LMAX(LMAX)
) u_cover_sort (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (valid_i),
    .list_size_i(list_size_i),
    .cand_inf_i (cand_inf_i),
    .cand_pm_i  (cand_pm_i)
);

bind gw_sched gw_cover_sched #(
    .NUM_CORES(NUM_CORES)
) u_cover_sched (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .desc_valid_i(desc_valid_i),
    .desc_ready_o(desc_ready_o),
    .desc_i      (desc_i),
    .pool_count_o(pool_count_o),
    .core_start_o(core_start_o),
    .core_job_o  (core_job_o)
);

bind gw_sched_dispatch gw_cover_place #(
    .NUM_CORES    (NUM_CORES),
    .HALF_STATE_W ($bits(half_state_i[0])),
    .SLOT_STATE_W ($bits(slot_state_i[0])),
    .HALF_FREE    (HALF_FREE),
    .SLOT_FREE    (SLOT_FREE),
    .SLOT_ALLOC   (SLOT_ALLOC),
    .SLOT_BUILDING(SLOT_BUILDING),
    .SLOT_BUILT   (SLOT_BUILT)
) u_cover_place (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .half_state_i     (half_state_i),
    .slot_state_i     (slot_state_i),
    .unit_free_valid_i(unit_free_valid_i),
    .unit_free_time_i (unit_free_time_i),
    .half_alloc_o     (half_alloc_o),
    .alloc_core_i     (dec_binding_o.core)
);

bind gw_result gw_cover_result_meet #(
    .NUM_CORES(NUM_CORES)
) u_cover_result_meet (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ctx_ready_i(ready[NUM_CORES*JOB_SLOTS-1:0])
);

// The wait count is the writer's own simulation reference of records taken
// ahead of each ready source.
bind gw_result gw_cover_result_age #(
    .NUM_CORES (NUM_CORES),
    .NUM_REJ   (REJ_DEPTH),
    .WAIT_BOUND(WAIT_BOUND)
) u_cover_result_age (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ready_i     (ready),
    .pick_load_i (pick_load),
    .pick_i      (pick),
    .wait_count_i(queued)
);

bind gw_result gw_cover_result u_cover_result (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cpl_size_i(cpl_size_i),
    .cpl_cons_i(cpl_cons_i),
    .cpl_prod_o(cpl_prod_o)
);

bind gw_host_fetch gw_cover_fetch u_cover_fetch (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ring_cons_o(ring_cons_o)
);

// The enables are connected where they are declared. When gw_core named
// them inside $bits of the bind parameters, Verilator 5.052 declared those
// of the gw_scl submodules at their default LMAX of 8 in the L=16 build.
bind gw_scl gw_cover_gate_scl #(
    .LMAX   (LMAX),
    .NUM_REG(NUM_REG),
    .OWN_W  ($bits({ptr_gate_en, node_gate_en})),
    .XBAR_W ($bits(opnd_gate_en))
) u_cover_gate (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_i),
    .busy_i         (busy_o),
    .own_en_i       ({ptr_gate_en, node_gate_en}),
    .xbar_en_i      (opnd_gate_en),
    .regs_wr_valid_i(wr_valid && !wr_sram),
    .regs_wr_stage_i(wr_stage),
    .slot_en_i      (slot_en_q)
);

bind gw_scl_node gw_cover_gate #(
    .SCL_W($bits({sum_en, bits_en, fork_en}))
) u_cover_gate (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (start_i),
    .busy_i     (1'b1),
    .scl_en_i   ({sum_en, bits_en, fork_en}),
    .xbar_en_i  (1'b0),
    .path_en_i  (1'b0),
    .select_en_i(1'b0)
);

bind gw_scl_psum gw_cover_gate #(
    .SCL_W($bits(sums_en))
) u_cover_gate (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (start_i),
    .busy_i     (1'b1),
    .scl_en_i   (sums_en),
    .xbar_en_i  (1'b0),
    .path_en_i  (1'b0),
    .select_en_i(1'b0)
);

bind gw_scl_spc gw_cover_gate #(
    .SCL_W($bits({tree_a_en, tree_bc_en, path_en, stage_en}))
) u_cover_gate (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (start_i),
    .busy_i     (1'b1),
    .scl_en_i   ({tree_a_en, tree_bc_en, path_en, stage_en}),
    .xbar_en_i  (1'b0),
    .path_en_i  (1'b0),
    .select_en_i(1'b0)
);

bind gw_path gw_cover_gate #(
    .PATH_W($bits({slot_gate_en, ustage_gate_en}))
) u_cover_gate (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (start_i),
    .busy_i     (1'b1),
    .scl_en_i   (1'b0),
    .xbar_en_i  (1'b0),
    .path_en_i  ({slot_gate_en, ustage_gate_en}),
    .select_en_i(1'b0)
);

bind gw_select gw_cover_gate #(
    .SELECT_W($bits(syn_gate_en))
) u_cover_gate (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (start_i),
    .busy_i     (busy_o),
    .scl_en_i   (1'b0),
    .xbar_en_i  (1'b0),
    .path_en_i  (1'b0),
    .select_en_i(syn_gate_en)
);

bind gw_top gw_cover_clk_on #(
    .NUM_CORES(NUM_CORES)
) u_cover_clk_on (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clk_on_i   (ctrl.clk_on),
    .core_busy_i(core_busy)
);
