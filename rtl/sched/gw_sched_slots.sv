// ============================================================================
// gw_sched_slots.sv : job slots and construction requests
// ============================================================================

module gw_sched_slots
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    localparam int unsigned NUM_SLOT  = NUM_CORES * JOB_SLOTS + 1,
    localparam int unsigned ENC_SLOT  = NUM_CORES * JOB_SLOTS,
    localparam int unsigned SLOT_W    = $clog2(NUM_SLOT)
) (
    input logic clk_i,
    input logic rst_ni,

    // binding and retirement
    input logic [ NUM_SLOT-1:0]                 alloc_i,
    input logic [ NUM_SLOT-1:0][POOL_IDX_W-1:0] alloc_owner_i,
    input logic [ NUM_SLOT-1:0]                 release_i,
    input logic [ NUM_SLOT-1:0]                 admit_i,
    input logic [NUM_CORES-1:0]                 core_slot_free_i,
    input logic [NUM_CORES-1:0]                 core_slot_free_idx_i,
    input logic [POOL_SIZE-1:0][ ATTEMPT_W-1:0] attempts_i,

    // state
    output slot_state_e [NUM_SLOT-1:0]               state_o,
    output logic        [NUM_SLOT-1:0][CYCLES_W-1:0] cycles_o,
    output logic        [NUM_SLOT-1:0][CYCLES_W-1:0] worst_o,

    // construction, the request payload comes from the owner entry
    output logic      [POOL_IDX_W-1:0] req_owner_o,
    output logic      [    SLOT_W-1:0] req_slot_o,
    input  con_req_t                   req_payload_i,
    output logic                       con_req_valid_o,
    input  logic                       con_req_ready_i,
    output con_req_t                   con_req_o,
    input  logic                       con_done_valid_i,
    input  con_done_t                  con_done_i
);

  `include "gw_assert.svh"

  localparam con_target_e LAST_CORE = con_target_e'(NUM_CORES - 1);

  slot_state_e [NUM_SLOT-1:0]                 state_q;
  slot_state_e [NUM_SLOT-1:0]                 state_d;
  logic        [NUM_SLOT-1:0][  CYCLES_W-1:0] cycles_q;
  logic        [NUM_SLOT-1:0][  CYCLES_W-1:0] worst_q;
  logic        [NUM_SLOT-1:0][POOL_IDX_W-1:0] owner_q;
  logic        [NUM_SLOT-1:0]                 done_hit;
  logic        [NUM_SLOT-1:0]                 free_hit;
  logic                                       req_any;
  logic                                       req_load;
  logic                                       req_valid_q;
  con_req_t                                   req_q;

  // --------------------------------------------------------------------------
  // Construction request
  // --------------------------------------------------------------------------

  always_comb begin
    req_any    = 1'b0;
    req_slot_o = '0;
    for (int s = NUM_SLOT - 1; s >= 0; s--) begin
      if (state_q[s] == SLOT_ALLOC && !release_i[s]) begin
        req_any    = 1'b1;
        req_slot_o = SLOT_W'(s);
      end
    end
  end

  assign req_owner_o = owner_q[req_slot_o];
  assign req_load    = req_any && (!req_valid_q || con_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (!req_valid_q || con_req_ready_i) begin
      req_valid_q <= req_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_q <= req_payload_i;
      if (req_slot_o == SLOT_W'(ENC_SLOT)) begin
        req_q.target <= TGT_ENC;
        req_q.slot   <= 1'b0;
      end else begin
        req_q.target <= con_target_e'(req_slot_o / SLOT_W'(JOB_SLOTS));
        req_q.slot   <= req_slot_o[0];
      end
    end
  end

  assign con_req_valid_o = req_valid_q;
  assign con_req_o       = req_q;

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------

  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (s == ENC_SLOT) begin
        done_hit[s] = con_done_valid_i && (con_done_i.target == TGT_ENC);
        free_hit[s] = 1'b0;
      end else begin
        done_hit[s] = con_done_valid_i && (con_done_i.target == con_target_e'(s / JOB_SLOTS)) &&
                      (con_done_i.slot == 1'(s % JOB_SLOTS));
        free_hit[s] = core_slot_free_i[s/JOB_SLOTS] && (core_slot_free_idx_i[s/JOB_SLOTS] == 1'(s % JOB_SLOTS));
      end
    end
  end

  always_comb begin
    state_d = state_q;
    for (int s = 0; s < NUM_SLOT; s++) begin
      case (state_q[s])
        SLOT_FREE: begin
          if (alloc_i[s]) state_d[s] = SLOT_ALLOC;
        end
        SLOT_ALLOC: begin
          if (release_i[s]) state_d[s] = SLOT_FREE;
          else if (req_load && (req_slot_o == SLOT_W'(s))) state_d[s] = SLOT_BUILDING;
        end
        SLOT_BUILDING: begin
          if (done_hit[s]) state_d[s] = release_i[s] ? SLOT_FREE : SLOT_BUILT;
          else if (release_i[s]) state_d[s] = SLOT_ORPHAN;
        end
        SLOT_BUILT: begin
          if (release_i[s]) state_d[s] = SLOT_FREE;
          else if (admit_i[s]) state_d[s] = (s == ENC_SLOT) ? SLOT_FREE : SLOT_ADMITTED;
        end
        SLOT_ADMITTED: begin
          if (free_hit[s]) state_d[s] = SLOT_FREE;
        end
        SLOT_ORPHAN: begin
          if (done_hit[s]) state_d[s] = SLOT_FREE;
        end
        default: state_d[s] = SLOT_FREE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: SLOT_FREE};
    end else begin
      state_q <= state_d;
    end
  end

  // The worst-case time of every attempt is formed as D arrives, from the
  // owner's registered attempt count, so admission reads it from a flop.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (alloc_i[s]) owner_q[s] <= alloc_owner_i[s];
      if (done_hit[s]) begin
        cycles_q[s] <= con_done_i.cycles;
        worst_q[s]  <= attempt_cycles(con_done_i.cycles, attempts_i[owner_q[s]]);
      end
    end
  end

  assign state_o  = state_q;
  assign cycles_o = cycles_q;
  assign worst_o  = worst_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_HANDSHAKE(slot_con_req, con_req_valid_o, con_req_ready_i, con_req_o, clk_i, rst_ni)
  `GW_ASSERT(slot_req_target,
             con_req_valid_o |-> (con_req_o.target <= LAST_CORE || con_req_o.target == TGT_ENC),
             clk_i, rst_ni)
  `GW_ASSERT(slot_done_target,
             con_done_valid_i |-> (con_done_i.target <= LAST_CORE || con_done_i.target == TGT_ENC),
             clk_i, rst_ni)

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_slot_assert
    `GW_ASSERT(slot_alloc_free, alloc_i[s] |-> (state_q[s] == SLOT_FREE), clk_i, rst_ni)
    `GW_ASSERT(slot_done_building,
               done_hit[s] |-> (state_q[s] == SLOT_BUILDING || state_q[s] == SLOT_ORPHAN), clk_i,
               rst_ni)
    `GW_ASSERT(slot_admit_built, admit_i[s] |-> (state_q[s] == SLOT_BUILT), clk_i, rst_ni)
    `GW_ASSERT(slot_release_owned,
               release_i[s] |-> (state_q[s] inside {SLOT_ALLOC, SLOT_BUILDING, SLOT_BUILT}), clk_i,
               rst_ni)
    `GW_ASSERT(slot_free_admitted, free_hit[s] |-> (state_q[s] == SLOT_ADMITTED), clk_i, rst_ni)
  end

endmodule
