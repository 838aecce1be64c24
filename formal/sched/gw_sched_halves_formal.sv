// ============================================================================
// gw_sched_halves_formal.sv : proof harness of the LLR buffer halves
// ============================================================================

module gw_sched_halves_formal
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    localparam int unsigned NUM_HALF  = NUM_CORES * HALVES,
    localparam int unsigned HALF_W    = $clog2(NUM_HALF)
) (
    input logic                         clk,
    input logic                         want_alloc,
    input logic     [  HALF_W-1:0]      alloc_idx,
    input rec_key_t                     alloc_key,
    input logic     [NUM_HALF-1:0]      want_join,
    input logic     [NUM_HALF-1:0][1:0] want_leave,
    input logic     [NUM_HALF-1:0]      want_leave_core,
    input logic                         rec_ready,
    input logic                         want_done,
    input logic     [         2:0]      done_key,
    input logic                         done_error
);

  localparam int unsigned KEYS = 8;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  half_state_e [NUM_HALF-1:0]               state;
  logic        [NUM_HALF-1:0][SHARER_W-1:0] sharers;
  logic                                     alloc;
  logic        [NUM_HALF-1:0]               join_vec;
  logic        [NUM_HALF-1:0][         1:0] leave;
  logic        [NUM_HALF-1:0]               leave_core;
  logic                                     rec_req_valid;
  rec_req_t                                 rec_req;
  logic                                     rec_done_valid;
  rec_done_t                                rec_done;
  logic        [NUM_HALF-1:0][SHARER_W-1:0] users_q;

  // --------------------------------------------------------------------------
  // Scheduler rules
  // --------------------------------------------------------------------------

  // A half is taken only when free, a job joins only a live half that still
  // has sharers, and a half never loses more sharers than it holds.
  always_comb begin
    logic [NUM_HALF-1:0] joinable;
    alloc = rst_n && want_alloc && (32'(alloc_idx) < NUM_HALF) && (state[alloc_idx] == HALF_FREE);
    for (int h = 0; h < NUM_HALF; h++) begin
      joinable[h] = (state[h] inside {HALF_LOADING, HALF_FULL}) && (sharers[h] != '0) &&
                    (users_q[h] < SHARER_W'(2 * POOL_SIZE));
    end
    join_vec = rst_n ? (want_join & joinable & (~(want_join & joinable) + NUM_HALF'(1))) : '0;
    for (int h = 0; h < NUM_HALF; h++) begin
      leave[h]      = '0;
      leave_core[h] = 1'b0;
      if (rst_n && !(alloc && (alloc_idx == HALF_W'(h)))) begin
        if ((SHARER_W + 1)'(want_leave[h]) + (SHARER_W + 1)'(want_leave_core[h]) <=
            (SHARER_W + 1)'(users_q[h]) + (SHARER_W + 1)'(join_vec[h])) begin
          leave[h]      = want_leave[h];
          leave_core[h] = want_leave_core[h];
        end
      end
    end
  end

  gw_sched_halves #(
      .NUM_CORES(NUM_CORES)
  ) u_halves (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .alloc_i         (alloc),
      .alloc_idx_i     (alloc_idx),
      .alloc_key_i     (alloc_key),
      .join_i          (join_vec),
      .leave_i         (leave),
      .leave_core_i    (leave_core),
      .state_o         (state),
      .key_o           (),
      .sharers_o       (sharers),
      .rec_req_valid_o (rec_req_valid),
      .rec_req_ready_i (rec_ready),
      .rec_req_o       (rec_req),
      .rec_done_valid_i(rec_done_valid),
      .rec_done_i      (rec_done)
  );

  // --------------------------------------------------------------------------
  // Rate recovery unit
  // --------------------------------------------------------------------------

  // Loads are held by core and half and end in any order, each once.
  logic [KEYS-1:0] loading_q;
  logic            accept;

  assign accept         = rst_n && rec_req_valid && rec_ready;
  assign rec_done_valid = rst_n && want_done && loading_q[done_key];

  always_comb begin
    rec_done       = '0;
    rec_done.core  = done_key[2:1];
    rec_done.half  = done_key[0];
    rec_done.error = done_error;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading_q <= '0;
    end else begin
      if (rec_done_valid) loading_q[done_key] <= 1'b0;
      if (accept) loading_q[{rec_req.core, rec_req.half}] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Reference sharers and loads
  // --------------------------------------------------------------------------

  logic [NUM_HALF-1:0] load_q;
  logic [  HALF_W-1:0] queued_half_q;
  logic [NUM_HALF-1:0] done_at;
  logic                queued;

  assign queued = u_halves.req_valid_q;

  always_comb begin
    for (int h = 0; h < NUM_HALF; h++) done_at[h] = rec_done_valid && (done_key == 3'(h));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      users_q <= '0;
      load_q  <= '0;
    end else begin
      for (int h = 0; h < NUM_HALF; h++) begin
        if (alloc && (alloc_idx == HALF_W'(h))) begin
          users_q[h] <= SHARER_W'(1);
          load_q[h]  <= 1'b1;
        end else begin
          users_q[h] <= users_q[h] + SHARER_W'(join_vec[h]) - SHARER_W'(leave[h]) - SHARER_W'(leave_core[h]);
        end
        if (done_at[h]) load_q[h] <= 1'b0;
      end
      if (u_halves.req_load) queued_half_q <= u_halves.req_pick;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a request names its own half and never a core at or above NUM_CORES
      if (rec_req_valid) begin
        assert (32'(rec_req.core) < NUM_CORES);
        assert ({rec_req.core, rec_req.half} == 3'(queued_half_q));
      end

      // a half is never taken again while held or loading
      if (alloc) assert ((users_q[alloc_idx] == '0) && !load_q[alloc_idx]);
      if (accept) assert (!loading_q[{rec_req.core, rec_req.half}]);

      // every done lands on the half that asked for it
      if (rec_done_valid) assert ((done_at != '0) && ((done_at & (done_at - 1'b1)) == '0));

      // sharer counts follow the joins and leaves
      for (int h = 0; h < NUM_HALF; h++) assert (sharers[h] == users_q[h]);
    end
  end

  // Half states tied to the reference, so that induction needs no long
  // unrolling.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (queued) assert ((32'(queued_half_q) < NUM_HALF) && load_q[queued_half_q]);
      for (int h = 0; h < NUM_HALF; h++) begin
        if (state[h] == HALF_FREE) assert ((users_q[h] == '0) && !load_q[h]);
        if (state[h] == HALF_LOADING) assert (load_q[h]);
        if (state[h] inside {HALF_FULL, HALF_ERROR}) assert (!load_q[h] && (users_q[h] != '0));
        assert (users_q[h] <= SHARER_W'(2 * POOL_SIZE));
        if (u_halves.pending_q[h]) assert (state[h] == HALF_LOADING);
        if (load_q[h]) begin
          assert (32'(u_halves.pending_q[h]) + 32'(queued && (queued_half_q == HALF_W'(h))) +
                  32'(loading_q[h]) == 1);
        end
      end
      for (int k = 0; k < KEYS; k++) begin
        if (loading_q[k]) assert ((k < NUM_HALF) && load_q[k%NUM_HALF]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover ((state[NUM_HALF-1] == HALF_FULL) && (sharers[NUM_HALF-1] == SHARER_W'(2)));
      cover (done_at[NUM_HALF-2] && (state[NUM_HALF-2] == HALF_LOADING) && (users_q[NUM_HALF-2] == '0));
    end
  end

endmodule
