// ============================================================================
// gw_sched_records.sv : record queue towards the result writer
// ============================================================================

module gw_sched_records
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    localparam int unsigned PTR_W = $clog2(RES_DEPTH) + 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic     [      1:0] push_i,
    input  res_job_t [      1:0] push_data_i,
    output logic     [PTR_W-1:0] room_o,
    output logic                 res_job_valid_o,
    input  logic                 res_job_ready_i,
    output res_job_t             res_job_o
);

  `include "gw_assert.svh"

  res_job_t             fifo_q    [RES_DEPTH];
  logic     [PTR_W-1:0] wr_q;
  logic     [PTR_W-1:0] rd_q;
  logic     [PTR_W-1:0] count;
  logic     [PTR_W-2:0] wr_second;
  logic                 pop;

  assign count     = wr_q - rd_q;
  assign room_o    = PTR_W'(RES_DEPTH) - count;
  assign pop       = res_job_valid_o && res_job_ready_i;
  assign wr_second = push_i[0] ? wr_q[PTR_W-2:0] + 1'b1 : wr_q[PTR_W-2:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
    end else begin
      wr_q <= wr_q + PTR_W'(push_i[0]) + PTR_W'(push_i[1]);
      if (pop) rd_q <= rd_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i[0]) fifo_q[wr_q[PTR_W-2:0]] <= push_data_i[0];
    if (push_i[1]) fifo_q[wr_second] <= push_data_i[1];
  end

  assign res_job_valid_o = (count != '0);
  assign res_job_o       = fifo_q[rd_q[PTR_W-2:0]];

  `GW_ASSERT_HANDSHAKE(records_res_job, res_job_valid_o, res_job_ready_i, res_job_o, clk_i, rst_ni)
  `GW_ASSERT(records_no_overflow,
             (count + PTR_W'(push_i[0]) + PTR_W'(push_i[1])) <= PTR_W'(RES_DEPTH) + PTR_W'(pop),
             clk_i, rst_ni)
  `GW_ASSERT(records_push_order, push_i[1] |-> push_i[0], clk_i, rst_ni)

endmodule
