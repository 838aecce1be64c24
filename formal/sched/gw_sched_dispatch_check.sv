// ============================================================================
// gw_sched_dispatch_check.sv : job binding checker
// ============================================================================

module gw_sched_dispatch_check
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    localparam int unsigned NUM_HALF  = NUM_CORES * HALVES,
    localparam int unsigned HALF_W    = $clog2(NUM_HALF),
    localparam int unsigned NUM_SLOT  = NUM_CORES * JOB_SLOTS + 1
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input half_state_e [  NUM_HALF-1:0]                 half_state_i,
    input logic        [  NUM_HALF-1:0][  SHARER_W-1:0] half_sharers_i,
    input slot_state_e [  NUM_SLOT-1:0]                 slot_state_i,
    input logic        [ POOL_SIZE-1:0]                 grant_dec_i,
    input logic        [ POOL_SIZE-1:0]                 grant_enc_i,
    input logic        [POOL_IDX_W-1:0]                 dec_idx_i,
    input binding_t                                     binding_i,
    input logic                                         half_alloc_i,
    input logic        [    HALF_W-1:0]                 half_alloc_idx_i,
    input logic        [  NUM_HALF-1:0]                 half_join_i,
    input logic        [  NUM_SLOT-1:0]                 slot_alloc_i,
    input logic        [  NUM_SLOT-1:0][POOL_IDX_W-1:0] slot_owner_i
);

  localparam int unsigned ENC_SLOT = NUM_CORES * JOB_SLOTS;

  logic                decode;
  logic [NUM_SLOT-1:0] dec_slots;
  logic [         2:0] bound_half;
  logic [         3:0] bound_slot;
  logic                join_ok;

  assign decode     = (grant_dec_i != '0);
  assign bound_half = {binding_i.core, binding_i.half};
  assign bound_slot = {1'b0, binding_i.core, binding_i.slot};

  always_comb begin
    dec_slots           = slot_alloc_i;
    dec_slots[ENC_SLOT] = 1'b0;
    join_ok             = 1'b1;
    for (int h = 0; h < NUM_HALF; h++) begin
      if (half_join_i[h]) begin
        join_ok = join_ok && (half_state_i[h] inside {HALF_LOADING, HALF_FULL}) &&
                  (half_sharers_i[h] != '0) && (bound_half == 3'(h));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  dispatch_core_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decode |-> (32'(binding_i.core) < NUM_CORES))
  else $error("%m: decode job bound to core %0d", binding_i.core);
  dispatch_one_half_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decode ? (half_alloc_i != (half_join_i != '0)) : (!half_alloc_i && (half_join_i == '0)))
  else $error("%m: decode grant without exactly one half");
  dispatch_new_half_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    half_alloc_i |-> ((32'(half_alloc_idx_i) < NUM_HALF) && (half_state_i[half_alloc_idx_i] == HALF_FREE) &&
                      (3'(half_alloc_idx_i) == bound_half)))
  else $error("%m: new half %0d is not free or not the binding", half_alloc_idx_i);
  dispatch_join_half_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(half_join_i) && join_ok)
  else $error("%m: joined half is not live, not shared or not the binding");
  dispatch_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decode ? ((32'(bound_slot) < ENC_SLOT) && (dec_slots == (NUM_SLOT'(1) << bound_slot)) &&
              (slot_state_i[bound_slot] == SLOT_FREE) && (slot_owner_i[bound_slot] == dec_idx_i))
           : (dec_slots == '0))
  else $error("%m: decode job slot is not one free slot on the core of its half");
  dispatch_enc_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (slot_alloc_i[ENC_SLOT] == (grant_enc_i != '0)) &&
    (!slot_alloc_i[ENC_SLOT] || (slot_state_i[ENC_SLOT] == SLOT_FREE)))
  else $error("%m: encoder slot taken without a grant or while held");

endmodule
