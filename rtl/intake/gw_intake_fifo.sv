// ============================================================================
// gw_intake_fifo.sv : RAM queue with a two-entry show-ahead output
// ============================================================================

`include "gw_assert.svh"

module gw_intake_fifo #(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 3)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             push_i,
    input logic [WIDTH-1:0] data_i,

    output logic             valid_o,
    output logic [WIDTH-1:0] data_o,
    input  logic             pop_i,

    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [  PTR_W-1:0]            wr_ptr_q;
  logic [  PTR_W-1:0]            rd_ptr_q;
  logic [COUNT_W-1:0]            stored_q;
  logic                          pending_q;
  logic [        1:0]            out_count_q;
  logic [        1:0][WIDTH-1:0] out_q;
  logic [  WIDTH-1:0]            ram_rdata;

  logic                          take;
  logic                          fetch;
  logic [        1:0]            out_after_pop;

  assign take          = pop_i && (out_count_q != '0);
  assign out_after_pop = out_count_q - 2'(take);
  assign fetch         = (stored_q != '0) && ((2'(out_after_pop) + 2'(pending_q)) < 2'd2);

  gw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(data_i),
      .re_i   (fetch),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      stored_q    <= '0;
      pending_q   <= 1'b0;
      out_count_q <= '0;
      out_q       <= '0;
    end else begin
      if (push_i) wr_ptr_q <= wr_ptr_q + PTR_W'(1);
      if (fetch) rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      stored_q  <= stored_q + COUNT_W'(push_i) - COUNT_W'(fetch);
      pending_q <= fetch;

      if (take) begin
        out_q[0] <= out_q[1];
      end
      if (pending_q) begin
        out_q[out_after_pop[0]] <= ram_rdata;
      end
      out_count_q <= out_after_pop + 2'(pending_q);
    end
  end

  assign valid_o = (out_count_q != '0);
  assign data_o  = out_q[0];
  assign count_o = stored_q + COUNT_W'(pending_q) + COUNT_W'(out_count_q);

  `GW_ASSERT_NEVER(overflow, push_i && (stored_q == COUNT_W'(DEPTH)), clk_i, rst_ni)
  `GW_ASSERT_NEVER(underflow, pop_i && !valid_o, clk_i, rst_ni)

endmodule
