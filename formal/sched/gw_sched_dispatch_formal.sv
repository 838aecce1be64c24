// ============================================================================
// gw_sched_dispatch_formal.sv : proof harness of job binding
// ============================================================================

module gw_sched_dispatch_formal
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    localparam int unsigned NUM_HALF  = NUM_CORES * HALVES,
    localparam int unsigned HALF_W    = $clog2(NUM_HALF),
    localparam int unsigned NUM_SLOT  = NUM_CORES * JOB_SLOTS + 1,
    localparam int unsigned NUM_UNITS = NUM_CORES + 1
) (
    input logic                                        clk,
    input entry_state_e [POOL_SIZE-1:0]                state,
    input job_t         [POOL_SIZE-1:0]                job,
    input derived_t     [POOL_SIZE-1:0]                derived,
    input logic         [POOL_SIZE-1:0][ NUM_SEGS-1:0] bound,
    input logic         [POOL_SIZE-1:0]                is_enc,
    input logic         [POOL_SIZE-1:0]                is_seg,
    input logic         [POOL_SIZE-1:0]                tag_ready,
    input logic         [POOL_SIZE-1:0][POOL_SIZE-1:0] precedes,
    input half_state_e  [ NUM_HALF-1:0]                half_state,
    input rec_key_t     [ NUM_HALF-1:0]                half_key,
    input logic         [ NUM_HALF-1:0][ SHARER_W-1:0] half_sharers,
    input slot_state_e  [ NUM_SLOT-1:0]                slot_state,
    input logic         [NUM_UNITS-1:0]                unit_free_valid,
    input logic         [NUM_UNITS-1:0][  CYCLE_W-1:0] unit_free_time,
    input logic                                        enc_owner,
    input logic                                        enc_offer,
    input logic                                        enc_drop_pending,
    input logic         [          1:0]                enc_queue_count,
    input logic                                        enc_idle
);

  localparam int unsigned ENC_SLOT = NUM_CORES * JOB_SLOTS;

  logic     [ POOL_SIZE-1:0]                 grant_dec;
  logic     [ POOL_SIZE-1:0]                 grant_enc;
  logic     [POOL_IDX_W-1:0]                 dec_idx;
  logic     [POOL_IDX_W-1:0]                 enc_idx;
  binding_t                                  binding;
  logic                                      half_alloc;
  logic     [    HALF_W-1:0]                 half_alloc_idx;
  logic     [  NUM_HALF-1:0]                 half_join;
  logic     [  NUM_SLOT-1:0]                 slot_alloc;
  logic     [  NUM_SLOT-1:0][POOL_IDX_W-1:0] slot_owner;

  gw_sched_dispatch #(
      .NUM_CORES(NUM_CORES)
  ) u_dispatch (
      .clk_i             (clk),
      .rst_ni            (1'b1),
      .state_i           (state),
      .job_i             (job),
      .derived_i         (derived),
      .bound_i           (bound),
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
      .enc_owner_i       (enc_owner),
      .enc_offer_i       (enc_offer),
      .enc_drop_pending_i(enc_drop_pending),
      .enc_queue_count_i (enc_queue_count),
      .enc_idle_i        (enc_idle),
      .grant_dec_o       (grant_dec),
      .grant_enc_o       (grant_enc),
      .dec_idx_o         (dec_idx),
      .enc_idx_o         (enc_idx),
      .dec_seg_o         (),
      .dec_binding_o     (binding),
      .half_alloc_o      (half_alloc),
      .half_alloc_idx_o  (half_alloc_idx),
      .half_alloc_key_o  (),
      .half_join_o       (half_join),
      .slot_alloc_o      (slot_alloc),
      .slot_owner_o      (slot_owner)
  );

  // --------------------------------------------------------------------------
  // Scheduler rules
  // --------------------------------------------------------------------------

  // The order is strict between any two entries, a free half has no
  // sharers and every state is a legal one.
  always_comb begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      assume (state[i] inside {ENT_FREE, ENT_NEW, ENT_WAIT, ENT_BOUND, ENT_ADMIT, ENT_REJECT});
      for (int j = 0; j < POOL_SIZE; j++) begin
        if (i != j) assume (precedes[i][j] != precedes[j][i]);
      end
    end
    for (int h = 0; h < NUM_HALF; h++) begin
      if (half_state[h] == HALF_FREE) assume (half_sharers[h] == '0);
    end
    for (int s = 0; s < NUM_SLOT; s++) begin
      assume (slot_state[s] inside {SLOT_FREE, SLOT_ALLOC, SLOT_BUILDING, SLOT_BUILT, SLOT_ADMITTED, SLOT_ORPHAN});
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  function automatic logic one_or_none(input logic [NUM_SLOT-1:0] vector);
    return (vector & (vector - NUM_SLOT'(1))) == '0;
  endfunction

  logic [NUM_SLOT-1:0] dec_slots;
  logic [         2:0] bound_half;
  logic [         3:0] bound_slot;

  always_comb begin
    dec_slots           = slot_alloc;
    dec_slots[ENC_SLOT] = 1'b0;
    bound_half          = {binding.core, binding.half};
    bound_slot          = {1'b0, binding.core, binding.slot};
  end

  always_comb begin
    // grants go to waiting entries only, one of each kind
    assert ((grant_dec & (grant_dec - 1'b1)) == '0);
    assert ((grant_enc & (grant_enc - 1'b1)) == '0);
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (grant_dec[i])
        assert ((state[i] == ENT_WAIT) && !is_enc[i] && (dec_idx == POOL_IDX_W'(i)));
      if (grant_enc[i]) assert ((state[i] == ENT_WAIT) && is_enc[i] && (enc_idx == POOL_IDX_W'(i)));
    end

    // a decode grant takes one half, either new or joined, on a core that exists
    if (grant_dec != '0) begin
      assert (32'(binding.core) < NUM_CORES);
      assert (half_alloc != (half_join != '0));
    end else begin
      assert (!half_alloc && (half_join == '0) && (dec_slots == '0));
    end

    // a new half is a free one and its index is the binding
    if (half_alloc) begin
      assert (32'(half_alloc_idx) < NUM_HALF);
      assert (half_state[half_alloc_idx] == HALF_FREE);
      assert (3'(half_alloc_idx) == bound_half);
    end

    // a joined half is live, still shared, and is the binding
    assert ((half_join & (half_join - 1'b1)) == '0);
    for (int h = 0; h < NUM_HALF; h++) begin
      if (half_join[h]) begin
        assert ((half_state[h] inside {HALF_LOADING, HALF_FULL}) && (half_sharers[h] != '0));
        assert (bound_half == 3'(h));
      end
    end

    // the job slot is a free one on the same core as the half
    assert (one_or_none(dec_slots));
    if (grant_dec != '0) begin
      assert (32'(bound_slot) < ENC_SLOT);
      assert (dec_slots[bound_slot]);
      assert (slot_state[bound_slot] == SLOT_FREE);
      assert (slot_owner[bound_slot] == dec_idx);
    end
    for (int s = 0; s < ENC_SLOT; s++) begin
      if (dec_slots[s]) assert (slot_state[s] == SLOT_FREE);
    end

    // the encoder slot only with an encoder grant, and only when free
    assert (slot_alloc[ENC_SLOT] == (grant_enc != '0));
    if (grant_enc != '0)
      assert ((slot_state[ENC_SLOT] == SLOT_FREE) && (slot_owner[ENC_SLOT] == enc_idx));
  end

  // every core takes a new half
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) cover (half_alloc && (32'(binding.core) == c));
  end

endmodule
