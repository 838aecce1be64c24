// ============================================================================
// gw_sched_entries.sv : pending pool entry state and contents
// ============================================================================

module gw_sched_entries
  import gw_pkg::*;
  import gw_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // entry and entry pipeline
    input logic                      accept_i,
    input logic     [POOL_IDX_W-1:0] accept_idx_i,
    input job_t                      accept_job_i,
    input logic                      write_i,
    input logic     [POOL_IDX_W-1:0] write_idx_i,
    input logic                      write_ok_i,
    input derived_t                  write_derived_i,

    // checks and decisions
    input logic     [ POOL_SIZE-1:0] reject_now_i,
    input status_e  [ POOL_SIZE-1:0] reject_status_i,
    input logic     [ POOL_SIZE-1:0] is_seg_i,
    input logic     [ POOL_SIZE-1:0] grant_dec_i,
    input logic     [ POOL_SIZE-1:0] grant_enc_i,
    input logic                      dec_seg_i,
    input binding_t                  dec_binding_i,
    input logic     [ POOL_SIZE-1:0] grant_adm_i,
    input logic                      commit_valid_i,
    input logic     [POOL_IDX_W-1:0] adm_idx_i,
    input logic                      rej_pop_i,
    input logic     [POOL_IDX_W-1:0] rej_idx_i,
    input logic     [ POOL_SIZE-1:0] pool_valid_i,

    // entries
    output entry_state_e [POOL_SIZE-1:0]               state_o,
    output job_t         [POOL_SIZE-1:0]               job_o,
    output derived_t     [POOL_SIZE-1:0]               derived_o,
    output logic         [POOL_SIZE-1:0][NUM_SEGS-1:0] bound_o,
    output binding_t     [POOL_SIZE-1:0][NUM_SEGS-1:0] bind_o,
    output status_e      [POOL_SIZE-1:0]               status_o
);

  `include "gw_assert.svh"

  entry_state_e [POOL_SIZE-1:0]               state_q;
  entry_state_e [POOL_SIZE-1:0]               state_d;
  job_t         [POOL_SIZE-1:0]               job_q;
  derived_t     [POOL_SIZE-1:0]               derived_q;
  logic         [POOL_SIZE-1:0][NUM_SEGS-1:0] bound_q;
  binding_t     [POOL_SIZE-1:0][NUM_SEGS-1:0] bind_q;
  status_e      [POOL_SIZE-1:0]               status_q;

  always_comb begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      state_d[i] = state_q[i];
      case (state_q[i])
        ENT_FREE: begin
          if (accept_i && (accept_idx_i == POOL_IDX_W'(i))) state_d[i] = ENT_NEW;
        end
        ENT_NEW: begin
          if (write_i && (write_idx_i == POOL_IDX_W'(i)))
            state_d[i] = write_ok_i ? ENT_WAIT : ENT_REJECT;
        end
        ENT_WAIT: begin
          if (reject_now_i[i]) state_d[i] = ENT_REJECT;
          else if (grant_enc_i[i] || (grant_dec_i[i] && (!is_seg_i[i] || bound_q[i][0])))
            state_d[i] = ENT_BOUND;
        end
        ENT_BOUND: begin
          if (grant_adm_i[i]) state_d[i] = ENT_ADMIT;
          else if (reject_now_i[i]) state_d[i] = ENT_REJECT;
        end
        ENT_ADMIT: begin
          if (commit_valid_i && (adm_idx_i == POOL_IDX_W'(i))) state_d[i] = ENT_FREE;
        end
        ENT_REJECT: begin
          if (rej_pop_i && (rej_idx_i == POOL_IDX_W'(i))) state_d[i] = ENT_FREE;
        end
        default: state_d[i] = ENT_FREE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < POOL_SIZE; i++) begin
        state_q[i]  <= ENT_FREE;
        bound_q[i]  <= '0;
        bind_q[i]   <= '0;
        status_q[i] <= ST_OK;
      end
    end else begin
      for (int i = 0; i < POOL_SIZE; i++) begin
        state_q[i] <= state_d[i];

        if (accept_i && (accept_idx_i == POOL_IDX_W'(i))) bound_q[i] <= '0;
        if (grant_dec_i[i]) bound_q[i][dec_seg_i] <= 1'b1;
        if (grant_enc_i[i]) bound_q[i][0] <= 1'b1;
        if (grant_dec_i[i]) bind_q[i][dec_seg_i] <= dec_binding_i;

        if (state_q[i] == ENT_NEW && write_i && (write_idx_i == POOL_IDX_W'(i))) begin
          status_q[i] <= ST_INVALID;
        end else if (state_q[i] inside {ENT_WAIT, ENT_BOUND} && reject_now_i[i] && !grant_adm_i[i]) begin
          status_q[i] <= reject_status_i[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (accept_i && (accept_idx_i == POOL_IDX_W'(i))) job_q[i] <= accept_job_i;
      if (write_i && (write_idx_i == POOL_IDX_W'(i))) derived_q[i] <= write_derived_i;
    end
  end

  assign state_o   = state_q;
  assign job_o     = job_q;
  assign derived_o = derived_q;
  assign bound_o   = bound_q;
  assign bind_o    = bind_q;
  assign status_o  = status_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `GW_ASSERT(sched_accept_free, accept_i |-> (state_q[accept_idx_i] == ENT_FREE), clk_i, rst_ni)

  for (genvar i = 0; i < POOL_SIZE; i++) begin : g_entry_assert
    `GW_ASSERT(sched_entry_pool, (state_q[i] != ENT_FREE) == pool_valid_i[i], clk_i, rst_ni)
  end

endmodule
