// ============================================================================
// gw_result_slice.sv : register stage for job records
// ============================================================================

`include "gw_assert.svh"

module gw_result_slice
  import gw_pkg::*;
#(
    parameter int unsigned NUM_CTX = 4
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  res_job_t               in_i,
    output logic                   out_valid_o,
    output res_job_t               out_o,
    output logic     [NUM_CTX-1:0] ctx_pending_o,
    output logic                   enc_pending_o
);

  localparam int unsigned CTX_W = $clog2(NUM_CTX);

  logic     valid_q;
  res_job_t job_q;
  logic     active_q;
  logic     push;

  // Ready is held low until the first cycle after reset. After that every
  // record is taken, because the record stage is never stalled.
  assign in_ready_o  = active_q;
  assign out_valid_o = valid_q;
  assign out_o       = job_q;
  assign push        = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      valid_q  <= 1'b0;
    end else begin
      active_q <= 1'b1;
      valid_q  <= push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      job_q <= in_i;
    end
  end

  // Admission still in the stage
  always_comb begin
    ctx_pending_o = '0;
    enc_pending_o = 1'b0;
    if (valid_q && (job_q.kind == RES_ADMIT_CORE)) begin
      ctx_pending_o[CTX_W'({job_q.core, job_q.slot})] = 1'b1;
    end
    if (valid_q && (job_q.kind == RES_ADMIT_ENC)) begin
      enc_pending_o = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT(a_slice_pass, push |=> (out_valid_o && (out_o == $past(in_i))), clk_i, rst_ni)
  `GW_ASSERT(a_slice_empty, !push |=> !out_valid_o, clk_i, rst_ni)
  `GW_ASSERT(a_slice_ctx,
             (push && (in_i.kind == RES_ADMIT_CORE)) |-> (32'({in_i.core, in_i.slot}) < NUM_CTX),
             clk_i, rst_ni)

endmodule
