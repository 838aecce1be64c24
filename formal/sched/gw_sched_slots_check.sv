// ============================================================================
// gw_sched_slots_check.sv : job slot ownership and construction checker
// ============================================================================

module gw_sched_slots_check
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    localparam int unsigned NUM_SLOT  = NUM_CORES * JOB_SLOTS + 1,
    localparam int unsigned SLOT_W    = $clog2(NUM_SLOT)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic        [NUM_SLOT-1:0] alloc_i,
    input logic        [NUM_SLOT-1:0] release_i,
    input logic        [NUM_SLOT-1:0] admit_i,
    input logic        [NUM_SLOT-1:0] free_hit_i,
    input logic        [NUM_SLOT-1:0] done_hit_i,
    input slot_state_e [NUM_SLOT-1:0] state_i,
    input logic                       req_load_i,
    input logic        [  SLOT_W-1:0] req_slot_i,
    input logic                       con_req_valid_i,
    input logic                       con_req_ready_i,
    input con_req_t                   con_req_i,
    input logic                       con_done_valid_i
);

  localparam int unsigned ENC_SLOT = NUM_CORES * JOB_SLOTS;

  function automatic logic [2:0] key_of(input logic [SLOT_W-1:0] s);
    if (32'(s) == ENC_SLOT) return {TGT_ENC, 1'b0};
    return {2'(s / SLOT_W'(JOB_SLOTS)), s[0]};
  endfunction

  // --------------------------------------------------------------------------
  // Reference holders
  // --------------------------------------------------------------------------

  logic [NUM_SLOT-1:0] owned_q;
  logic [NUM_SLOT-1:0] issued_q;
  logic [  SLOT_W-1:0] queued_slot_q;
  logic [NUM_SLOT-1:0] state_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q  <= '0;
      issued_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOT; s++) begin
        if (alloc_i[s]) owned_q[s] <= 1'b1;
        if (release_i[s] || free_hit_i[s] || (admit_i[s] && (s == ENC_SLOT))) owned_q[s] <= 1'b0;
        if (done_hit_i[s]) issued_q[s] <= 1'b0;
      end
      if (req_load_i) issued_q[req_slot_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load_i) queued_slot_q <= req_slot_i;
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      unique case (state_i[s])
        SLOT_FREE:     state_ok[s] = !owned_q[s] && !issued_q[s];
        SLOT_BUILDING: state_ok[s] = owned_q[s] && issued_q[s];
        SLOT_ORPHAN:   state_ok[s] = !owned_q[s] && issued_q[s];
        SLOT_ADMITTED: state_ok[s] = owned_q[s] && !issued_q[s] && (s != ENC_SLOT);
        default:       state_ok[s] = owned_q[s] && !issued_q[s];
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  slot_req_core_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    con_req_valid_i |-> ((con_req_i.target == TGT_ENC) || (32'(con_req_i.target) < NUM_CORES)))
  else $error("%m: construction request for core %0d", con_req_i.target);
  slot_req_own_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    con_req_valid_i |-> ({con_req_i.target, con_req_i.slot} == key_of(
      queued_slot_q
  )))
  else $error("%m: construction request of slot %0d names another slot", queued_slot_q);
  slot_alloc_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc_i & (owned_q | issued_q)) == '0)
  else $error("%m: slot handed out while held or building");
  slot_req_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_load_i |-> !issued_q[req_slot_i])
  else $error("%m: second construction request for one slot");
  slot_done_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) con_done_valid_i |-> ($onehot(
      done_hit_i
  ) && ((done_hit_i & ~issued_q) == '0)))
  else $error("%m: construction done lands on no slot, several, or one without a request");
  slot_state_ref_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &state_ok)
  else $error("%m: slot state differs from its holder and request");

endmodule
