// ============================================================================
// gw_sched_queue_formal.sv : proof harness of a core start queue
// ============================================================================

module gw_sched_queue_formal #(
    parameter int unsigned TIME_W     = 6,
    parameter int unsigned START_LEAD = 1
) (
    input logic                          clk,
    input logic [TIME_W-1:0]             first_cycle,
    input logic [       1:0]             offer,
    input logic [       1:0][TIME_W-1:0] offer_start,
    input logic                          finish
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned ID_W = 3;
  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned WINDOW = 1 << (TIME_W - 1);

  logic                          rst_n = 1'b0;
  logic [TIME_W-1:0]             cycle;

  logic [       1:0]             push;
  logic [       1:0][TIME_W-1:0] push_start;
  logic [       1:0][  ID_W-1:0] push_id;
  logic [ PTR_W-1:0]             count;
  logic                          start;
  logic [  ID_W-1:0]             start_id;
  logic                          running;
  logic                          done;
  logic [  ID_W-1:0]             done_id;

  // the count starts anywhere and then steps by one
  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    cycle <= rst_n ? cycle + TIME_W'(1) : first_cycle;
  end

  // --------------------------------------------------------------------------
  // Admissions as the scheduler makes them
  // --------------------------------------------------------------------------

  // Starts lie START_LEAD + 2 to WINDOW - 1 cycles ahead and each is later
  // than the one admitted before it, as the turnaround guarantees.
  logic [TIME_W-1:0] last_start;
  logic [  ID_W-1:0] waiting;
  logic [  ID_W-1:0] pushed;

  function automatic logic ahead(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] diff;
    diff = a - b;
    return (diff != '0) && (diff < TIME_W'(WINDOW));
  endfunction

  always_comb begin
    push[0] = rst_n && offer[0] && (count < PTR_W'(DEPTH)) &&
        ahead(offer_start[0], cycle + TIME_W'(START_LEAD + 1)) &&
        ((waiting == '0) || ahead(offer_start[0], last_start));
    push[1] = push[0] && offer[1] && (count + PTR_W'(1) < PTR_W'(DEPTH)) &&
        ahead(offer_start[1], offer_start[0]) &&
        ahead(offer_start[1], cycle + TIME_W'(START_LEAD + 1));
    push_start = offer_start;
    push_id[0] = pushed;
    push_id[1] = pushed + ID_W'(1);
  end

  assign done = rst_n && finish && running;

  gw_sched_core_queue #(
      .DEPTH     (DEPTH),
      .TIME_W    (TIME_W),
      .DATA_W    (ID_W),
      .START_LEAD(START_LEAD)
  ) u_queue (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cycle_i     (cycle),
      .push_i      (push),
      .push_start_i(push_start),
      .push_data_i (push_id),
      .count_o     (count),
      .start_o     (start),
      .start_data_o(start_id),
      .done_i      (done),
      .running_o   (running),
      .done_data_o (done_id)
  );

  // --------------------------------------------------------------------------
  // Reference order
  // --------------------------------------------------------------------------

  logic [     ID_W-1:0]             started;
  logic [     ID_W-1:0]             retired;
  logic [(1<<ID_W)-1:0][TIME_W-1:0] start_of;

  assign waiting = pushed - started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed  <= '0;
      started <= '0;
      retired <= '0;
    end else begin
      if (push[0]) start_of[pushed] <= push_start[0];
      if (push[1]) start_of[pushed+ID_W'(1)] <= push_start[1];
      pushed <= pushed + ID_W'(push[0]) + ID_W'(push[1]);
      if (push[0]) last_start <= push[1] ? push_start[1] : push_start[0];
      if (start) started <= started + ID_W'(1);
      if (done) retired <= retired + ID_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // every start is the oldest admitted job, START_LEAD cycles ahead
      assert (!start || (waiting != '0));
      assert (!start || (start_id == started));
      assert (!start || (cycle == start_of[started] - TIME_W'(START_LEAD)));
      // a waiting job is never left behind its launch cycle
      assert ((waiting == '0) || ahead(
          start_of[started] - TIME_W'(START_LEAD), cycle
      ) || (start && (cycle == start_of[started] - TIME_W'(START_LEAD))));
      // jobs finish in order, each once
      assert (!done || (done_id == retired));
      assert ((pushed - retired) <= ID_W'(DEPTH));
      assert ((started - retired) <= (pushed - retired));
      assert (count == PTR_W'(pushed - retired));
      assert (running == (started != retired) || start);
    end
  end

  // Internal state tied to the reference, so that induction needs no long
  // unrolling.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (PTR_W'(u_queue.wr_q - u_queue.rd_q) == PTR_W'(pushed - retired));
      assert (PTR_W'(u_queue.next_q - u_queue.rd_q) == PTR_W'(started - retired + ID_W'(start)));
      assert (u_queue.start_q == start);
      for (int k = 0; k < DEPTH; k++) begin
        if (PTR_W'(k) < PTR_W'(u_queue.wr_q - u_queue.rd_q)) begin
          assert (u_queue.data_q[(u_queue.rd_q+PTR_W'(k))%DEPTH] == retired + ID_W'(k));
          assert (u_queue.launch_at_q[(u_queue.rd_q + PTR_W'(k)) % DEPTH] ==
                  start_of[retired + ID_W'(k)] - TIME_W'(START_LEAD + 1));
        end
      end
      assert (!start || (u_queue.start_data_q == started));
      assert ((waiting == '0) || (last_start == start_of[pushed-ID_W'(1)]));
      if (waiting > ID_W'(1)) assert (ahead(start_of[pushed-ID_W'(1)], start_of[started]));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) cover (done && (retired == ID_W'(3)));
  end

endmodule
