// ============================================================================
// gw_sched_core_queue.sv : admitted jobs started at their exact cycle
// ============================================================================

module gw_sched_core_queue #(
    parameter  int unsigned DEPTH      = gw_pkg::JOB_SLOTS,
    parameter  int unsigned TIME_W     = gw_pkg::CYCLE_W,
    parameter  int unsigned DATA_W     = 1,
    parameter  int unsigned START_LEAD = 1,
    localparam int unsigned PTR_W      = $clog2(DEPTH) + 1
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [TIME_W-1:0] cycle_i,

    // admission, up to two jobs in one cycle
    input  logic [      1:0]             push_i,
    input  logic [      1:0][TIME_W-1:0] push_start_i,
    input  logic [      1:0][DATA_W-1:0] push_data_i,
    output logic [PTR_W-1:0]             count_o,

    // start and finish
    output logic              start_o,
    output logic [DATA_W-1:0] start_data_o,
    input  logic              done_i,
    output logic              running_o,
    output logic [DATA_W-1:0] done_data_o
);

  `include "gw_assert.svh"

  localparam int unsigned IDX_W = PTR_W - 1;

  logic [ DEPTH-1:0][TIME_W-1:0] launch_at_q;
  logic [ DEPTH-1:0][DATA_W-1:0] data_q;
  logic [ PTR_W-1:0]             wr_q;
  logic [ PTR_W-1:0]             next_q;
  logic [ PTR_W-1:0]             rd_q;
  logic                          start_q;
  logic [DATA_W-1:0]             start_data_q;
  logic                          pending;
  logic                          launch;
  logic [ PTR_W-1:0]             wr_second;
  logic [       1:0]             push_count;

  // Pointers run over twice the depth, so the depth must be a power of two
  // and the slot is the pointer without its top bit.
  if ((DEPTH < 2) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_depth_check
    $error("gw_sched_core_queue: DEPTH must be a power of two");
  end

  if (START_LEAD > 1) begin : g_lead_check
    $error("gw_sched_core_queue: START_LEAD must be 0 or 1");
  end

  function automatic logic [IDX_W-1:0] slot_of(input logic [PTR_W-1:0] ptr);
    return ptr[IDX_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Start
  // --------------------------------------------------------------------------

  // The compare runs against start - START_LEAD - 1, so the pulse leaves a
  // flop START_LEAD cycles ahead of the start cycle. A decoder core registers
  // its start and takes START_LEAD = 1. The encoder takes 0.
  assign pending = (next_q != wr_q);
  assign launch  = pending && (launch_at_q[slot_of(next_q)] == cycle_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= launch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (launch) start_data_q <= data_q[slot_of(next_q)];
  end

  assign start_o      = start_q;
  assign start_data_o = start_data_q;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  assign push_count   = 2'(push_i[0]) + 2'(push_i[1]);
  assign wr_second    = push_i[0] ? wr_q + PTR_W'(1) : wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q   <= '0;
      next_q <= '0;
      rd_q   <= '0;
    end else begin
      wr_q <= wr_q + PTR_W'(push_count);
      if (launch) next_q <= next_q + PTR_W'(1);
      if (done_i) rd_q <= rd_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i[0]) begin
      launch_at_q[slot_of(wr_q)] <= push_start_i[0] - TIME_W'(START_LEAD + 1);
      data_q[slot_of(wr_q)]      <= push_data_i[0];
    end
    if (push_i[1]) begin
      launch_at_q[slot_of(wr_second)] <= push_start_i[1] - TIME_W'(START_LEAD + 1);
      data_q[slot_of(wr_second)]      <= push_data_i[1];
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign count_o     = wr_q - rd_q;
  assign running_o   = (rd_q != next_q);
  assign done_data_o = data_q[slot_of(rd_q)];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT(queue_no_overflow, (count_o + PTR_W'(push_count)) <= PTR_W'(DEPTH), clk_i, rst_ni)
  `GW_ASSERT(queue_done_started, done_i |-> (rd_q != next_q), clk_i, rst_ni)
  `GW_ASSERT(queue_order, (next_q - rd_q) <= (wr_q - rd_q), clk_i, rst_ni)
  `GW_ASSERT(
      queue_push_future,
      push_i[0] |-> (push_start_i[0] - cycle_i - TIME_W'(START_LEAD + 2) < TIME_W'(1 << (TIME_W - 1))),
      clk_i, rst_ni)
  `GW_ASSERT(queue_head_not_late, pending |-> (launch_at_q[slot_of(next_q
                                  )] - cycle_i < TIME_W'(1 << (TIME_W - 1))), clk_i, rst_ni)
  `GW_ASSERT_KNOWN(queue_start_known, start_q, clk_i, rst_ni)

endmodule
