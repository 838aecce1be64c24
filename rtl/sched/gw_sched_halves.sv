// ============================================================================
// gw_sched_halves.sv : recovered-LLR buffer halves and recovery requests
// ============================================================================

module gw_sched_halves
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    localparam int unsigned NUM_HALF  = NUM_CORES * HALVES,
    localparam int unsigned HALF_W    = $clog2(NUM_HALF)
) (
    input logic clk_i,
    input logic rst_ni,

    // binding
    input logic                         alloc_i,
    input logic     [  HALF_W-1:0]      alloc_idx_i,
    input rec_key_t                     alloc_key_i,
    input logic     [NUM_HALF-1:0]      join_i,
    input logic     [NUM_HALF-1:0][1:0] leave_i,
    input logic     [NUM_HALF-1:0]      leave_core_i,

    // state
    output half_state_e [NUM_HALF-1:0]               state_o,
    output rec_key_t    [NUM_HALF-1:0]               key_o,
    output logic        [NUM_HALF-1:0][SHARER_W-1:0] sharers_o,

    // rate recovery
    output logic      rec_req_valid_o,
    input  logic      rec_req_ready_i,
    output rec_req_t  rec_req_o,
    input  logic      rec_done_valid_i,
    input  rec_done_t rec_done_i
);

  `include "gw_assert.svh"

  half_state_e [NUM_HALF-1:0]               state_q;
  half_state_e [NUM_HALF-1:0]               state_d;
  rec_key_t    [NUM_HALF-1:0]               key_q;
  logic        [NUM_HALF-1:0][SHARER_W-1:0] sharers_q;
  logic        [NUM_HALF-1:0][SHARER_W-1:0] sharers_d;
  logic        [NUM_HALF-1:0]               pending_q;
  logic        [NUM_HALF-1:0]               pending_d;
  logic        [NUM_HALF-1:0]               done_hit;
  logic                                     req_valid_q;
  rec_req_t                                 req_q;
  logic                                     req_load;
  logic        [  HALF_W-1:0]               req_pick;
  logic                                     req_any;

  // --------------------------------------------------------------------------
  // Recovery request
  // --------------------------------------------------------------------------

  always_comb begin
    req_any  = 1'b0;
    req_pick = '0;
    for (int h = NUM_HALF - 1; h >= 0; h--) begin
      if (pending_q[h]) begin
        req_any  = 1'b1;
        req_pick = HALF_W'(h);
      end
    end
  end

  assign req_load = req_any && (!req_valid_q || rec_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (!req_valid_q || rec_req_ready_i) begin
      req_valid_q <= req_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_q.core      <= CORE_W'(req_pick / HALF_W'(HALVES));
      req_q.half      <= req_pick[0];
      req_q.llr_addr  <= key_q[req_pick].llr_addr;
      req_q.e_len     <= key_q[req_pick].e_len;
      req_q.n_log2    <= key_q[req_pick].n_log2;
      req_q.rm_mode   <= key_q[req_pick].rm_mode;
      req_q.ibil      <= key_q[req_pick].ibil;
      req_q.llr_shift <= key_q[req_pick].llr_shift;
    end
  end

  assign rec_req_valid_o = req_valid_q;
  assign rec_req_o       = req_q;

  // --------------------------------------------------------------------------
  // Half state
  // --------------------------------------------------------------------------

  always_comb begin
    for (int h = 0; h < NUM_HALF; h++) begin
      done_hit[h] = rec_done_valid_i && (rec_done_i.core == CORE_W'(h / HALVES)) &&
                    (rec_done_i.half == 1'(h % HALVES));
    end
  end

  always_comb begin
    state_d   = state_q;
    pending_d = pending_q;
    for (int h = 0; h < NUM_HALF; h++) begin
      sharers_d[h] = sharers_q[h] + SHARER_W'(join_i[h]) - SHARER_W'(leave_i[h]) -
                     SHARER_W'(leave_core_i[h]);

      if (req_load && (req_pick == HALF_W'(h))) pending_d[h] = 1'b0;

      case (state_q[h])
        HALF_FREE: begin
          if (alloc_i && (alloc_idx_i == HALF_W'(h))) begin
            state_d[h]   = HALF_LOADING;
            pending_d[h] = 1'b1;
            sharers_d[h] = SHARER_W'(1);
          end
        end
        HALF_LOADING: begin
          if (done_hit[h]) state_d[h] = rec_done_i.error ? HALF_ERROR : HALF_FULL;
        end
        default: ;
      endcase

      // A half only frees once its load is over, so a late done can never
      // land on a reused half.
      if ((state_d[h] == HALF_FULL || state_d[h] == HALF_ERROR) && (sharers_d[h] == '0)) begin
        state_d[h] = HALF_FREE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= '{default: HALF_FREE};
      sharers_q <= '0;
      pending_q <= '0;
    end else begin
      state_q   <= state_d;
      sharers_q <= sharers_d;
      pending_q <= pending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) key_q[alloc_idx_i] <= alloc_key_i;
  end

  assign state_o   = state_q;
  assign key_o     = key_q;
  assign sharers_o = sharers_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_HANDSHAKE(half_rec_req, rec_req_valid_o, rec_req_ready_i, rec_req_o, clk_i, rst_ni)
  `GW_ASSERT(half_alloc_free, alloc_i |-> (state_q[alloc_idx_i] == HALF_FREE), clk_i, rst_ni)
  `GW_ASSERT(half_done_range, rec_done_valid_i |-> (rec_done_i.core < CORE_W'(NUM_CORES)), clk_i,
             rst_ni)
  `GW_ASSERT(half_req_range, rec_req_valid_o |-> (rec_req_o.core < CORE_W'(NUM_CORES)), clk_i,
             rst_ni)
  `GW_ASSERT_ONEHOT0(half_join_onehot, join_i, clk_i, rst_ni)

  for (genvar h = 0; h < NUM_HALF; h++) begin : g_half_assert
    `GW_ASSERT(half_done_loading, done_hit[h] |-> (state_q[h] == HALF_LOADING && !pending_q[h]),
               clk_i, rst_ni)
    `GW_ASSERT(half_join_live,
               join_i[h] |->
               ((state_q[h] == HALF_LOADING || state_q[h] == HALF_FULL) && sharers_q[h] != '0),
               clk_i, rst_ni)
    `GW_ASSERT(half_no_underflow,
               (SHARER_W + 1)'(sharers_q[h]) + (SHARER_W + 1)'(join_i[h]) >=
               (SHARER_W + 1)'(leave_i[h]) + (SHARER_W + 1)'(leave_core_i[h]),
               clk_i, rst_ni)
    `GW_ASSERT(half_free_empty, (state_q[h] == HALF_FREE) |-> (sharers_q[h] == '0), clk_i, rst_ni)
  end

endmodule
