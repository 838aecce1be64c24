// ============================================================================
// gw_sched_queue_check.sv : core start queue order checker
// ============================================================================

module gw_sched_queue_check #(
    parameter  int unsigned DEPTH      = gw_pkg::JOB_SLOTS,
    parameter  int unsigned TIME_W     = gw_pkg::CYCLE_W,
    parameter  int unsigned DATA_W     = 1,
    parameter  int unsigned START_LEAD = 1,
    localparam int unsigned PTR_W      = $clog2(DEPTH) + 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [TIME_W-1:0]             cycle_i,
    input logic [       1:0]             push_i,
    input logic [       1:0][TIME_W-1:0] push_start_i,
    input logic [       1:0][DATA_W-1:0] push_data_i,
    input logic [ PTR_W-1:0]             count_i,
    input logic                          start_i,
    input logic [DATA_W-1:0]             start_data_i,
    input logic                          done_i,
    input logic                          running_i,
    input logic [DATA_W-1:0]             done_data_i
);

  // The reference holds four times the depth, so that an overfilled queue
  // shows up as a count mismatch instead of wrapping the reference.
  localparam int unsigned REF_W = PTR_W + 2;
  localparam int unsigned REF = 1 << REF_W;
  localparam int unsigned WINDOW = 1 << (TIME_W - 1);

  // --------------------------------------------------------------------------
  // Reference order
  // --------------------------------------------------------------------------

  logic [   REF-1:0][TIME_W-1:0] start_of_q;
  logic [   REF-1:0][DATA_W-1:0] data_of_q;
  logic [ REF_W-1:0]             pushed_q;
  logic [ REF_W-1:0]             started_q;
  logic [ REF_W-1:0]             retired_q;
  logic [ REF_W-1:0]             waiting;
  logic [ REF_W-1:0]             admitted;
  logic [TIME_W-1:0]             head_start;
  logic [TIME_W-1:0]             head_launch;
  logic [DATA_W-1:0]             head_data;
  logic [DATA_W-1:0]             oldest_data;

  assign waiting     = pushed_q - started_q;
  assign admitted    = pushed_q - retired_q;
  assign head_start  = start_of_q[started_q];
  assign head_launch = head_start - TIME_W'(START_LEAD);
  assign head_data   = data_of_q[started_q];
  assign oldest_data = data_of_q[retired_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q  <= '0;
      started_q <= '0;
      retired_q <= '0;
    end else begin
      pushed_q <= pushed_q + REF_W'(push_i[0]) + REF_W'(push_i[1]);
      if (start_i) started_q <= started_q + REF_W'(1);
      if (done_i) retired_q <= retired_q + REF_W'(1);
    end
  end

  // Lane 1 only pushes together with lane 0, which the queue asserts.
  always_ff @(posedge clk_i) begin
    if (push_i[0]) begin
      start_of_q[pushed_q] <= push_start_i[0];
      data_of_q[pushed_q]  <= push_data_i[0];
    end
    if (push_i[1]) begin
      start_of_q[pushed_q+REF_W'(push_i[0])] <= push_start_i[1];
      data_of_q[pushed_q+REF_W'(push_i[0])]  <= push_data_i[1];
    end
  end

  function automatic logic ahead(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] diff;
    diff = a - b;
    return (diff != '0) && (diff < TIME_W'(WINDOW));
  endfunction

  // the oldest waiting job still lies ahead, or is launched now
  logic on_time;

  assign on_time = ahead(head_launch, cycle_i) || (start_i && (cycle_i == head_launch));

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  queue_start_oldest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> ((waiting != '0) && (start_data_i == head_data)))
  else $error("%m: start is not the oldest waiting job");
  queue_start_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (cycle_i == head_launch))
  else $error("%m: job launched outside the cycle ahead of its start");
  queue_start_late_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting != '0) |-> on_time)
  else $error("%m: waiting job left behind its launch cycle");
  queue_done_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_i |-> ((started_q != retired_q) && (done_data_i == oldest_data)))
  else $error("%m: job finished out of order or before its start");
  queue_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (admitted <= REF_W'(DEPTH)) && (count_i == PTR_W'(admitted)))
  else $error("%m: count differs from the admitted jobs");
  queue_running_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    running_i == ((started_q != retired_q) || start_i))
  else $error("%m: running flag differs from the started jobs");

endmodule
