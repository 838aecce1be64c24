// ============================================================================
// gw_sched_retire.sv : rejection, resource return and result records
// ============================================================================

module gw_sched_retire
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES   = gw_cfg_pkg::NUM_CORES,
    parameter  int unsigned REJ_CREDITS = 4,
    localparam int unsigned NUM_HALF    = NUM_CORES * HALVES,
    localparam int unsigned NUM_SLOT    = NUM_CORES * JOB_SLOTS + 1,
    localparam int unsigned RES_PTR_W   = $clog2(RES_DEPTH) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // pool entries
    input entry_state_e [POOL_SIZE-1:0]               state_i,
    input job_t         [POOL_SIZE-1:0]               job_i,
    input derived_t     [POOL_SIZE-1:0]               derived_i,
    input logic         [POOL_SIZE-1:0][NUM_SEGS-1:0] bound_i,
    input binding_t     [POOL_SIZE-1:0][NUM_SEGS-1:0] bind_i,
    input status_e      [POOL_SIZE-1:0]               status_i,
    input logic         [POOL_SIZE-1:0]               is_enc_i,

    // admission decision
    input logic                               commit_valid_i,
    input logic                               commit_late_i,
    input logic                               commit_fixed_i,
    input logic                               commit_admit_i,
    input logic                               commit_reject_i,
    input logic                               commit_enc_i,
    input logic                               commit_two_i,
    input logic [POOL_IDX_W-1:0]              adm_idx_i,
    input logic [           1:0][CYCLE_W-1:0] commit_finish_i,

    // slots
    input slot_state_e [NUM_SLOT-1:0]               slot_state_i,
    input logic        [NUM_SLOT-1:0][CYCLES_W-1:0] slot_cycles_i,

    // rejection and resources given back
    output logic                       rej_pop_o,
    output logic [POOL_IDX_W-1:0]      rej_idx_o,
    output logic [  NUM_HALF-1:0][1:0] half_leave_o,
    output logic [  NUM_SLOT-1:0]      slot_release_o,
    output logic [  NUM_SLOT-1:0]      slot_admit_o,
    output logic                       enc_release_o,
    output logic [ POOL_SIZE-1:0]      pool_release_o,

    // result writer
    output logic     [RES_PTR_W-1:0] res_room_o,
    output logic                     rej_room_o,
    input  logic                     rej_free_i,
    output logic                     res_job_valid_o,
    input  logic                     res_job_ready_i,
    output res_job_t                 res_job_o
);

  `include "gw_assert.svh"

  localparam int unsigned ENC_SLOT = NUM_CORES * JOB_SLOTS;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOT);
  localparam int unsigned HALF_W = $clog2(NUM_HALF);
  localparam int unsigned CREDIT_W = $clog2(REJ_CREDITS + 1);

  typedef logic [POOL_SIZE-1:0] pool_vec_t;

  pool_vec_t                  rej_onehot;
  logic                       rej_pop;
  logic      [POOL_IDX_W-1:0] rej_idx;
  logic      [ RES_PTR_W-1:0] res_room;
  logic      [           1:0] res_push;
  res_job_t  [           1:0] res_push_data;
  logic      [  CREDIT_W-1:0] credit_q;
  logic                       credit_take;

  // ==========================================================================
  // Rejection
  // ==========================================================================

  // Two record slots and one reject credit stay free for the admission in
  // flight, and no rejection leaves in the cycle of a commit, so at most two
  // records enter per cycle.
  always_comb begin
    pool_vec_t rejecting;
    for (int i = 0; i < POOL_SIZE; i++) rejecting[i] = (state_i[i] == ENT_REJECT);
    rej_onehot = lowest_set(rejecting);
  end

  assign rej_pop = (rej_onehot != '0) && !commit_valid_i && (res_room >= RES_PTR_W'(3)) &&
                   (credit_q >= CREDIT_W'(2));
  assign rej_idx = onehot_index(rej_onehot);

  // resources given back by a rejection or a late admission
  always_comb begin
    logic [POOL_IDX_W-1:0] idx;
    logic                  give_back;
    idx            = rej_pop ? rej_idx : adm_idx_i;
    give_back      = rej_pop || commit_reject_i;
    half_leave_o   = '0;
    slot_release_o = '0;
    slot_admit_o   = '0;
    enc_release_o  = 1'b0;
    if (give_back) begin
      if (is_enc_i[idx]) begin
        enc_release_o = bound_i[idx][0];
        if (slot_state_i[ENC_SLOT] inside {SLOT_ALLOC, SLOT_BUILDING, SLOT_BUILT} && bound_i[idx][0]) begin
          slot_release_o[ENC_SLOT] = 1'b1;
        end
      end else begin
        for (int s = 0; s < NUM_SEGS; s++) begin
          if (bound_i[idx][s]) begin
            half_leave_o[HALF_W'({bind_i[idx][s].core, bind_i[idx][s].half})]   = 2'd1;
            slot_release_o[SLOT_W'({bind_i[idx][s].core, bind_i[idx][s].slot})] = 1'b1;
          end
        end
      end
    end
    if (commit_admit_i) begin
      if (commit_enc_i) begin
        slot_admit_o[ENC_SLOT] = 1'b1;
      end else begin
        for (int s = 0; s < NUM_SEGS; s++) begin
          if (s == 0 || commit_two_i)
            slot_admit_o[SLOT_W'({bind_i[adm_idx_i][s].core, bind_i[adm_idx_i][s].slot})] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    pool_release_o = '0;
    if (rej_pop) pool_release_o[rej_idx] = 1'b1;
    if (commit_valid_i) pool_release_o[adm_idx_i] = 1'b1;
  end

  assign rej_pop_o = rej_pop;
  assign rej_idx_o = rej_idx;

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
    record.attempts    = ATTEMPT_W'(1);
    return record;
  endfunction

  // A job that falls back to the fixed list size reports one attempt.
  always_comb begin
    binding_t                 binding;
    logic     [   LIST_W-1:0] first_list;
    logic     [ATTEMPT_W-1:0] attempts;
    binding       = '0;
    first_list    = commit_fixed_i ? '0 : LIST_W'(job_i[adm_idx_i].first_list);
    attempts      = commit_fixed_i ? ATTEMPT_W'(1) : derived_i[adm_idx_i].attempts;
    res_push      = '0;
    res_push_data = '0;
    if (commit_valid_i) begin
      res_push_data[0] = record_of(job_i[adm_idx_i], derived_i[adm_idx_i]);
      res_push_data[1] = res_push_data[0];
      if (commit_late_i) begin
        res_push                = 2'b01;
        res_push_data[0].kind   = RES_REJECT;
        res_push_data[0].status = ST_DEADLINE;
      end else if (commit_enc_i) begin
        res_push                          = 2'b01;
        res_push_data[0].kind             = RES_ADMIT_ENC;
        res_push_data[0].status           = ST_OK;
        res_push_data[0].cycles           = derived_i[adm_idx_i].cost;
        res_push_data[0].predicted_finish = commit_finish_i[0];
      end else begin
        res_push = commit_two_i ? 2'b11 : 2'b01;
        for (int s = 0; s < NUM_SEGS; s++) begin
          binding                           = bind_i[adm_idx_i][s];
          res_push_data[s].kind             = RES_ADMIT_CORE;
          res_push_data[s].status           = ST_OK;
          res_push_data[s].core             = binding.core;
          res_push_data[s].slot             = binding.slot;
          res_push_data[s].seg2             = (s == 1);
          res_push_data[s].cycles           = slot_cycles_i[SLOT_W'({binding.core, binding.slot})];
          res_push_data[s].first_list       = first_list;
          res_push_data[s].attempts         = attempts;
          res_push_data[s].predicted_finish = commit_finish_i[s];
        end
      end
    end else if (rej_pop) begin
      res_push                = 2'b01;
      res_push_data[0]        = record_of(job_i[rej_idx], derived_i[rej_idx]);
      res_push_data[0].kind   = RES_REJECT;
      res_push_data[0].status = status_i[rej_idx];
      if (status_i[rej_idx] == ST_INVALID) begin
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

  assign res_room_o  = res_room;

  // Reject credits
  // The result writer holds every reject it is sent in its own queue, which
  // keeps admission records from waiting behind a reject while the core
  // already runs their job.
  assign credit_take = rej_pop || (commit_valid_i && commit_late_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CREDIT_W'(REJ_CREDITS);
    end else begin
      credit_q <= credit_q - CREDIT_W'(credit_take) + CREDIT_W'(rej_free_i);
    end
  end

  assign rej_room_o = (credit_q != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `GW_ASSERT(sched_reject_state, rej_pop |-> (state_i[rej_idx] == ENT_REJECT), clk_i, rst_ni)
  `GW_ASSERT(sched_record_core_range, res_push[0] |-> (res_push_data[0].core < CORE_W'(NUM_CORES)),
             clk_i, rst_ni)
  `GW_ASSERT(sched_record_core2_range,
             res_push[1] |-> (res_push_data[1].core < CORE_W'(NUM_CORES)), clk_i, rst_ni)
  `GW_ASSERT(sched_release_once, (rej_pop && commit_valid_i) |-> (rej_idx != adm_idx_i), clk_i,
             rst_ni)
  `GW_ASSERT_KNOWN(sched_res_valid_known, res_job_valid_o, clk_i, rst_ni)
  `GW_ASSERT(sched_credit_held, credit_take |-> (credit_q != '0), clk_i, rst_ni)
  `GW_ASSERT(sched_credit_bound, rej_free_i |-> (credit_q < CREDIT_W'(REJ_CREDITS)), clk_i, rst_ni)
  `GW_ASSERT(sched_records_drain, res_job_valid_o |-> res_job_ready_i, clk_i, rst_ni)

endmodule
