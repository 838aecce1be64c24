// ============================================================================
// gw_sched_dispatch.sv : selection and binding of waiting jobs
// ============================================================================

module gw_sched_dispatch
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    localparam int unsigned NUM_HALF  = NUM_CORES * HALVES,
    localparam int unsigned HALF_W    = $clog2(NUM_HALF),
    localparam int unsigned NUM_SLOT  = NUM_CORES * JOB_SLOTS + 1,
    localparam int unsigned NUM_UNITS = NUM_CORES + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // pool entries
    input entry_state_e [POOL_SIZE-1:0]                state_i,
    input job_t         [POOL_SIZE-1:0]                job_i,
    input derived_t     [POOL_SIZE-1:0]                derived_i,
    input logic         [POOL_SIZE-1:0][ NUM_SEGS-1:0] bound_i,
    input logic         [POOL_SIZE-1:0]                is_enc_i,
    input logic         [POOL_SIZE-1:0]                is_seg_i,
    input logic         [POOL_SIZE-1:0]                tag_ready_i,
    input logic         [POOL_SIZE-1:0][POOL_SIZE-1:0] precedes_i,

    // resources
    input half_state_e [ NUM_HALF-1:0]               half_state_i,
    input rec_key_t    [ NUM_HALF-1:0]               half_key_i,
    input logic        [ NUM_HALF-1:0][SHARER_W-1:0] half_sharers_i,
    input slot_state_e [ NUM_SLOT-1:0]               slot_state_i,
    input logic        [NUM_UNITS-1:0]               unit_free_valid_i,
    input logic        [NUM_UNITS-1:0][ CYCLE_W-1:0] unit_free_time_i,

    // encoder
    input logic       enc_owner_i,
    input logic       enc_offer_i,
    input logic       enc_drop_pending_i,
    input logic [1:0] enc_queue_count_i,
    input logic       enc_idle_i,

    // grants
    output logic     [ POOL_SIZE-1:0] grant_dec_o,
    output logic     [ POOL_SIZE-1:0] grant_enc_o,
    output logic     [POOL_IDX_W-1:0] dec_idx_o,
    output logic     [POOL_IDX_W-1:0] enc_idx_o,
    output logic                      dec_seg_o,
    output binding_t                  dec_binding_o,

    // half and slot requests
    output logic                                    half_alloc_o,
    output logic     [  HALF_W-1:0]                 half_alloc_idx_o,
    output rec_key_t                                half_alloc_key_o,
    output logic     [NUM_HALF-1:0]                 half_join_o,
    output logic     [NUM_SLOT-1:0]                 slot_alloc_o,
    output logic     [NUM_SLOT-1:0][POOL_IDX_W-1:0] slot_owner_o
);

  `include "gw_assert.svh"

  localparam int unsigned ENC_SLOT = NUM_CORES * JOB_SLOTS;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOT);
  localparam int unsigned CORE_IDX_W = $clog2(NUM_CORES);

  typedef logic [POOL_SIZE-1:0] pool_vec_t;

  rec_key_t  [ POOL_SIZE-1:0]                entry_key;
  logic      [ POOL_SIZE-1:0][ NUM_HALF-1:0] entry_match;
  pool_vec_t                                 any_match;
  pool_vec_t                                 join_ok;
  pool_vec_t                                 cand_dec;
  pool_vec_t                                 cand_enc;
  pool_vec_t                                 grant_dec;
  pool_vec_t                                 grant_enc;
  logic      [POOL_IDX_W-1:0]                dec_idx;
  logic      [POOL_IDX_W-1:0]                enc_idx;
  logic      [ NUM_CORES-1:0]                core_half_free;
  logic      [ NUM_CORES-1:0]                core_slot_free;
  logic      [ NUM_CORES-1:0]                free_half_idx;
  logic      [ NUM_CORES-1:0]                free_slot_idx;
  logic      [ NUM_CORES-1:0]                core_usable;
  logic      [ NUM_CORES-1:0]                core_waiting;
  logic      [ NUM_CORES-1:0]                core_free_now;
  logic      [ NUM_CORES-1:0][NUM_CORES-1:0] core_before;
  logic      [ NUM_CORES-1:0]                best_onehot;
  logic                                      alloc_ok;
  logic      [    CORE_W-1:0]                best_core;
  logic                                      partial_lock;
  logic                                      enc_avail;
  binding_t                                  dec_binding;

  // core resources
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_half_free[c] = 1'b0;
      free_half_idx[c]  = 1'b0;
      core_slot_free[c] = 1'b0;
      free_slot_idx[c]  = 1'b0;
      for (int k = HALVES - 1; k >= 0; k--) begin
        if (half_state_i[c*HALVES+k] == HALF_FREE) begin
          core_half_free[c] = 1'b1;
          free_half_idx[c]  = 1'(k);
        end
      end
      for (int k = JOB_SLOTS - 1; k >= 0; k--) begin
        if (slot_state_i[c*JOB_SLOTS+k] == SLOT_FREE) begin
          core_slot_free[c] = 1'b1;
          free_slot_idx[c]  = 1'(k);
        end
      end
      core_usable[c] = core_half_free[c] && core_slot_free[c];
    end
  end

  // A bound job waiting for admission holds a slot in one of these states.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_waiting[c] = 1'b0;
      for (int k = 0; k < JOB_SLOTS; k++) begin
        if (slot_state_i[c*JOB_SLOTS+k] inside {SLOT_ALLOC, SLOT_BUILDING, SLOT_BUILT}) begin
          core_waiting[c] = 1'b1;
        end
      end
      core_free_now[c] = !unit_free_valid_i[c] && !core_waiting[c];
    end
  end

  // Placement order
  // Free now first, then no bound job waiting by free time, then waiting.
  // A free time counts only while its job is unfinished, so a stale one
  // from an idle core is never compared.
  always_comb begin
    for (int i = 0; i < NUM_CORES; i++) begin
      core_before[i][i] = 1'b0;
      for (int j = i + 1; j < NUM_CORES; j++) begin
        logic lower_first;
        if (core_free_now[i] != core_free_now[j]) begin
          lower_first = core_free_now[i];
        end else if (core_waiting[i] != core_waiting[j]) begin
          lower_first = core_waiting[j];
        end else if (core_free_now[i] || core_waiting[i]) begin
          lower_first = 1'b1;
        end else begin
          lower_first = !cycle_after(unit_free_time_i[i], unit_free_time_i[j]);
        end
        core_before[i][j] = lower_first;
        core_before[j][i] = !lower_first;
      end
    end
  end

  always_comb begin
    best_core = '0;
    for (int i = 0; i < NUM_CORES; i++) begin
      best_onehot[i] = core_usable[i];
      for (int j = 0; j < NUM_CORES; j++) begin
        if ((j != i) && core_usable[j] && !core_before[i][j]) best_onehot[i] = 1'b0;
      end
      if (best_onehot[i]) best_core = best_core | CORE_W'(i);
    end
    alloc_ok = |core_usable;
  end

  // Only one segmented job may hold its first segment without the second.
  // Two such jobs could otherwise hold every half between them and wait on
  // each other until their deadlines.
  always_comb begin
    partial_lock = 1'b0;
    for (int i = 0; i < POOL_SIZE; i++) begin
      if ((state_i[i] != ENT_FREE) && is_seg_i[i] && bound_i[i][0] && !bound_i[i][1])
        partial_lock = 1'b1;
    end
  end

  // recovery key match against every live half

  // A loading half whose sharers have all been rejected is not joined. Its
  // tag may already be taking a new segment, so its data can be stale.
  always_comb begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      logic [NUM_HALF-1:0] first;
      entry_key[i] = make_key(job_i[i], derived_i[i], is_seg_i[i] && bound_i[i][0]);
      for (int h = 0; h < NUM_HALF; h++) begin
        entry_match[i][h] = ((half_state_i[h] == HALF_LOADING) || (half_state_i[h] == HALF_FULL)) &&
                            (half_sharers_i[h] != '0) && (half_key_i[h] == entry_key[i]);
      end
      first          = entry_match[i] & (~entry_match[i] + NUM_HALF'(1));
      entry_match[i] = first;
      any_match[i]   = |first;
      join_ok[i]     = 1'b0;
      for (int h = 0; h < NUM_HALF; h++) begin
        if (first[h] && core_slot_free[h/HALVES]) join_ok[i] = 1'b1;
      end

      // A ready tag is never a rejecting one, so the reject check is left out.
      cand_dec[i] = (state_i[i] == ENT_WAIT) && !is_enc_i[i] && tag_ready_i[i] &&
                    (any_match[i] ? join_ok[i] : alloc_ok) &&
                    !(is_seg_i[i] && !bound_i[i][0] && partial_lock);
      cand_enc[i] = (state_i[i] == ENT_WAIT) && is_enc_i[i] && enc_avail;
    end
  end

  assign enc_avail = !enc_owner_i && !enc_offer_i && !enc_drop_pending_i && (enc_queue_count_i == '0) &&
                     enc_idle_i && (slot_state_i[ENC_SLOT] == SLOT_FREE);

  assign grant_dec = pick_first(cand_dec, precedes_i);
  assign grant_enc = pick_first(cand_enc, precedes_i);
  assign dec_idx = onehot_index(grant_dec);
  assign enc_idx = onehot_index(grant_enc);

  // Binding of the granted decode segment. The grant is one-hot, so its
  // fields are gathered by AND-OR rather than through the index.
  always_comb begin
    logic [NUM_HALF-1:0] match;
    logic                joins;
    match            = '0;
    joins            = 1'b0;
    dec_seg_o        = 1'b0;
    half_alloc_key_o = '0;
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (grant_dec[i]) begin
        match            = match | entry_match[i];
        joins            = joins | any_match[i];
        dec_seg_o        = dec_seg_o | (is_seg_i[i] && bound_i[i][0]);
        half_alloc_key_o = half_alloc_key_o | entry_key[i];
      end
    end
    half_alloc_o = (grant_dec != '0) && !joins;
    half_join_o  = match;
    dec_binding  = '0;
    if (joins) begin
      for (int h = 0; h < NUM_HALF; h++) begin
        if (match[h]) begin
          dec_binding.core = CORE_W'(h / HALVES);
          dec_binding.half = 1'(h % HALVES);
        end
      end
    end else begin
      dec_binding.core = best_core;
      dec_binding.half = free_half_idx[CORE_IDX_W'(best_core)];
    end
    if (grant_dec != '0) dec_binding.slot = free_slot_idx[CORE_IDX_W'(dec_binding.core)];
    else dec_binding = '0;
    half_alloc_idx_o = HALF_W'({dec_binding.core, dec_binding.half});
  end

  always_comb begin
    slot_alloc_o = '0;
    slot_owner_o = '0;
    if (grant_dec != '0) begin
      slot_alloc_o[SLOT_W'({dec_binding.core, dec_binding.slot})] = 1'b1;
      slot_owner_o[SLOT_W'({dec_binding.core, dec_binding.slot})] = dec_idx;
    end
    if (grant_enc != '0) begin
      slot_alloc_o[ENC_SLOT] = 1'b1;
      slot_owner_o[ENC_SLOT] = enc_idx;
    end
  end

  assign grant_dec_o   = grant_dec;
  assign grant_enc_o   = grant_enc;
  assign dec_idx_o     = dec_idx;
  assign enc_idx_o     = enc_idx;
  assign dec_binding_o = dec_binding;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `GW_ASSERT_ONEHOT0(sched_grant_dec, grant_dec, clk_i, rst_ni)
  `GW_ASSERT_ONEHOT0(sched_grant_enc, grant_enc, clk_i, rst_ni)
  `GW_ASSERT(dispatch_alloc_free, half_alloc_o |-> (half_state_i[half_alloc_idx_o] == HALF_FREE),
             clk_i, rst_ni)
  `GW_ASSERT(dispatch_core_range, (grant_dec != '0) |-> (dec_binding.core < CORE_W'(NUM_CORES)),
             clk_i, rst_ni)
  `GW_ASSERT(
      dispatch_slot_range,
      (grant_dec != '0) |-> (SLOT_W'({dec_binding.core, dec_binding.slot}) < SLOT_W'(ENC_SLOT)),
      clk_i, rst_ni)
  `GW_ASSERT_ONEHOT0(dispatch_best_onehot, best_onehot, clk_i, rst_ni)
  `GW_ASSERT(dispatch_best_found, alloc_ok |-> (best_onehot != '0), clk_i, rst_ni)
  `GW_ASSERT(dispatch_best_usable, half_alloc_o |-> core_usable[CORE_IDX_W'(dec_binding.core)],
             clk_i, rst_ni)

endmodule
