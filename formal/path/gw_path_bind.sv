// ============================================================================
// gw_path_bind.sv : survivor map checker bound into gw_path
// ============================================================================

bind gw_path gw_path_check #(
    .LMAX(LMAX)
) u_path_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (start_i),
    .job_i       (job_i),
    .evt_valid_i (evt_valid_i),
    .evt_i       (evt_i),
    .pen0_i      (pen0_i),
    .pen1_i      (pen1_i),
    .surv_valid_o(surv_valid_o),
    .surv_o      (surv_o),
    .pm_o        (pm_o),
    .inf_o       (inf_o)
);
