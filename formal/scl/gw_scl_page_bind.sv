// ============================================================================
// gw_scl_page_bind.sv : page lineage checker bound into gw_scl
// ============================================================================

bind gw_scl gw_scl_page_check #(
    .LMAX  (LMAX),
    .STAGES(NLOG_MAX),
    .PAGE_W(PAGE_W)
) u_page_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_i),
    .live_i         (slot_en_q),
    .surv_valid_i   (surv_valid_i),
    .surv_i         (surv_i),
    .ptr_i          (ptr_q),
    .own_valid_i    (own_stage_valid),
    .own_stage_i    (own_stage),
    .wr_valid_i     (wr_valid),
    .wr_stage_i     (wr_stage),
    .ram_rd_valid_i (pipe_b_q.valid && !pipe_b_q.chan),
    .ram_rd_stage_i (pipe_b_q.stage),
    .reg_rd_valid_i (reg_op),
    .reg_rd_stage_i (cur_op.stage),
    .node_rd_valid_i(cur_valid && cur_node_op && (cur_cnt == '0)),
    .node_rd_stage_i(cur_op.stage)
);
