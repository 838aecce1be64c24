// ============================================================================
// gw_sched_pool_check.sv : pending pool occupancy and counting checker
// ============================================================================

module gw_sched_pool_check #(
    parameter  int unsigned SIZE   = gw_pkg::POOL_SIZE,
    parameter  int unsigned RINGS  = gw_pkg::NUM_RINGS,
    parameter  int unsigned RSVD   = gw_pkg::POOL_RSVD,
    localparam int unsigned IDX_W  = $clog2(SIZE),
    localparam int unsigned RING_W = $clog2(RINGS),
    localparam int unsigned CNT_W  = $clog2(SIZE + 1)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          alloc_i,
    input logic [RING_W-1:0]             alloc_ring_i,
    input logic [ IDX_W-1:0]             alloc_idx_i,
    input logic [  SIZE-1:0]             release_i,
    input logic [  SIZE-1:0]             valid_i,
    input logic [  SIZE-1:0][RING_W-1:0] ring_i,
    input logic [ RINGS-1:0]             credit_i,
    input logic [ CNT_W-1:0]             count_i,
    input logic [ RINGS-1:0][ CNT_W-1:0] ring_count_i,
    input logic [ CNT_W-1:0]             shared_used_i,
    input logic                          active_i
);

  // --------------------------------------------------------------------------
  // Counts
  // --------------------------------------------------------------------------

  logic [CNT_W-1:0]            live;
  logic [CNT_W-1:0]            ring_sum;
  logic [RINGS-1:0][CNT_W-1:0] gone;
  logic [RINGS-1:0][CNT_W-1:0] count_next_q;
  logic                        count_next_valid_q;

  always_comb begin
    live     = '0;
    ring_sum = '0;
    for (int e = 0; e < SIZE; e++) live = live + CNT_W'(valid_i[e]);
    for (int r = 0; r < RINGS; r++) begin
      ring_sum = ring_sum + ring_count_i[r];
      gone[r]  = '0;
      for (int e = 0; e < SIZE; e++) begin
        if (release_i[e] && (ring_i[e] == RING_W'(r))) gone[r] = gone[r] + CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_next_valid_q <= 1'b0;
      count_next_q       <= '0;
    end else begin
      count_next_valid_q <= 1'b1;
      for (int r = 0; r < RINGS; r++) begin
        count_next_q[r] <= ring_count_i[r] - gone[r] +
            CNT_W'(alloc_i && (alloc_ring_i == RING_W'(r)));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Watched descriptor
  // --------------------------------------------------------------------------

  // One accepted descriptor at a time is followed through the pool, as in the
  // proof harness. A new one is picked by a free-running LFSR once the last
  // one has left, so that every entry gets watched over a long run.
  logic [    15:0] pick_q;
  logic [SIZE-1:0] holds_q;
  logic            watch_q;
  logic [     1:0] left_q;
  logic            take;
  logic [SIZE-1:0] hit;

  assign take = alloc_i && !watch_q && pick_q[0];
  assign hit  = release_i & holds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q  <= 16'hace1;
      holds_q <= '0;
      watch_q <= 1'b0;
      left_q  <= '0;
    end else begin
      pick_q <= {pick_q[14:0], pick_q[15] ^ pick_q[13] ^ pick_q[12] ^ pick_q[10]};
      if (take) begin
        watch_q              <= 1'b1;
        left_q               <= '0;
        holds_q              <= '0;
        holds_q[alloc_idx_i] <= 1'b1;
      end else if (hit != '0) begin
        holds_q <= holds_q & ~release_i;
        left_q  <= left_q + 2'd1;
      end else if (watch_q && (holds_q == '0)) begin
        watch_q <= 1'b0;
      end
    end
  end

  // next live set from the current one
  logic [SIZE-1:0] valid_next_q;
  logic            valid_next_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_next_q    <= '0;
      valid_next_ok_q <= 1'b0;
    end else begin
      valid_next_ok_q <= 1'b1;
      valid_next_q    <= valid_i & ~release_i;
      if (alloc_i) valid_next_q[alloc_idx_i] <= 1'b1;
    end
  end

  logic counts_ok;
  logic step_ok;
  logic reserve_ok;

  always_comb begin
    counts_ok  = (count_i == live) && (ring_sum == count_i);
    step_ok    = 1'b1;
    reserve_ok = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      if (gone[r] > ring_count_i[r]) step_ok = 1'b0;
      if (count_next_valid_q && (ring_count_i[r] != count_next_q[r])) step_ok = 1'b0;
      if (active_i && (ring_count_i[r] < CNT_W'(RSVD)) && !credit_i[r]) reserve_ok = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  pool_lost_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !valid_i[alloc_idx_i])
  else $error("%m: descriptor accepted onto a live entry");
  pool_counts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counts_ok)
  else $error("%m: occupancy or ring counts differ from the live entries");
  pool_count_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_ok)
  else $error("%m: ring count did not move by its allocation less its releases");
  pool_watch_one_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(holds_q))
  else $error("%m: watched descriptor held by more than one entry");
  pool_watch_live_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (holds_q & ~valid_i) == '0)
  else $error("%m: watched descriptor lost before it left");
  pool_watch_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (left_q <= 2'd1) && ((left_q == '0) || (holds_q == '0)))
  else $error("%m: watched descriptor left more than once");
  pool_watch_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (watch_q && (left_q == '0)) |-> $onehot(
      holds_q & valid_i
  ))
  else $error("%m: watched descriptor not held by exactly one live entry");
  pool_valid_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_next_ok_q |-> (valid_i == valid_next_q))
  else $error("%m: live entries changed other than by allocation and release");
  pool_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (credit_i != '0) |-> (count_i < CNT_W'(SIZE)))
  else $error("%m: credit without a free entry");
  pool_shared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shared_used_i <= CNT_W'(SIZE - RINGS * RSVD))
  else $error("%m: shared part overdrawn");
  pool_reserve_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_ok)
  else $error("%m: ring below its reservation without credit");

endmodule
