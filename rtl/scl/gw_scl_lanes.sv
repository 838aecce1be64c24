// ============================================================================
// gw_scl_lanes.sv : min-sum F and saturating G lanes
// ============================================================================

module gw_scl_lanes
  import gw_pkg::*;
#(
    parameter int unsigned LANES = 64,
    parameter int unsigned LMAX  = 8
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  logic                                  g_op_i,
    input  logic [LMAX-1:0][LANES-1:0][LLR_W-1:0] a_i,
    input  logic [LMAX-1:0][LANES-1:0][LLR_W-1:0] b_i,
    input  logic [LMAX-1:0][LANES-1:0]            beta_i,
    output logic [LMAX-1:0][LANES-1:0][LLR_W-1:0] out_o
);

  `include "gw_assert.svh"

  localparam logic signed [LLR_W:0] SUM_MAX = (LLR_W + 1)'(LLR_MAX);
  localparam logic signed [LLR_W:0] SUM_MIN = -SUM_MAX;
  localparam logic signed [LLR_W-1:0] LLR_LOW = {1'b1, {(LLR_W - 1) {1'b0}}};

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_slot
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic signed [LLR_W-1:0] a;
      logic signed [LLR_W-1:0] b;
      logic        [LLR_W-1:0] mag_a;
      logic        [LLR_W-1:0] mag_b;
      logic        [LLR_W-1:0] mag_min;
      logic signed [LLR_W-1:0] f_value;
      logic signed [  LLR_W:0] sum;
      logic signed [LLR_W-1:0] g_value;

      assign a = a_i[slot][lane];
      assign b = b_i[slot][lane];

      // min-sum F, inputs never reach -128
      assign mag_a = a[LLR_W-1] ? -a : a;
      assign mag_b = b[LLR_W-1] ? -b : b;
      assign mag_min = (mag_a < mag_b) ? mag_a : mag_b;
      assign f_value = (a[LLR_W-1] ^ b[LLR_W-1]) ? -signed'(mag_min) : signed'(mag_min);

      // G with saturation to the internal range
      assign sum = beta_i[slot][lane] ? ((LLR_W + 1)'(b) - (LLR_W + 1)'(a))
                                      : ((LLR_W + 1)'(b) + (LLR_W + 1)'(a));
      always_comb begin
        if (sum > SUM_MAX) begin
          g_value = LLR_W'(SUM_MAX);
        end else if (sum < SUM_MIN) begin
          g_value = LLR_W'(SUM_MIN);
        end else begin
          g_value = LLR_W'(sum);
        end
      end

      assign out_o[slot][lane] = g_op_i ? g_value : f_value;

      // Every source is a channel LLR or an earlier lane output, and F
      // negates its inputs, so -128 must never arrive.
      `GW_ASSERT(a_limit_a, valid_i |-> (a != LLR_LOW), clk_i, rst_ni)
      `GW_ASSERT(b_limit_a, valid_i |-> (b != LLR_LOW), clk_i, rst_ni)
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)
  `GW_ASSERT(op_known_a, valid_i |-> !$isunknown(g_op_i), clk_i, rst_ni)

endmodule
