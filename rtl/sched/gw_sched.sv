// ============================================================================
// gw_sched.sv : pending pool, prediction and admission
// ============================================================================

module gw_sched
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter int unsigned NUM_CORES   = gw_cfg_pkg::NUM_CORES,
    parameter int unsigned LANES       = gw_cfg_pkg::LANES,
    parameter int unsigned REJ_CREDITS = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [gw_pkg::CYCLE_W-1:0] cycle_count_i,
    input gw_pkg::ctrl_t ctrl_i,

    // descriptors
    input logic desc_valid_i,
    output logic desc_ready_o,
    input gw_pkg::desc_entry_t desc_i,
    output logic [gw_pkg::NUM_RINGS-1:0] pool_credit_o,
    output logic [4:0] pool_count_o,

    // LLR tags
    input gw_pkg::tag_state_t [gw_pkg::NUM_TAGS-1:0] tag_state_i,
    output logic [gw_pkg::NUM_TAGS-1:0][4:0] tag_readers_o,

    // rate recovery
    output logic rec_req_valid_o,
    input logic rec_req_ready_i,
    output gw_pkg::rec_req_t rec_req_o,
    input logic rec_done_valid_i,
    input gw_pkg::rec_done_t rec_done_i,

    // code construction
    output logic con_req_valid_o,
    input logic con_req_ready_i,
    output gw_pkg::con_req_t con_req_o,
    input logic con_done_valid_i,
    input gw_pkg::con_done_t con_done_i,

    // decoder cores
    output logic [NUM_CORES-1:0] core_start_o,
    output gw_pkg::core_job_t [NUM_CORES-1:0] core_job_o,
    input logic [NUM_CORES-1:0] core_done_i,
    input logic [NUM_CORES-1:0] core_slot_free_i,
    input logic [NUM_CORES-1:0] core_slot_free_idx_i,

    // encoder
    output logic enc_job_valid_o,
    input logic enc_job_ready_i,
    output gw_pkg::enc_job_t enc_job_o,
    input logic enc_loaded_i,
    output logic enc_start_o,
    output logic enc_drop_o,
    input logic enc_done_i,
    input logic enc_idle_i,

    // result writer
    output logic res_job_valid_o,
    input logic res_job_ready_i,
    output gw_pkg::res_job_t res_job_o,
    input logic res_rej_free_i,
    input logic [NUM_CORES*gw_pkg::JOB_SLOTS-1:0] res_ctx_free_i,
    input logic res_enc_free_i
);

  `include "gw_assert.svh"

  // ==========================================================================
  // Declarations
  // ==========================================================================

  localparam int unsigned NUM_HALF = NUM_CORES * HALVES;
  localparam int unsigned HALF_W = $clog2(NUM_HALF);
  localparam int unsigned NUM_SLOT = NUM_CORES * JOB_SLOTS + 1;
  localparam int unsigned ENC_SLOT = NUM_CORES * JOB_SLOTS;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOT);
  localparam int unsigned NUM_UNITS = NUM_CORES + 1;
  localparam int unsigned RES_PTR_W = $clog2(RES_DEPTH) + 1;
  localparam int unsigned QUEUE_W = $bits(core_job_t) + 1;
  localparam int unsigned CORE_IDX_W = $clog2(NUM_CORES);

  typedef logic [POOL_SIZE-1:0] pool_vec_t;

  // pool entries
  entry_state_e [ POOL_SIZE-1:0]                              state_q;
  job_t         [ POOL_SIZE-1:0]                              job_q;
  derived_t     [ POOL_SIZE-1:0]                              derived_q;
  logic         [ POOL_SIZE-1:0][  NUM_SEGS-1:0]              bound_q;
  binding_t     [ POOL_SIZE-1:0][  NUM_SEGS-1:0]              bind_q;
  status_e      [ POOL_SIZE-1:0]                              status_q;
  pool_vec_t                                                  pool_valid;
  logic         [POOL_IDX_W-1:0]                              alloc_idx;
  logic                                                       accept;
  logic         [ POOL_SIZE-1:0]                              pool_release;
  logic         [ POOL_SIZE-1:0][ POOL_SIZE-1:0]              precedes;
  logic         [ POOL_SIZE-1:0][           1:0]              entry_ring;
  logic         [ POOL_SIZE-1:0][   CYCLE_W-1:0]              entry_deadline;

  // entry pipeline
  job_t                                                       accept_job;
  logic                                                       insert;
  logic         [POOL_IDX_W-1:0]                              insert_idx;
  job_t                                                       insert_job;
  logic                                                       write;
  logic         [POOL_IDX_W-1:0]                              write_idx;
  logic                                                       write_ok;
  derived_t                                                   write_derived;

  // per-entry checks
  pool_vec_t                                                  is_enc;
  pool_vec_t                                                  is_seg;
  pool_vec_t                                                  tag_ready;
  pool_vec_t                                                  tag_reject;
  pool_vec_t                                                  reject_now;
  status_e      [ POOL_SIZE-1:0]                              reject_status;

  // halves and slots
  half_state_e  [  NUM_HALF-1:0]                              half_state;
  rec_key_t     [  NUM_HALF-1:0]                              half_key;
  logic         [  NUM_HALF-1:0][  SHARER_W-1:0]              half_sharers;
  logic                                                       half_alloc;
  logic         [    HALF_W-1:0]                              half_alloc_idx;
  rec_key_t                                                   half_alloc_key;
  logic         [  NUM_HALF-1:0]                              half_join;
  logic         [  NUM_HALF-1:0][           1:0]              half_leave;
  logic         [  NUM_HALF-1:0]                              half_leave_core;
  slot_state_e  [  NUM_SLOT-1:0]                              slot_state;
  logic         [  NUM_SLOT-1:0][  CYCLES_W-1:0]              slot_cycles;
  logic         [  NUM_SLOT-1:0][  CYCLES_W-1:0]              slot_worst;
  logic         [ POOL_SIZE-1:0][ ATTEMPT_W-1:0]              entry_attempts;
  logic         [  NUM_SLOT-1:0]                              slot_alloc;
  logic         [  NUM_SLOT-1:0][POOL_IDX_W-1:0]              slot_owner;
  logic         [  NUM_SLOT-1:0]                              slot_release;
  logic         [  NUM_SLOT-1:0]                              slot_admit;
  logic         [POOL_IDX_W-1:0]                              con_owner;
  logic         [    SLOT_W-1:0]                              con_slot;
  logic         [  NUM_SLOT-1:0]                              slot_seg2_q;
  con_req_t                                                   con_payload;

  // dispatch
  pool_vec_t                                                  grant_dec;
  pool_vec_t                                                  grant_enc;
  logic         [POOL_IDX_W-1:0]                              dec_idx;
  logic         [POOL_IDX_W-1:0]                              enc_idx;
  binding_t                                                   dec_binding;
  logic                                                       dec_seg;

  // admission
  pool_vec_t                                                  grant_adm;
  logic         [POOL_IDX_W-1:0]                              adm_idx_q;
  logic                                                       commit_valid;
  logic                                                       commit_late;
  logic                                                       commit_fixed;
  logic         [           1:0][   CYCLE_W-1:0]              commit_start;
  logic         [           1:0][   CYCLE_W-1:0]              commit_finish;
  logic         [ NUM_UNITS-1:0]                              unit_free_valid;
  logic         [ NUM_UNITS-1:0][   CYCLE_W-1:0]              unit_free_time;
  logic                                                       commit_enc;
  logic                                                       commit_two;
  logic                                                       commit_admit;
  logic                                                       commit_reject;

  // rejection and records
  logic                                                       rej_pop;
  logic         [POOL_IDX_W-1:0]                              rej_idx;
  logic         [ RES_PTR_W-1:0]                              res_room;
  logic                                                       rej_room;

  // core and encoder queues
  logic         [ NUM_CORES-1:0][           1:0]              queue_push;
  logic         [ NUM_CORES-1:0][           1:0][CYCLE_W-1:0] queue_push_start;
  logic         [ NUM_CORES-1:0][           1:0][QUEUE_W-1:0] queue_push_data;
  logic         [ NUM_CORES-1:0][   QUEUE_W-1:0]              queue_start_data;
  logic         [ NUM_CORES-1:0][   QUEUE_W-1:0]              queue_done_data;
  logic         [           1:0]                              enc_queue_push;
  logic         [           1:0]                              enc_queue_count;

  // encoder hand-off
  logic                                                       enc_owner_q;
  logic         [POOL_IDX_W-1:0]                              enc_owner_idx_q;
  logic                                                       enc_sent_q;
  logic                                                       enc_loaded_q;
  logic                                                       enc_drop_pending_q;
  logic                                                       enc_release;
  enc_job_t                                                   enc_grant_job;

  // ==========================================================================
  // Cycle count
  // ==========================================================================

  // The count is registered one ahead, so cycle_q equals cycle_count_i in
  // every cycle while the count advances by one per cycle and no input cone
  // starts at the port. A load or jump of the count reaches the scheduler one
  // cycle late, which only happens while the block is idle.
  logic         [   CYCLE_W-1:0]                              cycle_q;

  always_ff @(posedge clk_i) begin
    cycle_q <= cycle_count_i + CYCLE_W'(1);
  end

  // ==========================================================================
  // Pool
  // ==========================================================================

  gw_sched_pool u_pool (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (accept),
      .alloc_ring_i(desc_i.ring),
      .alloc_idx_o (alloc_idx),
      .release_i   (pool_release),
      .valid_o     (pool_valid),
      .credit_o    (pool_credit_o),
      .count_o     (pool_count_o),
      .ring_count_o()
  );

  assign desc_ready_o = pool_credit_o[desc_i.ring];
  assign accept       = desc_valid_i && desc_ready_o;

  // ==========================================================================
  // Entry pipeline
  // ==========================================================================

  gw_sched_intake #(
      .LANES(LANES)
  ) u_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cycle_i        (cycle_q),
      .accept_i       (accept),
      .accept_idx_i   (alloc_idx),
      .accept_job_i   (accept_job),
      .insert_o       (insert),
      .insert_idx_o   (insert_idx),
      .insert_job_o   (insert_job),
      .write_o        (write),
      .write_idx_o    (write_idx),
      .write_ok_o     (write_ok),
      .write_derived_o(write_derived)
  );

  assign accept_job = job_from_desc(desc_i);

  gw_sched_order u_order (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .insert_i         (insert),
      .insert_idx_i     (insert_idx),
      .insert_ring_i    (insert_job.ring),
      .insert_deadline_i(insert_job.deadline),
      .valid_i          (pool_valid),
      .ring_i           (entry_ring),
      .deadline_i       (entry_deadline),
      .precedes_o       (precedes)
  );

  always_comb begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      entry_ring[i]     = job_q[i].ring;
      entry_deadline[i] = job_q[i].deadline;
      entry_attempts[i] = derived_q[i].attempts;
    end
  end

  // ==========================================================================
  // Entry state
  // ==========================================================================

  gw_sched_entries u_entries (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (accept),
      .accept_idx_i   (alloc_idx),
      .accept_job_i   (accept_job),
      .write_i        (write),
      .write_idx_i    (write_idx),
      .write_ok_i     (write_ok),
      .write_derived_i(write_derived),
      .reject_now_i   (reject_now),
      .reject_status_i(reject_status),
      .is_seg_i       (is_seg),
      .grant_dec_i    (grant_dec),
      .grant_enc_i    (grant_enc),
      .dec_seg_i      (dec_seg),
      .dec_binding_i  (dec_binding),
      .grant_adm_i    (grant_adm),
      .commit_valid_i (commit_valid),
      .adm_idx_i      (adm_idx_q),
      .rej_pop_i      (rej_pop),
      .rej_idx_i      (rej_idx),
      .pool_valid_i   (pool_valid),
      .state_o        (state_q),
      .job_o          (job_q),
      .derived_o      (derived_q),
      .bound_o        (bound_q),
      .bind_o         (bind_q),
      .status_o       (status_q)
  );

  // ==========================================================================
  // Tag, deadline and half checks
  // ==========================================================================

  gw_sched_check #(
      .NUM_CORES(NUM_CORES)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cycle_i        (cycle_q),
      .state_i        (state_q),
      .job_i          (job_q),
      .derived_i      (derived_q),
      .bound_i        (bound_q),
      .bind_i         (bind_q),
      .tag_state_i    (tag_state_i),
      .half_state_i   (half_state),
      .tag_readers_o  (tag_readers_o),
      .accept_i       (accept),
      .desc_i         (desc_i),
      .is_enc_o       (is_enc),
      .is_seg_o       (is_seg),
      .tag_ready_o    (tag_ready),
      .tag_reject_o   (tag_reject),
      .reject_now_o   (reject_now),
      .reject_status_o(reject_status)
  );

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  gw_sched_dispatch #(
      .NUM_CORES(NUM_CORES)
  ) u_dispatch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .state_i           (state_q),
      .job_i             (job_q),
      .derived_i         (derived_q),
      .bound_i           (bound_q),
      .is_enc_i          (is_enc),
      .is_seg_i          (is_seg),
      .tag_ready_i       (tag_ready),
      .precedes_i        (precedes),
      .half_state_i      (half_state),
      .half_key_i        (half_key),
      .half_sharers_i    (half_sharers),
      .slot_state_i      (slot_state),
      .unit_free_valid_i (unit_free_valid),
      .unit_free_time_i  (unit_free_time),
      .enc_owner_i       (enc_owner_q),
      .enc_offer_i       (enc_job_valid_o),
      .enc_drop_pending_i(enc_drop_pending_q),
      .enc_queue_count_i (enc_queue_count),
      .enc_idle_i        (enc_idle_i),
      .grant_dec_o       (grant_dec),
      .grant_enc_o       (grant_enc),
      .dec_idx_o         (dec_idx),
      .enc_idx_o         (enc_idx),
      .dec_seg_o         (dec_seg),
      .dec_binding_o     (dec_binding),
      .half_alloc_o      (half_alloc),
      .half_alloc_idx_o  (half_alloc_idx),
      .half_alloc_key_o  (half_alloc_key),
      .half_join_o       (half_join),
      .slot_alloc_o      (slot_alloc),
      .slot_owner_o      (slot_owner)
  );

  // ==========================================================================
  // Halves and slots
  // ==========================================================================

  gw_sched_halves #(
      .NUM_CORES(NUM_CORES)
  ) u_halves (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_i         (half_alloc),
      .alloc_idx_i     (half_alloc_idx),
      .alloc_key_i     (half_alloc_key),
      .join_i          (half_join),
      .leave_i         (half_leave),
      .leave_core_i    (half_leave_core),
      .state_o         (half_state),
      .key_o           (half_key),
      .sharers_o       (half_sharers),
      .rec_req_valid_o (rec_req_valid_o),
      .rec_req_ready_i (rec_req_ready_i),
      .rec_req_o       (rec_req_o),
      .rec_done_valid_i(rec_done_valid_i),
      .rec_done_i      (rec_done_i)
  );

  // segment held by each slot
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (slot_alloc[s]) slot_seg2_q[s] <= (s != ENC_SLOT) && dec_seg;
    end
  end

  logic [KNOWN_POS_W-1:0] con_known_mask;
  logic [KNOWN_POS_W-1:0] con_known_value;

  assign {con_known_mask, con_known_value} = known_of_segment(
      desc_from_job(job_q[con_owner]), derived_q[con_owner].params, slot_seg2_q[con_slot]
  );

  always_comb begin
    con_payload             = '0;
    con_payload.known_mask  = con_known_mask;
    con_payload.known_value = con_known_value;
    con_payload.job_type    = job_q[con_owner].job_type;
    con_payload.params      = derived_q[con_owner].params;
    con_payload.sc_rate0    = ctrl_i.sc_rate0;
    con_payload.sc_rate1    = ctrl_i.sc_rate1;
    con_payload.sc_rep      = ctrl_i.sc_rep;
    con_payload.sc_spc      = ctrl_i.sc_spc;
  end

  gw_sched_slots #(
      .NUM_CORES(NUM_CORES)
  ) u_slots (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_i             (slot_alloc),
      .alloc_owner_i       (slot_owner),
      .release_i           (slot_release),
      .admit_i             (slot_admit),
      .core_slot_free_i    (core_slot_free_i),
      .core_slot_free_idx_i(core_slot_free_idx_i),
      .attempts_i          (entry_attempts),
      .state_o             (slot_state),
      .cycles_o            (slot_cycles),
      .worst_o             (slot_worst),
      .req_owner_o         (con_owner),
      .req_slot_o          (con_slot),
      .req_payload_i       (con_payload),
      .con_req_valid_o     (con_req_valid_o),
      .con_req_ready_i     (con_req_ready_i),
      .con_req_o           (con_req_o),
      .con_done_valid_i    (con_done_valid_i),
      .con_done_i          (con_done_i)
  );

  // ==========================================================================
  // Admission
  // ==========================================================================

  gw_sched_admit #(
      .NUM_CORES(NUM_CORES)
  ) u_admit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cycle_i          (cycle_q),
      .enable_i         (ctrl_i.enable),
      .state_i          (state_q),
      .job_i            (job_q),
      .derived_i        (derived_q),
      .bind_i           (bind_q),
      .is_enc_i         (is_enc),
      .is_seg_i         (is_seg),
      .reject_now_i     (reject_now),
      .precedes_i       (precedes),
      .half_state_i     (half_state),
      .slot_state_i     (slot_state),
      .slot_cycles_i    (slot_cycles),
      .slot_worst_i     (slot_worst),
      .res_ctx_free_i   (res_ctx_free_i),
      .res_enc_free_i   (res_enc_free_i),
      .res_room_i       (res_room),
      .rej_room_i       (rej_room),
      .enc_owner_i      (enc_owner_q),
      .enc_owner_idx_i  (enc_owner_idx_q),
      .enc_sent_i       (enc_sent_q),
      .enc_loaded_i     (enc_loaded_q),
      .core_done_i      (core_done_i),
      .enc_done_i       (enc_done_i),
      .grant_adm_o      (grant_adm),
      .adm_idx_o        (adm_idx_q),
      .commit_valid_o   (commit_valid),
      .commit_late_o    (commit_late),
      .commit_fixed_o   (commit_fixed),
      .commit_admit_o   (commit_admit),
      .commit_reject_o  (commit_reject),
      .commit_enc_o     (commit_enc),
      .commit_two_o     (commit_two),
      .commit_start_o   (commit_start),
      .commit_finish_o  (commit_finish),
      .unit_free_valid_o(unit_free_valid),
      .unit_free_time_o (unit_free_time)
  );

  // ==========================================================================
  // Rejection and result records
  // ==========================================================================

  gw_sched_retire #(
      .NUM_CORES  (NUM_CORES),
      .REJ_CREDITS(REJ_CREDITS)
  ) u_retire (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .state_i        (state_q),
      .job_i          (job_q),
      .derived_i      (derived_q),
      .bound_i        (bound_q),
      .bind_i         (bind_q),
      .status_i       (status_q),
      .is_enc_i       (is_enc),
      .commit_valid_i (commit_valid),
      .commit_late_i  (commit_late),
      .commit_fixed_i (commit_fixed),
      .commit_admit_i (commit_admit),
      .commit_reject_i(commit_reject),
      .commit_enc_i   (commit_enc),
      .commit_two_i   (commit_two),
      .adm_idx_i      (adm_idx_q),
      .commit_finish_i(commit_finish),
      .slot_state_i   (slot_state),
      .slot_cycles_i  (slot_cycles),
      .rej_pop_o      (rej_pop),
      .rej_idx_o      (rej_idx),
      .half_leave_o   (half_leave),
      .slot_release_o (slot_release),
      .slot_admit_o   (slot_admit),
      .enc_release_o  (enc_release),
      .pool_release_o (pool_release),
      .res_room_o     (res_room),
      .rej_room_o     (rej_room),
      .rej_free_i     (res_rej_free_i),
      .res_job_valid_o(res_job_valid_o),
      .res_job_ready_i(res_job_ready_i),
      .res_job_o      (res_job_o)
  );

  // ==========================================================================
  // Core and encoder queues
  // ==========================================================================

  always_comb begin
    binding_t                   binding;
    core_job_t                  job;
    logic      [CORE_IDX_W-1:0] core;
    logic                       lane;
    logic      [    LIST_W-1:0] first_list;
    first_list       = commit_fixed ? '0 : LIST_W'(job_q[adm_idx_q].first_list);
    binding          = '0;
    job              = '0;
    core             = '0;
    lane             = 1'b0;
    queue_push       = '0;
    queue_push_start = '0;
    queue_push_data  = '0;
    if (commit_admit && !commit_enc) begin
      for (int s = 0; s < NUM_SEGS; s++) begin
        if (s == 0 || commit_two) begin
          binding                      = bind_q[adm_idx_q][s];
          job.slot                     = binding.slot;
          job.half                     = binding.half;
          job.list_size                = list_size_of(job_q[adm_idx_q].list_size);
          job.first_list               = first_list;
          job.rnti_count               = job_q[adm_idx_q].rnti_count;
          job.rnti                     = job_q[adm_idx_q].rnti;
          core                         = CORE_IDX_W'(binding.core);
          lane                         = (s == 1) && queue_push[core][0];
          queue_push[core][lane]       = 1'b1;
          queue_push_start[core][lane] = commit_start[s];
          queue_push_data[core][lane]  = {job, binding.half};
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_queue
    gw_sched_core_queue #(
        .DEPTH     (JOB_SLOTS),
        .TIME_W    (CYCLE_W),
        .DATA_W    (QUEUE_W),
        .START_LEAD(1)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cycle_i     (cycle_q),
        .push_i      (queue_push[c]),
        .push_start_i(queue_push_start[c]),
        .push_data_i (queue_push_data[c]),
        .count_o     (),
        .start_o     (core_start_o[c]),
        .start_data_o(queue_start_data[c]),
        .done_i      (core_done_i[c]),
        .running_o   (),
        .done_data_o (queue_done_data[c])
    );

    assign core_job_o[c] = queue_start_data[c][QUEUE_W-1:1];
  end

  always_comb begin
    for (int h = 0; h < NUM_HALF; h++) begin
      half_leave_core[h] = core_done_i[h/HALVES] && (queue_done_data[h/HALVES][0] == 1'(h % HALVES));
    end
  end

  assign enc_queue_push = {1'b0, commit_admit && commit_enc};

  gw_sched_core_queue #(
      .DEPTH     (2),
      .TIME_W    (CYCLE_W),
      .DATA_W    (1),
      .START_LEAD(0)
  ) u_enc_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cycle_i     (cycle_q),
      .push_i      (enc_queue_push),
      .push_start_i({commit_start[0], commit_start[0]}),
      .push_data_i ('0),
      .count_o     (enc_queue_count),
      .start_o     (enc_start_o),
      .start_data_o(),
      .done_i      (enc_done_i),
      .running_o   (),
      .done_data_o ()
  );

  // ==========================================================================
  // Encoder hand-off
  // ==========================================================================

  always_comb begin
    enc_grant_job          = '0;
    enc_grant_job.job_type = job_q[enc_idx].job_type;
    enc_grant_job.params   = derived_q[enc_idx].params;
    enc_grant_job.in_addr  = job_q[enc_idx].in_addr;
    enc_grant_job.out_addr = job_q[enc_idx].out_addr;
    enc_grant_job.rnti     = job_q[enc_idx].rnti[0];
    enc_grant_job.a_len    = job_q[enc_idx].a_len;
    enc_grant_job.e_len    = job_q[enc_idx].e_len;
  end

  gw_sched_enc u_enc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .grant_i        (grant_enc != '0),
      .grant_idx_i    (enc_idx),
      .grant_job_i    (enc_grant_job),
      .release_i      (enc_release),
      .admit_i        (commit_admit && commit_enc),
      .owner_o        (enc_owner_q),
      .owner_idx_o    (enc_owner_idx_q),
      .sent_o         (enc_sent_q),
      .loaded_o       (enc_loaded_q),
      .drop_pending_o (enc_drop_pending_q),
      .enc_job_valid_o(enc_job_valid_o),
      .enc_job_ready_i(enc_job_ready_i),
      .enc_job_o      (enc_job_o),
      .enc_loaded_i   (enc_loaded_i),
      .enc_drop_o     (enc_drop_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `GW_ASSERT_KNOWN(sched_core_start_known, core_start_o, clk_i, rst_ni)
  `GW_ASSERT(sched_queue_core_range,
             (commit_admit && !commit_enc) |-> (bind_q[adm_idx_q][0].core < CORE_W'(NUM_CORES)),
             clk_i, rst_ni)
  `GW_ASSERT(sched_queue_core2_range,
             (commit_admit && commit_two) |-> (bind_q[adm_idx_q][1].core < CORE_W'(NUM_CORES)),
             clk_i, rst_ni)
  `GW_ASSERT(sched_con_known_value,
             con_req_valid_o |-> ((con_req_o.known_value & ~con_req_o.known_mask) == '0), clk_i,
             rst_ni)
  `GW_ASSERT(sched_con_known_enc,
             (con_req_valid_o && (con_req_o.target == TGT_ENC)) |-> (con_req_o.known_mask == '0),
             clk_i, rst_ni)

  // Core count check
  if ((NUM_CORES < 2) || (NUM_CORES > 3)) begin : g_cores_check
    $error("gw_sched: NUM_CORES must be 2 or 3");
  end

endmodule
