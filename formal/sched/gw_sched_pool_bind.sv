// ============================================================================
// gw_sched_pool_bind.sv : pool checker bound into gw_sched_pool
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
