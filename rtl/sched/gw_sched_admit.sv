// ============================================================================
// gw_sched_admit.sv : admission pick and prediction
// ============================================================================

module gw_sched_admit
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    localparam int unsigned NUM_HALF  = NUM_CORES * HALVES,
    localparam int unsigned NUM_SLOT  = NUM_CORES * JOB_SLOTS + 1,
    localparam int unsigned NUM_UNITS = NUM_CORES + 1,
    localparam int unsigned RES_PTR_W = $clog2(RES_DEPTH) + 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [CYCLE_W-1:0] cycle_i,
    input logic               enable_i,

    // pool entries
    input entry_state_e [POOL_SIZE-1:0]                state_i,
    input job_t         [POOL_SIZE-1:0]                job_i,
    input derived_t     [POOL_SIZE-1:0]                derived_i,
    input binding_t     [POOL_SIZE-1:0][ NUM_SEGS-1:0] bind_i,
    input logic         [POOL_SIZE-1:0]                is_enc_i,
    input logic         [POOL_SIZE-1:0]                is_seg_i,
    input logic         [POOL_SIZE-1:0]                reject_now_i,
    input logic         [POOL_SIZE-1:0][POOL_SIZE-1:0] precedes_i,

    // resources
    input half_state_e [           NUM_HALF-1:0]               half_state_i,
    input slot_state_e [           NUM_SLOT-1:0]               slot_state_i,
    input logic        [           NUM_SLOT-1:0][CYCLES_W-1:0] slot_cycles_i,
    input logic        [           NUM_SLOT-1:0][CYCLES_W-1:0] slot_worst_i,
    input logic        [NUM_CORES*JOB_SLOTS-1:0]               res_ctx_free_i,
    input logic                                                res_enc_free_i,
    input logic        [          RES_PTR_W-1:0]               res_room_i,
    input logic                                                rej_room_i,
    input logic                                                enc_owner_i,
    input logic        [         POOL_IDX_W-1:0]               enc_owner_idx_i,
    input logic                                                enc_sent_i,
    input logic                                                enc_loaded_i,

    // unit completions
    input logic [NUM_CORES-1:0] core_done_i,
    input logic                 enc_done_i,

    // decision
    output logic [ POOL_SIZE-1:0]              grant_adm_o,
    output logic [POOL_IDX_W-1:0]              adm_idx_o,
    output logic                               commit_valid_o,
    output logic                               commit_late_o,
    output logic                               commit_fixed_o,
    output logic                               commit_admit_o,
    output logic                               commit_reject_o,
    output logic                               commit_enc_o,
    output logic                               commit_two_o,
    output logic [           1:0][CYCLE_W-1:0] commit_start_o,
    output logic [           1:0][CYCLE_W-1:0] commit_finish_o,
    output logic [ NUM_UNITS-1:0]              unit_free_valid_o,
    output logic [ NUM_UNITS-1:0][CYCLE_W-1:0] unit_free_time_o
);

  `include "gw_assert.svh"

  localparam int unsigned ENC_SLOT = NUM_CORES * JOB_SLOTS;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOT);
  localparam int unsigned UNIT_W = $clog2(NUM_UNITS);
  localparam int unsigned HALF_W = $clog2(NUM_HALF);
  localparam int unsigned CTX_W = $clog2(NUM_CORES * JOB_SLOTS);

  typedef logic [POOL_SIZE-1:0] pool_vec_t;

  pool_vec_t                                adm_ready;
  pool_vec_t                                cand_adm;
  pool_vec_t                                grant_adm;
  logic                                     adm_pick;
  logic      [POOL_IDX_W-1:0]               adm_pick_idx;
  logic      [POOL_IDX_W-1:0]               adm_idx_q;
  logic                                     adm_busy;
  logic                                     pick_two;
  logic      [           1:0][  UNIT_W-1:0] pick_unit;
  logic      [           1:0][CYCLES_W-1:0] pick_cycles;
  logic      [           1:0][CYCLES_W-1:0] pick_single;
  logic                                     commit_valid;
  logic                                     commit_late;
  logic      [ NUM_UNITS-1:0]               unit_done;
  logic      [ NUM_UNITS-1:0]               unit_hold;

  always_comb begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      logic ready;
      ready = (state_i[i] == ENT_BOUND) && !reject_now_i[i];
      if (is_enc_i[i]) begin
        ready = ready && enc_owner_i && (enc_owner_idx_i == POOL_IDX_W'(i)) && enc_sent_i &&
                enc_loaded_i && (slot_state_i[ENC_SLOT] == SLOT_BUILT) && res_enc_free_i;
      end else begin
        for (int s = 0; s < NUM_SEGS; s++) begin
          if (s == 0 || is_seg_i[i]) begin
            ready = ready &&
                    (half_state_i[HALF_W'({bind_i[i][s].core, bind_i[i][s].half})] == HALF_FULL) &&
                    (slot_state_i[SLOT_W'({bind_i[i][s].core, bind_i[i][s].slot})] == SLOT_BUILT) &&
                    res_ctx_free_i[CTX_W'({bind_i[i][s].core, bind_i[i][s].slot})] &&
                    !unit_hold[UNIT_W'(bind_i[i][s].core)];
          end
        end
      end
      adm_ready[i] = ready;
    end
  end

  // A commit may turn out late, so a pick also holds a reject credit.
  assign cand_adm = (enable_i && !adm_busy && (res_room_i >= RES_PTR_W'(2)) && rej_room_i) ?
      adm_ready : '0;
  assign grant_adm = pick_first(cand_adm, precedes_i);
  assign adm_pick = (grant_adm != '0);
  assign adm_pick_idx = onehot_index(grant_adm);

  always_comb begin
    logic [SLOT_W-1:0] pick_slot;
    pick_slot = '0;
    pick_two  = is_seg_i[adm_pick_idx];
    for (int s = 0; s < NUM_SEGS; s++) begin
      if (is_enc_i[adm_pick_idx]) begin
        pick_unit[s]   = UNIT_W'(NUM_CORES);
        pick_cycles[s] = derived_i[adm_pick_idx].cost;
        pick_single[s] = derived_i[adm_pick_idx].cost;
      end else begin
        pick_unit[s]   = UNIT_W'(bind_i[adm_pick_idx][s].core);
        pick_slot      = SLOT_W'({bind_i[adm_pick_idx][s].core, bind_i[adm_pick_idx][s].slot});
        pick_cycles[s] = slot_worst_i[pick_slot];
        pick_single[s] = slot_cycles_i[pick_slot];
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
      .cycle_i        (cycle_i),
      .pick_valid_i   (adm_pick),
      .pick_two_i     (pick_two),
      .pick_unit_i    (pick_unit),
      .pick_cycles_i  (pick_cycles),
      .pick_single_i  (pick_single),
      .pick_deadline_i(job_i[adm_pick_idx].deadline),
      .busy_o         (adm_busy),
      .commit_valid_o (commit_valid),
      .commit_late_o  (commit_late),
      .commit_fixed_o (commit_fixed_o),
      .commit_start_o (commit_start_o),
      .commit_finish_o(commit_finish_o),
      .done_i         (unit_done),
      .free_valid_o   (unit_free_valid_o),
      .free_time_o    (unit_free_time_o),
      .hold_o         (unit_hold)
  );

  assign grant_adm_o     = grant_adm;
  assign adm_idx_o       = adm_idx_q;
  assign commit_valid_o  = commit_valid;
  assign commit_late_o   = commit_late;
  assign commit_enc_o    = is_enc_i[adm_idx_q];
  assign commit_two_o    = is_seg_i[adm_idx_q];
  assign commit_admit_o  = commit_valid && !commit_late;
  assign commit_reject_o = commit_valid && commit_late;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `GW_ASSERT_ONEHOT0(sched_grant_adm, grant_adm, clk_i, rst_ni)
  `GW_ASSERT(sched_pick_core_range,
             (adm_pick && !is_enc_i[adm_pick_idx]) |-> (pick_unit[0] < UNIT_W'(NUM_CORES)), clk_i,
             rst_ni)
  `GW_ASSERT(sched_pick_core2_range,
             (adm_pick && pick_two) |-> (pick_unit[1] < UNIT_W'(NUM_CORES)), clk_i, rst_ni)
  `GW_ASSERT(sched_commit_admit_state, commit_valid |-> (state_i[adm_idx_q] == ENT_ADMIT), clk_i,
             rst_ni)
  `GW_ASSERT(sched_no_late_start, commit_admit_o |-> !cycle_after(commit_finish_o[commit_two_o],
                                                                  job_i[adm_idx_q].deadline),
             clk_i, rst_ni)

endmodule
