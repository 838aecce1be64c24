// ============================================================================
// gw_sched_alloc_bind.sv : slot, half, record and core queue checkers bound in
// ============================================================================

bind gw_sched_slots gw_sched_slots_check #(
    .NUM_CORES(NUM_CORES)
) u_slots_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .alloc_i         (alloc_i),
    .release_i       (release_i),
    .admit_i         (admit_i),
    .free_hit_i      (free_hit),
    .done_hit_i      (done_hit),
    .state_i         (state_q),
    .req_load_i      (req_load),
    .req_slot_i      (req_slot_o),
    .con_req_valid_i (con_req_valid_o),
    .con_req_ready_i (con_req_ready_i),
    .con_req_i       (con_req_o),
    .con_done_valid_i(con_done_valid_i)
);

bind gw_sched_halves gw_sched_halves_check #(
    .NUM_CORES(NUM_CORES)
) u_halves_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .alloc_i         (alloc_i),
    .alloc_idx_i     (alloc_idx_i),
    .join_i          (join_i),
    .leave_i         (leave_i),
    .leave_core_i    (leave_core_i),
    .state_i         (state_q),
    .sharers_i       (sharers_q),
    .done_hit_i      (done_hit),
    .req_load_i      (req_load),
    .req_pick_i      (req_pick),
    .rec_req_valid_i (rec_req_valid_o),
    .rec_req_i       (rec_req_o),
    .rec_done_valid_i(rec_done_valid_i)
);

bind gw_sched_dispatch gw_sched_dispatch_check #(
    .NUM_CORES(NUM_CORES)
) u_dispatch_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .half_state_i    (half_state_i),
    .half_sharers_i  (half_sharers_i),
    .slot_state_i    (slot_state_i),
    .grant_dec_i     (grant_dec_o),
    .grant_enc_i     (grant_enc_o),
    .dec_idx_i       (dec_idx_o),
    .binding_i       (dec_binding_o),
    .half_alloc_i    (half_alloc_o),
    .half_alloc_idx_i(half_alloc_idx_o),
    .half_join_i     (half_join_o),
    .slot_alloc_i    (slot_alloc_o),
    .slot_owner_i    (slot_owner_o)
);

bind gw_sched_retire gw_sched_records_check #(
    .NUM_CORES  (NUM_CORES),
    .REJ_CREDITS(REJ_CREDITS)
) u_records_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_i         (res_push),
    .push_data_i    (res_push_data),
    .room_i         (res_room),
    .res_valid_i    (res_job_valid_o),
    .res_ready_i    (res_job_ready_i),
    .res_job_i      (res_job_o),
    .credit_i       (credit_q),
    .rej_free_i     (rej_free_i),
    .rej_pop_i      (rej_pop),
    .rej_idx_i      (rej_idx),
    .commit_valid_i (commit_valid_i),
    .commit_reject_i(commit_reject_i),
    .adm_idx_i      (adm_idx_i),
    .is_enc_i       (is_enc_i),
    .bound_i        (bound_i),
    .bind_i         (bind_i),
    .slot_release_i (slot_release_o),
    .half_leave_i   (half_leave_o)
);

bind gw_sched gw_sched_cores_check #(
    .NUM_CORES(NUM_CORES)
) u_cores_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .state_i       (state_q),
    .bound_i       (bound_q),
    .bind_i        (bind_q),
    .is_enc_i      (is_enc),
    .commit_admit_i(commit_admit),
    .commit_enc_i  (commit_enc),
    .commit_two_i  (commit_two),
    .adm_idx_i     (adm_idx_q),
    .commit_start_i(commit_start),
    .push_i        (queue_push),
    .push_start_i  (queue_push_start),
    .push_data_i   (queue_push_data),
    .core_done_i   (core_done_i),
    .done_data_i   (queue_done_data),
    .leave_core_i  (half_leave_core),
    .grant_adm_i   (grant_adm),
    .is_seg_i      (is_seg),
    .res_room_i    (4'(res_room)),
    .res_ctx_free_i(res_ctx_free_i),
    .res_enc_free_i(res_enc_free_i)
);
