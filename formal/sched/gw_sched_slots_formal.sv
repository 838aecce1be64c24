// ============================================================================
// gw_sched_slots_formal.sv : proof harness of the job slots
// ============================================================================

module gw_sched_slots_formal
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    localparam int unsigned NUM_SLOT  = NUM_CORES * JOB_SLOTS + 1,
    localparam int unsigned SLOT_W    = $clog2(NUM_SLOT)
) (
    input logic                                    clk,
    input logic     [ NUM_SLOT-1:0]                want_alloc,
    input logic     [ NUM_SLOT-1:0]                want_release,
    input logic     [ NUM_SLOT-1:0]                want_admit,
    input logic     [NUM_CORES-1:0]                want_free,
    input logic     [NUM_CORES-1:0]                free_idx,
    input logic     [POOL_SIZE-1:0][ATTEMPT_W-1:0] attempts,
    input con_req_t                                payload,
    input logic                                    con_ready,
    input logic                                    want_done,
    input logic     [          2:0]                done_key,
    input logic     [ CYCLES_W-1:0]                done_cycles
);

  localparam int unsigned ENC_SLOT = NUM_CORES * JOB_SLOTS;
  localparam int unsigned KEYS = 8;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  slot_state_e [ NUM_SLOT-1:0]                 state;
  logic        [ NUM_SLOT-1:0]                 alloc;
  logic        [ NUM_SLOT-1:0][POOL_IDX_W-1:0] owner;
  logic        [ NUM_SLOT-1:0]                 release_vec;
  logic        [ NUM_SLOT-1:0]                 admit;
  logic        [NUM_CORES-1:0]                 core_free;
  logic                                        con_req_valid;
  con_req_t                                    con_req;
  logic                                        con_done_valid;
  con_done_t                                   con_done;
  logic        [   SLOT_W-1:0]                 req_slot;

  // the construction unit's own key of a slot: target and slot bit
  function automatic logic [2:0] key_of(input int unsigned s);
    if (s == ENC_SLOT) return {TGT_ENC, 1'b0};
    return {2'(s / JOB_SLOTS), 1'(s % JOB_SLOTS)};
  endfunction

  // --------------------------------------------------------------------------
  // Scheduler rules
  // --------------------------------------------------------------------------

  // Slots are bound only when free, given back only while held before
  // admission, admitted only when built, and freed by their core only once
  // admitted. A slot is never admitted and given back in one cycle.
  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      alloc[s] = rst_n && want_alloc[s] && (state[s] == SLOT_FREE);
      owner[s] = POOL_IDX_W'(s);
      release_vec[s] = rst_n && want_release[s] &&
                       (state[s] inside {SLOT_ALLOC, SLOT_BUILDING, SLOT_BUILT});
      admit[s] = rst_n && want_admit[s] && !want_release[s] && (state[s] == SLOT_BUILT);
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      core_free[c] = rst_n && want_free[c] && (state[c*JOB_SLOTS+free_idx[c]] == SLOT_ADMITTED);
    end
  end

  gw_sched_slots #(
      .NUM_CORES(NUM_CORES)
  ) u_slots (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .alloc_i             (alloc),
      .alloc_owner_i       (owner),
      .release_i           (release_vec),
      .admit_i             (admit),
      .core_slot_free_i    (core_free),
      .core_slot_free_idx_i(free_idx),
      .attempts_i          (attempts),
      .state_o             (state),
      .cycles_o            (),
      .worst_o             (),
      .req_owner_o         (),
      .req_slot_o          (req_slot),
      .req_payload_i       (payload),
      .con_req_valid_o     (con_req_valid),
      .con_req_ready_i     (con_ready),
      .con_req_o           (con_req),
      .con_done_valid_i    (con_done_valid),
      .con_done_i          (con_done)
  );

  // --------------------------------------------------------------------------
  // Construction unit
  // --------------------------------------------------------------------------

  // Requests are held by target and slot and come back in any order, each
  // once.
  logic [KEYS-1:0] building_q;
  logic            accept;

  assign accept         = rst_n && con_req_valid && con_ready;
  assign con_done_valid = rst_n && want_done && building_q[done_key];

  always_comb begin
    con_done        = '0;
    con_done.target = con_target_e'(done_key[2:1]);
    con_done.slot   = done_key[0];
    con_done.cycles = done_cycles;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      building_q <= '0;
    end else begin
      if (con_done_valid) building_q[done_key] <= 1'b0;
      if (accept) building_q[{con_req.target, con_req.slot}] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Reference holders
  // --------------------------------------------------------------------------

  logic [NUM_SLOT-1:0] owned_q;
  logic [NUM_SLOT-1:0] issued_q;
  logic [  SLOT_W-1:0] queued_slot_q;
  logic [NUM_SLOT-1:0] done_at;
  logic [NUM_SLOT-1:0] freed_at;

  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      done_at[s] = con_done_valid && (done_key == key_of(s));
      freed_at[s] = (s != ENC_SLOT) && core_free[s/JOB_SLOTS] && (free_idx[s/JOB_SLOTS] == 1'(s % JOB_SLOTS));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q  <= '0;
      issued_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (alloc[s]) owned_q[s] <= 1'b1;
        if (release_vec[s] || freed_at[s]) owned_q[s] <= 1'b0;
        if (admit[s] && (s == ENC_SLOT)) owned_q[s] <= 1'b0;
        if (done_at[s]) issued_q[s] <= 1'b0;
      end
      if (u_slots.req_load) begin
        issued_q[u_slots.req_slot_o] <= 1'b1;
        queued_slot_q                <= u_slots.req_slot_o;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic queued;

  assign queued = u_slots.req_valid_q;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a request carries its own slot and never a core at or above NUM_CORES
      if (con_req_valid) begin
        assert ((con_req.target == TGT_ENC) || (32'(con_req.target) < NUM_CORES));
        assert ({con_req.target, con_req.slot} == key_of(32'(queued_slot_q)));
        assert (32'(queued_slot_q) < NUM_SLOT);
      end

      // a construction still in flight is never handed out or requested again
      if (accept) assert (!building_q[{con_req.target, con_req.slot}]);
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (alloc[s]) assert (!owned_q[s] && !issued_q[s]);
        if (u_slots.req_load && (u_slots.req_slot_o == SLOT_W'(s))) assert (!issued_q[s]);
      end

      // every done lands on the slot that asked for it
      if (con_done_valid) assert ((done_at != '0) && ((done_at & (done_at - 1'b1)) == '0));
    end
  end

  // Slot states tied to the reference, so that induction needs no long
  // unrolling.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        assert (state[s] inside {SLOT_FREE, SLOT_ALLOC, SLOT_BUILDING, SLOT_BUILT, SLOT_ADMITTED, SLOT_ORPHAN});
        if (state[s] == SLOT_FREE) assert (!owned_q[s] && !issued_q[s]);
        if (state[s] inside {SLOT_ALLOC, SLOT_BUILT, SLOT_ADMITTED})
          assert (owned_q[s] && !issued_q[s]);
        if (state[s] == SLOT_BUILDING) assert (owned_q[s] && issued_q[s]);
        if (state[s] == SLOT_ORPHAN) assert (!owned_q[s] && issued_q[s]);
        if (issued_q[s]) begin
          assert ((queued && (queued_slot_q == SLOT_W'(s))) != building_q[key_of(s)]);
        end
      end
      for (int k = 0; k < KEYS; k++) begin
        if (building_q[k]) begin
          assert ((k == key_of(ENC_SLOT)) || (k < 2 * NUM_CORES));
        end
      end
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (building_q[key_of(s)])
          assert (issued_q[s] && !(queued && (queued_slot_q == SLOT_W'(s))));
      end
      assert (state[ENC_SLOT] != SLOT_ADMITTED);
      if (queued) assert (issued_q[queued_slot_q]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (state[NUM_SLOT-2] == SLOT_ADMITTED);
      cover (state[0] == SLOT_ORPHAN);
    end
  end

endmodule
