// ============================================================================
// gw_result_irq.sv : interrupt causes and completion coalescing
// ============================================================================

`include "gw_assert.svh"

module gw_result_irq
  import gw_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       cpl_written_i,
    input  logic       err_set_i,
    input  logic       slot_strobe_i,
    input  logic [1:0] irq_mask_i,
    input  logic [7:0] irq_coalesce_i,
    input  logic [1:0] irq_clear_i,
    output logic [1:0] irq_status_o,
    output logic       irq_o
);

  logic [7:0] count_q;
  logic [7:0] count;
  logic [7:0] threshold;
  logic       cpl_set;
  logic [1:0] status_q;
  logic [1:0] set;
  logic       irq_q;

  // threshold 0 acts as 1
  assign threshold = (irq_coalesce_i == 8'd0) ? 8'd1 : irq_coalesce_i;
  assign count     = count_q + 8'(cpl_written_i);
  assign cpl_set   = (count != 8'd0) && ((count >= threshold) || slot_strobe_i);

  always_comb begin
    set          = '0;
    set[IRQ_CPL] = cpl_set;
    set[IRQ_ERR] = err_set_i;
  end

  // A cause that sets in the cycle of its W1C clear stays set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      count_q  <= cpl_set ? 8'd0 : count;
      status_q <= (status_q & ~irq_clear_i) | set;
      irq_q    <= |(((status_q & ~irq_clear_i) | set) & irq_mask_i);
    end
  end

  assign irq_status_o = status_q;
  assign irq_o        = irq_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT(a_irq_matches, irq_o == |(irq_status_o & $past(irq_mask_i)), clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_count_wrap, cpl_written_i && (count_q == 8'hFF), clk_i, rst_ni)

endmodule
