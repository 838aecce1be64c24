// ============================================================================
// gw_result_slice.sv : register slice for job records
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
    input  logic                   out_ready_i,
    output res_job_t               out_o,
    output logic     [NUM_CTX-1:0] ctx_pending_o,
    output logic                   enc_pending_o
);

  localparam int unsigned CTX_W = $clog2(NUM_CTX);

  logic     main_valid_q;
  logic     spare_valid_q;
  res_job_t main_q;
  res_job_t spare_q;
  logic     active_q;
  logic     main_free;
  logic     push;

  // Ready is held low until the first cycle after reset.
  assign in_ready_o  = active_q && !spare_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_o       = main_q;
  assign main_free   = !main_valid_q || out_ready_i;
  assign push        = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (main_free) begin
        main_valid_q  <= spare_valid_q || push;
        spare_valid_q <= 1'b0;
      end else if (push) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_free) begin
      main_q <= spare_valid_q ? spare_q : in_i;
    end else if (push) begin
      spare_q <= in_i;
    end
  end

  // Admissions still in the slice
  always_comb begin
    ctx_pending_o = '0;
    enc_pending_o = 1'b0;
    if (main_valid_q && (main_q.kind == RES_ADMIT_CORE)) begin
      ctx_pending_o[CTX_W'({main_q.core, main_q.slot})] = 1'b1;
    end
    if (spare_valid_q && (spare_q.kind == RES_ADMIT_CORE)) begin
      ctx_pending_o[CTX_W'({spare_q.core, spare_q.slot})] = 1'b1;
    end
    if ((main_valid_q && (main_q.kind == RES_ADMIT_ENC)) ||
        (spare_valid_q && (spare_q.kind == RES_ADMIT_ENC))) begin
      enc_pending_o = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_HANDSHAKE(a_slice_out, out_valid_o, out_ready_i, out_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_spare_alone, spare_valid_q && !main_valid_q, clk_i, rst_ni)

endmodule
