// ============================================================================
// tb_sched_bind.sv : pool and start queue checkers bound in
// ============================================================================

bind gw_sched_pool gw_sched_pool_check #(
    .SIZE (SIZE),
    .RINGS(RINGS),
    .RSVD (RSVD)
) u_pool_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_i      (alloc_i),
    .alloc_ring_i (alloc_ring_i),
    .alloc_idx_i  (alloc_idx_o),
    .release_i    (release_i),
    .valid_i      (valid_q),
    .ring_i       (ring_q),
    .credit_i     (credit_o),
    .count_i      (count_o),
    .ring_count_i (ring_count_o),
    .shared_used_i(shared_used),
    .active_i     (active_q)
);

bind gw_sched_core_queue gw_sched_queue_check #(
    .DEPTH     (DEPTH),
    .TIME_W    (TIME_W),
    .DATA_W    (DATA_W),
    .START_LEAD(START_LEAD)
) u_queue_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cycle_i     (cycle_i),
    .push_i      (push_i),
    .push_start_i(push_start_i),
    .push_data_i (push_data_i),
    .count_i     (count_o),
    .start_i     (start_o),
    .start_data_i(start_data_o),
    .done_i      (done_i),
    .running_i   (running_o),
    .done_data_i (done_data_o)
);
