// ============================================================================
// gw_sched.sv : pending pool, prediction and admission
// ============================================================================

module gw_sched
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    parameter int unsigned LANES     = gw_cfg_pkg::LANES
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
  localparam int unsigned UNIT_W = $clog2(NUM_UNITS);
  localparam int unsigned RES_PTR_W = $clog2(RES_DEPTH) + 1;
  localparam int unsigned QUEUE_W = $bits(core_job_t) + 1;

  typedef logic [POOL_SIZE-1:0] pool_vec_t;

  // pool entries
  entry_state_e                                               state_q            [POOL_SIZE];
  entry_state_e                                               state_d            [POOL_SIZE];
  job_t                                                       job_q              [POOL_SIZE];
  derived_t                                                   derived_q          [POOL_SIZE];
  logic         [  NUM_SEGS-1:0]                              bound_q            [POOL_SIZE];
  binding_t     [  NUM_SEGS-1:0]                              bind_q             [POOL_SIZE];
  status_e                                                    status_q           [POOL_SIZE];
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
  pool_vec_t                                                  expired;
  pool_vec_t                                                  half_error;
  pool_vec_t                                                  recovered;
  pool_vec_t                                                  reject_now;
  status_e                                                    reject_status      [POOL_SIZE];
  logic         [ TAG_GEN_W-1:0]                              gen_diff           [POOL_SIZE];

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
  logic         [  NUM_SLOT-1:0]                              slot_alloc;
  logic         [  NUM_SLOT-1:0][POOL_IDX_W-1:0]              slot_owner;
  logic         [  NUM_SLOT-1:0]                              slot_release;
  logic         [  NUM_SLOT-1:0]                              slot_admit;
  logic         [POOL_IDX_W-1:0]                              con_owner;
  con_req_t                                                   con_payload;

  // dispatch
  rec_key_t                                                   entry_key          [POOL_SIZE];
  logic         [  NUM_HALF-1:0]                              entry_match        [POOL_SIZE];
  pool_vec_t                                                  any_match;
  pool_vec_t                                                  join_ok;
  pool_vec_t                                                  cand_dec;
  pool_vec_t                                                  cand_enc;
  pool_vec_t                                                  grant_dec;
  pool_vec_t                                                  grant_enc;
  logic         [POOL_IDX_W-1:0]                              dec_idx;
  logic         [POOL_IDX_W-1:0]                              enc_idx;
  logic         [ NUM_CORES-1:0]                              core_half_free;
  logic         [ NUM_CORES-1:0]                              core_slot_free;
  logic         [ NUM_CORES-1:0]                              free_half_idx;
  logic         [ NUM_CORES-1:0]                              free_slot_idx;
  logic         [ NUM_CORES-1:0]                              core_usable;
  logic                                                       alloc_ok;
  logic                                                       best_core;
  logic                                                       partial_lock;
  logic                                                       enc_avail;
  binding_t                                                   dec_binding;
  logic                                                       dec_seg;

  // admission
  pool_vec_t                                                  adm_ready;
  pool_vec_t                                                  cand_adm;
  pool_vec_t                                                  grant_adm;
  logic                                                       adm_pick;
  logic         [POOL_IDX_W-1:0]                              adm_pick_idx;
  logic         [POOL_IDX_W-1:0]                              adm_idx_q;
  logic                                                       adm_busy;
  logic                                                       pick_two;
  logic         [           1:0][    UNIT_W-1:0]              pick_unit;
  logic         [           1:0][  CYCLES_W-1:0]              pick_cycles;
  logic                                                       commit_valid;
  logic                                                       commit_late;
  logic         [           1:0][   CYCLE_W-1:0]              commit_start;
  logic         [           1:0][   CYCLE_W-1:0]              commit_finish;
  logic         [ NUM_UNITS-1:0]                              unit_done;
  logic         [ NUM_UNITS-1:0]                              unit_free_valid;
  logic         [ NUM_UNITS-1:0][   CYCLE_W-1:0]              unit_free_time;
  logic                                                       commit_enc;
  logic                                                       commit_two;
  logic                                                       commit_admit;
  logic                                                       commit_reject;

  // rejection
  pool_vec_t                                                  rej_onehot;
  logic                                                       rej_pop;
  logic         [POOL_IDX_W-1:0]                              rej_idx;

  // result records
  logic         [ RES_PTR_W-1:0]                              res_room;
  logic         [           1:0]                              res_push;
  res_job_t     [           1:0]                              res_push_data;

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

  // tag readers
  logic         [  NUM_TAGS-1:0][           4:0]              readers_q;
  logic         [  NUM_TAGS-1:0][           4:0]              readers_d;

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
      .cycle_i        (cycle_count_i),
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
    end
  end

  // ==========================================================================
  // Tag, deadline and half checks
  // ==========================================================================

  always_comb begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      tag_state_t tag;
      logic       bound_all;
      logic       tag_wait;

      tag = tag_state_i[job_q[i].tag];
      is_enc[i] = is_encode(job_q[i].job_type);
      is_seg[i] = derived_q[i].params.segmented && !is_enc[i];
      gen_diff[i] = job_q[i].tag_gen - tag.gen;
      tag_wait = job_q[i].tag_en && !is_enc[i];

      // signed distance to the tag's generation
      tag_reject[i] = tag_wait && (tag.error || gen_diff[i][TAG_GEN_W-1] ||
                                   ((gen_diff[i] == '0) && tag.writing));
      tag_ready[i] = !tag_wait || ((gen_diff[i] == '0) && tag.armed && !tag.writing && !tag.error);

      expired[i] = !cycle_after(derived_q[i].limit, cycle_count_i);

      half_error[i] = 1'b0;
      recovered[i] = 1'b1;
      for (int s = 0; s < NUM_SEGS; s++) begin
        half_state_e state;
        state = half_state[{bind_q[i][s].core, bind_q[i][s].half}];
        if (bound_q[i][s] && (state == HALF_ERROR)) half_error[i] = 1'b1;
        if ((s == 0 || is_seg[i]) && !(bound_q[i][s] && (state == HALF_FULL || state == HALF_ERROR))) begin
          recovered[i] = 1'b0;
        end
      end

      // A bound job is a reader until its halves are loaded, so its tag
      // cannot move on under it and is no longer checked.
      bound_all        = (state_q[i] == ENT_BOUND);
      reject_now[i]    = 1'b0;
      reject_status[i] = ST_DEADLINE;
      if ((state_q[i] == ENT_WAIT) || bound_all) begin
        if (half_error[i]) begin
          reject_now[i]    = 1'b1;
          reject_status[i] = ST_LLR_FETCH;
        end else if (!bound_all && tag_reject[i]) begin
          reject_now[i]    = 1'b1;
          reject_status[i] = ST_LLR_TAG;
        end else if (expired[i]) begin
          reject_now[i]    = 1'b1;
          reject_status[i] = ST_DEADLINE;
        end
      end
    end
  end

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  // core resources
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_half_free[c] = 1'b0;
      free_half_idx[c]  = 1'b0;
      core_slot_free[c] = 1'b0;
      free_slot_idx[c]  = 1'b0;
      for (int k = HALVES - 1; k >= 0; k--) begin
        if (half_state[c*HALVES+k] == HALF_FREE) begin
          core_half_free[c] = 1'b1;
          free_half_idx[c]  = 1'(k);
        end
      end
      for (int k = JOB_SLOTS - 1; k >= 0; k--) begin
        if (slot_state[c*JOB_SLOTS+k] == SLOT_FREE) begin
          core_slot_free[c] = 1'b1;
          free_slot_idx[c]  = 1'(k);
        end
      end
      core_usable[c] = core_half_free[c] && core_slot_free[c];
    end
  end

  // The core whose last admitted job finishes first takes a new half. A core
  // with nothing admitted counts as free now, and core 0 wins a tie.
  always_comb begin
    logic core1_first;
    core1_first = unit_free_valid[0] &&
        (!unit_free_valid[1] || cycle_after(unit_free_time[0], unit_free_time[1]));
    alloc_ok = |core_usable;
    if (core_usable[0] && core_usable[1]) best_core = core1_first;
    else best_core = core_usable[1];
  end

  // Only one segmented job may hold its first segment without the second.
  // Two such jobs could otherwise hold every half between them and wait on
  // each other until their deadlines.
  always_comb begin
    partial_lock = 1'b0;
    for (int i = 0; i < POOL_SIZE; i++) begin
      if ((state_q[i] != ENT_FREE) && is_seg[i] && bound_q[i][0] && !bound_q[i][1])
        partial_lock = 1'b1;
    end
  end

  // recovery key match against every live half

  // A loading half whose sharers have all been rejected is not joined. Its
  // tag may already be taking a new segment, so its data can be stale.
  always_comb begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      logic [NUM_HALF-1:0] first;
      entry_key[i] = make_key(job_q[i], derived_q[i], is_seg[i] && bound_q[i][0]);
      for (int h = 0; h < NUM_HALF; h++) begin
        entry_match[i][h] = ((half_state[h] == HALF_LOADING) || (half_state[h] == HALF_FULL)) &&
                            (half_sharers[h] != '0) && (half_key[h] == entry_key[i]);
      end
      first          = entry_match[i] & (~entry_match[i] + NUM_HALF'(1));
      entry_match[i] = first;
      any_match[i]   = |first;
      join_ok[i]     = 1'b0;
      for (int h = 0; h < NUM_HALF; h++) begin
        if (first[h] && core_slot_free[h/HALVES]) join_ok[i] = 1'b1;
      end

      cand_dec[i] = (state_q[i] == ENT_WAIT) && !is_enc[i] && tag_ready[i] && !tag_reject[i] &&
                    (any_match[i] ? join_ok[i] : alloc_ok) &&
                    !(is_seg[i] && !bound_q[i][0] && partial_lock);
      cand_enc[i] = (state_q[i] == ENT_WAIT) && is_enc[i] && enc_avail;
    end
  end

  assign enc_avail = !enc_owner_q && !enc_job_valid_o && !enc_drop_pending_q && (enc_queue_count == '0) &&
                     enc_idle_i && (slot_state[ENC_SLOT] == SLOT_FREE);

  assign grant_dec = pick_first(cand_dec, precedes);
  assign grant_enc = pick_first(cand_enc, precedes);
  assign dec_idx = onehot_index(grant_dec);
  assign enc_idx = onehot_index(grant_enc);

  // binding of the granted decode segment
  always_comb begin
    logic [NUM_HALF-1:0] match;
    match          = entry_match[dec_idx];
    dec_seg        = is_seg[dec_idx] && bound_q[dec_idx][0];
    half_alloc     = 1'b0;
    half_alloc_key = entry_key[dec_idx];
    half_join      = '0;
    dec_binding    = '0;
    if (grant_dec != '0) begin
      if (any_match[dec_idx]) begin
        half_join = match;
        for (int h = 0; h < NUM_HALF; h++) begin
          if (match[h]) begin
            dec_binding.core = 1'(h / HALVES);
            dec_binding.half = 1'(h % HALVES);
          end
        end
      end else begin
        half_alloc       = 1'b1;
        dec_binding.core = best_core;
        dec_binding.half = free_half_idx[best_core];
      end
      dec_binding.slot = free_slot_idx[dec_binding.core];
    end
    half_alloc_idx = {dec_binding.core, dec_binding.half};
  end

  always_comb begin
    slot_alloc = '0;
    slot_owner = '0;
    if (grant_dec != '0) begin
      slot_alloc[SLOT_W'({dec_binding.core, dec_binding.slot})] = 1'b1;
      slot_owner[SLOT_W'({dec_binding.core, dec_binding.slot})] = dec_idx;
    end
    if (grant_enc != '0) begin
      slot_alloc[ENC_SLOT] = 1'b1;
      slot_owner[ENC_SLOT] = enc_idx;
    end
  end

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

  always_comb begin
    con_payload          = '0;
    con_payload.job_type = job_q[con_owner].job_type;
    con_payload.params   = derived_q[con_owner].params;
    con_payload.sc_rate0 = ctrl_i.sc_rate0;
    con_payload.sc_rate1 = ctrl_i.sc_rate1;
    con_payload.sc_rep   = ctrl_i.sc_rep;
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
      .state_o             (slot_state),
      .cycles_o            (slot_cycles),
      .req_owner_o         (con_owner),
      .req_slot_o          (),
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

  always_comb begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      logic ready;
      ready = (state_q[i] == ENT_BOUND) && !reject_now[i];
      if (is_enc[i]) begin
        ready = ready && enc_owner_q && (enc_owner_idx_q == POOL_IDX_W'(i)) && enc_sent_q &&
                enc_loaded_q && (slot_state[ENC_SLOT] == SLOT_BUILT) && res_enc_free_i;
      end else begin
        for (int s = 0; s < NUM_SEGS; s++) begin
          if (s == 0 || is_seg[i]) begin
            ready = ready && (half_state[{bind_q[i][s].core, bind_q[i][s].half}] == HALF_FULL) &&
                    (slot_state[SLOT_W'({bind_q[i][s].core, bind_q[i][s].slot})] == SLOT_BUILT) &&
                    res_ctx_free_i[{bind_q[i][s].core, bind_q[i][s].slot}];
          end
        end
      end
      adm_ready[i] = ready;
    end
  end

  assign cand_adm = (ctrl_i.enable && !adm_busy && (res_room >= RES_PTR_W'(2))) ? adm_ready : '0;
  assign grant_adm = pick_first(cand_adm, precedes);
  assign adm_pick = (grant_adm != '0);
  assign adm_pick_idx = onehot_index(grant_adm);

  always_comb begin
    pick_two = is_seg[adm_pick_idx];
    for (int s = 0; s < NUM_SEGS; s++) begin
      if (is_enc[adm_pick_idx]) begin
        pick_unit[s]   = UNIT_W'(NUM_CORES);
        pick_cycles[s] = derived_q[adm_pick_idx].cost;
      end else begin
        pick_unit[s] = UNIT_W'(bind_q[adm_pick_idx][s].core);
        pick_cycles[s] = slot_cycles[SLOT_W'({
          bind_q[adm_pick_idx][s].core, bind_q[adm_pick_idx][s].slot
        })];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adm_pick) adm_idx_q <= adm_pick_idx;
  end

  assign unit_done = {enc_done_i, core_done_i};

  gw_sched_predict #(
      .NUM_UNITS(NUM_UNITS)
  ) u_predict (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cycle_i        (cycle_count_i),
      .pick_valid_i   (adm_pick),
      .pick_two_i     (pick_two),
      .pick_unit_i    (pick_unit),
      .pick_cycles_i  (pick_cycles),
      .pick_deadline_i(job_q[adm_pick_idx].deadline),
      .busy_o         (adm_busy),
      .commit_valid_o (commit_valid),
      .commit_late_o  (commit_late),
      .commit_start_o (commit_start),
      .commit_finish_o(commit_finish),
      .done_i         (unit_done),
      .free_valid_o   (unit_free_valid),
      .free_time_o    (unit_free_time)
  );

  assign commit_enc    = is_enc[adm_idx_q];
  assign commit_two    = is_seg[adm_idx_q];
  assign commit_admit  = commit_valid && !commit_late;
  assign commit_reject = commit_valid && commit_late;

  // ==========================================================================
  // Rejection
  // ==========================================================================

  // Two record slots stay free for the admission in flight, and no rejection
  // leaves in the cycle of a commit, so at most two records enter per cycle.
  always_comb begin
    pool_vec_t rejecting;
    for (int i = 0; i < POOL_SIZE; i++) rejecting[i] = (state_q[i] == ENT_REJECT);
    rej_onehot = lowest_set(rejecting);
  end

  assign rej_pop = (rej_onehot != '0) && !commit_valid && (res_room >= RES_PTR_W'(3));
  assign rej_idx = onehot_index(rej_onehot);

  // resources given back by a rejection or a late admission
  always_comb begin
    logic [POOL_IDX_W-1:0] idx;
    logic                  give_back;
    idx          = rej_pop ? rej_idx : adm_idx_q;
    give_back    = rej_pop || commit_reject;
    half_leave   = '0;
    slot_release = '0;
    slot_admit   = '0;
    enc_release  = 1'b0;
    if (give_back) begin
      if (is_enc[idx]) begin
        enc_release = bound_q[idx][0];
        if (slot_state[ENC_SLOT] inside {SLOT_ALLOC, SLOT_BUILDING, SLOT_BUILT} && bound_q[idx][0]) begin
          slot_release[ENC_SLOT] = 1'b1;
        end
      end else begin
        for (int s = 0; s < NUM_SEGS; s++) begin
          if (bound_q[idx][s]) begin
            half_leave[{bind_q[idx][s].core, bind_q[idx][s].half}] = 2'd1;
            slot_release[SLOT_W'({bind_q[idx][s].core, bind_q[idx][s].slot})] = 1'b1;
          end
        end
      end
    end
    if (commit_admit) begin
      if (commit_enc) begin
        slot_admit[ENC_SLOT] = 1'b1;
      end else begin
        for (int s = 0; s < NUM_SEGS; s++) begin
          if (s == 0 || commit_two)
            slot_admit[SLOT_W'({bind_q[adm_idx_q][s].core, bind_q[adm_idx_q][s].slot})] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HALF; h++) begin
      half_leave_core[h] = core_done_i[h/HALVES] && (queue_done_data[h/HALVES][0] == 1'(h % HALVES));
    end
  end

  always_comb begin
    pool_release = '0;
    if (rej_pop) pool_release[rej_idx] = 1'b1;
    if (commit_valid) pool_release[adm_idx_q] = 1'b1;
  end

  // ==========================================================================
  // Result records
  // ==========================================================================

  function automatic res_job_t record_of(input job_t job, input derived_t derived);
    res_job_t record;
    record             = '0;
    record.job_type    = job.job_type;
    record.job_id      = job.job_id;
    record.ring        = job.ring;
    record.desc_index  = job.index;
    record.result_addr = job.result_addr;
    record.a_len       = job.a_len;
    record.filler      = derived.params.filler;
    record.segmented   = derived.params.segmented && !is_encode(job.job_type);
    return record;
  endfunction

  always_comb begin
    binding_t binding;
    binding       = '0;
    res_push      = '0;
    res_push_data = '0;
    if (commit_valid) begin
      res_push_data[0] = record_of(job_q[adm_idx_q], derived_q[adm_idx_q]);
      res_push_data[1] = res_push_data[0];
      if (commit_late) begin
        res_push                = 2'b01;
        res_push_data[0].kind   = RES_REJECT;
        res_push_data[0].status = ST_DEADLINE;
      end else if (commit_enc) begin
        res_push                          = 2'b01;
        res_push_data[0].kind             = RES_ADMIT_ENC;
        res_push_data[0].status           = ST_OK;
        res_push_data[0].cycles           = derived_q[adm_idx_q].cost;
        res_push_data[0].predicted_finish = commit_finish[0];
      end else begin
        res_push = commit_two ? 2'b11 : 2'b01;
        for (int s = 0; s < NUM_SEGS; s++) begin
          binding                           = bind_q[adm_idx_q][s];
          res_push_data[s].kind             = RES_ADMIT_CORE;
          res_push_data[s].status           = ST_OK;
          res_push_data[s].core             = binding.core;
          res_push_data[s].slot             = binding.slot;
          res_push_data[s].seg2             = (s == 1);
          res_push_data[s].cycles           = slot_cycles[SLOT_W'({binding.core, binding.slot})];
          res_push_data[s].predicted_finish = commit_finish[s];
        end
      end
    end else if (rej_pop) begin
      res_push                = 2'b01;
      res_push_data[0]        = record_of(job_q[rej_idx], derived_q[rej_idx]);
      res_push_data[0].kind   = RES_REJECT;
      res_push_data[0].status = status_q[rej_idx];
      if (status_q[rej_idx] == ST_INVALID) begin
        res_push_data[0].segmented = 1'b0;
        res_push_data[0].filler    = 1'b0;
      end
    end
  end

  gw_sched_records u_records (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (res_push),
      .push_data_i    (res_push_data),
      .room_o         (res_room),
      .res_job_valid_o(res_job_valid_o),
      .res_job_ready_i(res_job_ready_i),
      .res_job_o      (res_job_o)
  );

  // ==========================================================================
  // Core and encoder queues
  // ==========================================================================

  always_comb begin
    binding_t  binding;
    core_job_t job;
    logic      lane;
    binding          = '0;
    job              = '0;
    lane             = 1'b0;
    queue_push       = '0;
    queue_push_start = '0;
    queue_push_data  = '0;
    if (commit_admit && !commit_enc) begin
      for (int s = 0; s < NUM_SEGS; s++) begin
        if (s == 0 || commit_two) begin
          binding                              = bind_q[adm_idx_q][s];
          job.slot                             = binding.slot;
          job.half                             = binding.half;
          job.list_size                        = job_q[adm_idx_q].list_size;
          job.rnti_count                       = job_q[adm_idx_q].rnti_count;
          job.rnti                             = job_q[adm_idx_q].rnti;
          lane                                 = (s == 1) && queue_push[binding.core][0];
          queue_push[binding.core][lane]       = 1'b1;
          queue_push_start[binding.core][lane] = commit_start[s];
          queue_push_data[binding.core][lane]  = {job, binding.half};
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_queue
    gw_sched_core_queue #(
        .DEPTH (JOB_SLOTS),
        .TIME_W(CYCLE_W),
        .DATA_W(QUEUE_W)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cycle_i     (cycle_count_i),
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

  assign enc_queue_push = {1'b0, commit_admit && commit_enc};

  gw_sched_core_queue #(
      .DEPTH (2),
      .TIME_W(CYCLE_W),
      .DATA_W(1)
  ) u_enc_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cycle_i     (cycle_count_i),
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
  // Entry state
  // ==========================================================================

  always_comb begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      state_d[i] = state_q[i];
      case (state_q[i])
        ENT_FREE: begin
          if (accept && (alloc_idx == POOL_IDX_W'(i))) state_d[i] = ENT_NEW;
        end
        ENT_NEW: begin
          if (write && (write_idx == POOL_IDX_W'(i))) state_d[i] = write_ok ? ENT_WAIT : ENT_REJECT;
        end
        ENT_WAIT: begin
          if (reject_now[i]) state_d[i] = ENT_REJECT;
          else if (grant_enc[i] || (grant_dec[i] && (!is_seg[i] || bound_q[i][0])))
            state_d[i] = ENT_BOUND;
        end
        ENT_BOUND: begin
          if (grant_adm[i]) state_d[i] = ENT_ADMIT;
          else if (reject_now[i]) state_d[i] = ENT_REJECT;
        end
        ENT_ADMIT: begin
          if (commit_valid && (adm_idx_q == POOL_IDX_W'(i))) state_d[i] = ENT_FREE;
        end
        ENT_REJECT: begin
          if (rej_pop && (rej_idx == POOL_IDX_W'(i))) state_d[i] = ENT_FREE;
        end
        default: state_d[i] = ENT_FREE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < POOL_SIZE; i++) begin
        state_q[i]  <= ENT_FREE;
        bound_q[i]  <= '0;
        status_q[i] <= ST_OK;
      end
    end else begin
      for (int i = 0; i < POOL_SIZE; i++) begin
        state_q[i] <= state_d[i];

        if (accept && (alloc_idx == POOL_IDX_W'(i))) bound_q[i] <= '0;
        if (grant_dec[i]) bound_q[i][dec_seg] <= 1'b1;
        if (grant_enc[i]) bound_q[i][0] <= 1'b1;

        if (state_q[i] == ENT_NEW && write && (write_idx == POOL_IDX_W'(i))) begin
          status_q[i] <= ST_INVALID;
        end else if (state_q[i] inside {ENT_WAIT, ENT_BOUND} && reject_now[i] && !grant_adm[i]) begin
          status_q[i] <= reject_status[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (accept && (alloc_idx == POOL_IDX_W'(i))) job_q[i] <= accept_job;
      if (write && (write_idx == POOL_IDX_W'(i))) derived_q[i] <= write_derived;
      if (grant_dec[i]) bind_q[i][dec_seg] <= dec_binding;
    end
  end

  // ==========================================================================
  // Tag readers
  // ==========================================================================

  // Counting the descriptor in its cycle of entry makes the register show
  // it by the time the entry can be selected.
  always_comb begin
    readers_d = '0;
    for (int i = 0; i < POOL_SIZE; i++) begin
      if ((state_q[i] inside {ENT_NEW, ENT_WAIT, ENT_BOUND}) && job_q[i].tag_en && !is_enc[i] &&
          (gen_diff[i] == '0) && !recovered[i]) begin
        readers_d[job_q[i].tag] = readers_d[job_q[i].tag] + 5'd1;
      end
    end
    if (accept && desc_i.desc.tag_en && !is_encode(
            desc_i.desc.job_type
        ) && (desc_i.desc.tag_gen == tag_state_i[desc_i.desc.tag].gen)) begin
      readers_d[desc_i.desc.tag] = readers_d[desc_i.desc.tag] + 5'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readers_q <= '0;
    end else begin
      readers_q <= readers_d;
    end
  end

  assign tag_readers_o = readers_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `GW_ASSERT_ONEHOT0(sched_grant_dec, grant_dec, clk_i, rst_ni)
  `GW_ASSERT_ONEHOT0(sched_grant_enc, grant_enc, clk_i, rst_ni)
  `GW_ASSERT_ONEHOT0(sched_grant_adm, grant_adm, clk_i, rst_ni)
  `GW_ASSERT(sched_commit_admit_state, commit_valid |-> (state_q[adm_idx_q] == ENT_ADMIT), clk_i,
             rst_ni)
  `GW_ASSERT(sched_reject_state, rej_pop |-> (state_q[rej_idx] == ENT_REJECT), clk_i, rst_ni)
  `GW_ASSERT(sched_release_once, (rej_pop && commit_valid) |-> (rej_idx != adm_idx_q), clk_i,
             rst_ni)
  `GW_ASSERT(sched_no_late_start, commit_admit |-> !cycle_after(commit_finish[commit_two],
                                                                job_q[adm_idx_q].deadline), clk_i,
             rst_ni)
  `GW_ASSERT(sched_accept_free, accept |-> (state_q[alloc_idx] == ENT_FREE), clk_i, rst_ni)
  `GW_ASSERT_KNOWN(sched_core_start_known, core_start_o, clk_i, rst_ni)
  `GW_ASSERT_KNOWN(sched_res_valid_known, res_job_valid_o, clk_i, rst_ni)

  for (genvar i = 0; i < POOL_SIZE; i++) begin : g_entry_assert
    `GW_ASSERT(sched_entry_pool, (state_q[i] != ENT_FREE) == pool_valid[i], clk_i, rst_ni)
  end

endmodule
