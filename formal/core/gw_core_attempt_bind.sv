// ============================================================================
// gw_core_attempt_bind.sv : attempt checker bound into gw_core_attempt
// ============================================================================

bind gw_core_attempt gw_core_attempt_check u_attempt_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .start_i(start_i),
    .job_i  (job_i),
    .busy_o (busy_o),
    .start_o(start_o),
    .job_o  (job_o),
    .last_o (last_o),
    .done_i (done_i),
    .retry_i(retry_i),
    .pass_i (pass_i)
);
