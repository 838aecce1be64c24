// ============================================================================
// gw_rst_sync.sv : asynchronous reset synchronizer wrapper
// ============================================================================

module gw_rst_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  `include "gw_assert.svh"

  if (STAGES < 2) begin : g_stages_check
    $error("gw_rst_sync: STAGES must be at least 2");
  end

  // Asserts at once and releases after STAGES rising edges. A technology
  // synchronizer cell would replace this chain.
  logic [STAGES-1:0] chain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = chain_q[STAGES-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // Both checks must also hold during reset, so neither is disabled by it.
  `GW_ASSERT(follow_a, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `GW_ASSERT(release_a, $rose(rst_no) |-> $past(rst_ni, STAGES), clk_i, 1'b1)

endmodule
