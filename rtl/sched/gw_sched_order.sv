// ============================================================================
// gw_sched_order.sv : pairwise priority matrix of the pending pool
// ============================================================================

module gw_sched_order
  import gw_pkg::*;
  import gw_sched_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 insert_i,
    input  logic [POOL_IDX_W-1:0]                insert_idx_i,
    input  logic [           1:0]                insert_ring_i,
    input  logic [   CYCLE_W-1:0]                insert_deadline_i,
    input  logic [ POOL_SIZE-1:0]                valid_i,
    input  logic [ POOL_SIZE-1:0][          1:0] ring_i,
    input  logic [ POOL_SIZE-1:0][  CYCLE_W-1:0] deadline_i,
    output logic [ POOL_SIZE-1:0][POOL_SIZE-1:0] precedes_o
);

  `include "gw_assert.svh"

  logic [POOL_SIZE-1:0][POOL_SIZE-1:0] precedes_q;
  logic [POOL_SIZE-1:0]                ahead;

  // The order of two live jobs never changes with time, so each pair is
  // compared once when the younger of the two is inserted. Live deadlines
  // all lie inside one 2^30 window, where the wrap-around compare is a
  // total order.
  always_comb begin
    for (int j = 0; j < POOL_SIZE; j++) begin
      if (insert_ring_i != ring_i[j]) begin
        ahead[j] = insert_ring_i < ring_i[j];
      end else begin
        ahead[j] = cycle_after(deadline_i[j], insert_deadline_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      precedes_q <= '0;
    end else if (insert_i) begin
      for (int j = 0; j < POOL_SIZE; j++) begin
        if (valid_i[j] && (POOL_IDX_W'(j) != insert_idx_i)) begin
          precedes_q[insert_idx_i][j] <= ahead[j];
          precedes_q[j][insert_idx_i] <= !ahead[j];
        end
      end
    end
  end

  assign precedes_o = precedes_q;

  `GW_ASSERT(order_insert_new, insert_i |-> valid_i[insert_idx_i], clk_i, rst_ni)

endmodule
