// ============================================================================
// gw_sched_halves_check.sv : buffer half sharing and loading checker
// ============================================================================

module gw_sched_halves_check
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    localparam int unsigned NUM_HALF  = NUM_CORES * HALVES,
    localparam int unsigned HALF_W    = $clog2(NUM_HALF)
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     alloc_i,
    input logic        [  HALF_W-1:0]               alloc_idx_i,
    input logic        [NUM_HALF-1:0]               join_i,
    input logic        [NUM_HALF-1:0][         1:0] leave_i,
    input logic        [NUM_HALF-1:0]               leave_core_i,
    input half_state_e [NUM_HALF-1:0]               state_i,
    input logic        [NUM_HALF-1:0][SHARER_W-1:0] sharers_i,
    input logic        [NUM_HALF-1:0]               done_hit_i,
    input logic                                     req_load_i,
    input logic        [  HALF_W-1:0]               req_pick_i,
    input logic                                     rec_req_valid_i,
    input rec_req_t                                 rec_req_i,
    input logic                                     rec_done_valid_i
);

  // --------------------------------------------------------------------------
  // Reference sharers and loads
  // --------------------------------------------------------------------------

  logic [NUM_HALF-1:0][SHARER_W-1:0] users_q;
  logic [NUM_HALF-1:0]               load_q;
  logic [  HALF_W-1:0]               queued_half_q;
  logic [NUM_HALF-1:0]               state_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      users_q <= '0;
      load_q  <= '0;
    end else begin
      for (int h = 0; h < NUM_HALF; h++) begin
        if (alloc_i && (alloc_idx_i == HALF_W'(h))) begin
          users_q[h] <= SHARER_W'(1);
          load_q[h]  <= 1'b1;
        end else begin
          users_q[h] <= users_q[h] + SHARER_W'(join_i[h]) - SHARER_W'(leave_i[h]) - SHARER_W'(leave_core_i[h]);
        end
        if (done_hit_i[h]) load_q[h] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load_i) queued_half_q <= req_pick_i;
  end

  always_comb begin
    for (int h = 0; h < NUM_HALF; h++) begin
      unique case (state_i[h])
        HALF_FREE:    state_ok[h] = (users_q[h] == '0) && !load_q[h];
        HALF_LOADING: state_ok[h] = load_q[h];
        default:      state_ok[h] = !load_q[h] && (users_q[h] != '0);
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  half_req_core_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_req_valid_i |-> (32'(rec_req_i.core) < NUM_CORES))
  else $error("%m: recovery request for core %0d", rec_req_i.core);
  half_req_own_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_req_valid_i |-> ({rec_req_i.core, rec_req_i.half} == 3'(queued_half_q)))
  else $error("%m: recovery request of half %0d names another half", queued_half_q);
  half_alloc_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i |-> ((32'(alloc_idx_i) < NUM_HALF) && (users_q[alloc_idx_i] == '0) && !load_q[alloc_idx_i]))
  else $error("%m: half %0d handed out while shared or loading", alloc_idx_i);
  half_done_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_done_valid_i |-> ($onehot(
      done_hit_i
  ) && ((done_hit_i & ~load_q) == '0)))
  else $error("%m: recovery done lands on no half, several, or one that is not loading");
  half_sharers_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sharers_i == users_q)
  else $error("%m: sharer counts differ from the joins and leaves");
  half_state_ref_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &state_ok)
  else $error("%m: half state differs from its sharers and load");

endmodule
