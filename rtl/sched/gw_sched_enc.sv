// ============================================================================
// gw_sched_enc.sv : encode job hand-off and drop
// ============================================================================

module gw_sched_enc
  import gw_pkg::*;
  import gw_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // scheduler events
    input logic                      grant_i,
    input logic     [POOL_IDX_W-1:0] grant_idx_i,
    input enc_job_t                  grant_job_i,
    input logic                      release_i,
    input logic                      admit_i,

    // owner state
    output logic                  owner_o,
    output logic [POOL_IDX_W-1:0] owner_idx_o,
    output logic                  sent_o,
    output logic                  loaded_o,
    output logic                  drop_pending_o,

    // encoder
    output logic     enc_job_valid_o,
    input  logic     enc_job_ready_i,
    output enc_job_t enc_job_o,
    input  logic     enc_loaded_i,
    output logic     enc_drop_o
);

  `include "gw_assert.svh"

  logic                      owner_q;
  logic     [POOL_IDX_W-1:0] owner_idx_q;
  logic                      valid_q;
  enc_job_t                  job_q;
  logic                      sent_q;
  logic                      loaded_q;
  logic                      drop_pending_q;
  logic                      drop_q;
  logic                      handover;
  logic                      drop_now;

  assign handover = valid_q && enc_job_ready_i;

  // A rejected job whose descriptor is still on offer is handed over first
  // and dropped afterwards, so the handshake is never withdrawn.
  assign drop_now = (release_i && (sent_q || handover)) || (drop_pending_q && handover);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q        <= 1'b0;
      owner_idx_q    <= '0;
      valid_q        <= 1'b0;
      sent_q         <= 1'b0;
      loaded_q       <= 1'b0;
      drop_pending_q <= 1'b0;
      drop_q         <= 1'b0;
    end else begin
      drop_q <= drop_now;

      if (handover) begin
        valid_q <= 1'b0;
        sent_q  <= 1'b1;
      end
      if (enc_loaded_i && owner_q) loaded_q <= 1'b1;

      if (release_i && !drop_now) drop_pending_q <= 1'b1;
      else if (drop_now) drop_pending_q <= 1'b0;

      if (release_i || admit_i) begin
        owner_q  <= 1'b0;
        sent_q   <= 1'b0;
        loaded_q <= 1'b0;
      end

      if (grant_i) begin
        owner_q     <= 1'b1;
        owner_idx_q <= grant_idx_i;
        valid_q     <= 1'b1;
        sent_q      <= 1'b0;
        loaded_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_i) job_q <= grant_job_i;
  end

  assign owner_o         = owner_q;
  assign owner_idx_o     = owner_idx_q;
  assign sent_o          = sent_q;
  assign loaded_o        = loaded_q;
  assign drop_pending_o  = drop_pending_q;
  assign enc_job_valid_o = valid_q;
  assign enc_job_o       = job_q;
  assign enc_drop_o      = drop_q;

  `GW_ASSERT_HANDSHAKE(enc_job_hold, enc_job_valid_o, enc_job_ready_i, enc_job_o, clk_i, rst_ni)
  `GW_ASSERT(enc_grant_idle, grant_i |-> (!owner_q && !valid_q && !drop_pending_q), clk_i, rst_ni)
  `GW_ASSERT(enc_admit_sent, admit_i |-> (owner_q && sent_q && loaded_q), clk_i, rst_ni)

endmodule
