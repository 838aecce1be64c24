// ============================================================================
// gw_sched_pool.sv : pending pool occupancy and ring reservation
// ============================================================================

module gw_sched_pool #(
    parameter  int unsigned SIZE   = gw_pkg::POOL_SIZE,
    parameter  int unsigned RINGS  = gw_pkg::NUM_RINGS,
    parameter  int unsigned RSVD   = gw_pkg::POOL_RSVD,
    localparam int unsigned IDX_W  = $clog2(SIZE),
    localparam int unsigned RING_W = $clog2(RINGS),
    localparam int unsigned CNT_W  = $clog2(SIZE + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         alloc_i,
    input  logic [RING_W-1:0]            alloc_ring_i,
    output logic [ IDX_W-1:0]            alloc_idx_o,
    input  logic [  SIZE-1:0]            release_i,
    output logic [  SIZE-1:0]            valid_o,
    output logic [ RINGS-1:0]            credit_o,
    output logic [ CNT_W-1:0]            count_o,
    output logic [ RINGS-1:0][CNT_W-1:0] ring_count_o
);

  `include "gw_assert.svh"

  localparam int unsigned SHARED = SIZE - RINGS * RSVD;

  logic [ SIZE-1:0]             valid_q;
  logic [ SIZE-1:0][RING_W-1:0] ring_q;
  logic                         active_q;
  logic [RINGS-1:0][ CNT_W-1:0] ring_count;
  logic [CNT_W-1:0]             shared_used;
  logic [CNT_W-1:0]             total;
  logic [ SIZE-1:0]             alloc_onehot;
  logic [ SIZE-1:0]             valid_d;
  logic [ SIZE-1:0][RING_W-1:0] ring_d;
  logic [RINGS-1:0]             credit_d;
  logic [RINGS-1:0]             credit_q;
  logic [CNT_W-1:0]             total_q;

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------

  // Counts are adder trees over the entries. A running sum over the entries
  // would chain one increment per entry in front of the credit.
  function automatic logic [CNT_W-1:0] count_ones(input logic [SIZE-1:0] bits);
    logic [CNT_W-1:0] level[SIZE];
    for (int e = 0; e < SIZE; e++) level[e] = CNT_W'(bits[e]);
    for (int step = 1; step < SIZE; step = step * 2) begin
      for (int e = 0; e + step < SIZE; e = e + 2 * step) level[e] = level[e] + level[e+step];
    end
    return level[0];
  endfunction

  function automatic logic [RINGS-1:0][CNT_W-1:0] ring_counts(
      input logic [SIZE-1:0] valid, input logic [SIZE-1:0][RING_W-1:0] ring);
    logic [RINGS-1:0][CNT_W-1:0] counts;
    for (int r = 0; r < RINGS; r++) begin
      logic [SIZE-1:0] on_ring;
      for (int e = 0; e < SIZE; e++) on_ring[e] = valid[e] && (ring[e] == RING_W'(r));
      counts[r] = count_ones(on_ring);
    end
    return counts;
  endfunction

  function automatic logic [CNT_W-1:0] shared_of(input logic [RINGS-1:0][CNT_W-1:0] counts);
    logic [CNT_W-1:0] used;
    used = '0;
    for (int r = 0; r < RINGS; r++) begin
      if (counts[r] > CNT_W'(RSVD)) used = used + counts[r] - CNT_W'(RSVD);
    end
    return used;
  endfunction

  always_comb begin
    ring_count  = ring_counts(valid_q, ring_q);
    shared_used = shared_of(ring_count);
    total       = count_ones(valid_q);
  end

  // A ring inside its own reservation always has credit, and the shared
  // part is only handed out while some of it is left. Credit and count are
  // taken from the next state and registered, so they leave the unit from
  // flops with the same values as the current state would give.
  always_comb begin
    logic [RINGS-1:0][CNT_W-1:0] counts;
    logic [CNT_W-1:0]            used;
    counts = ring_counts(valid_d, ring_d);
    used   = shared_of(counts);
    for (int r = 0; r < RINGS; r++) begin
      credit_d[r] = (counts[r] < CNT_W'(RSVD)) || (used < CNT_W'(SHARED));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      total_q  <= '0;
    end else begin
      credit_q <= credit_d;
      total_q  <= count_ones(valid_d);
    end
  end

  assign credit_o     = active_q ? credit_q : '0;
  assign count_o      = total_q;
  assign ring_count_o = ring_count;
  assign valid_o      = valid_q;

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------

  always_comb begin
    alloc_onehot = ~valid_q & (valid_q + SIZE'(1));
    alloc_idx_o  = '0;
    for (int e = 0; e < SIZE; e++) begin
      if (alloc_onehot[e]) alloc_idx_o = IDX_W'(e);
    end
  end

  always_comb begin
    valid_d = (valid_q & ~release_i) | (alloc_i ? alloc_onehot : '0);
    ring_d  = ring_q;
    if (alloc_i) ring_d[alloc_idx_o] = alloc_ring_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      ring_q   <= '0;
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      valid_q  <= valid_d;
      ring_q   <= ring_d;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT(pool_alloc_credit, alloc_i |-> credit_o[alloc_ring_i], clk_i, rst_ni)
  `GW_ASSERT(pool_alloc_free, alloc_i |-> (alloc_onehot != '0), clk_i, rst_ni)
  `GW_ASSERT(pool_release_valid, (release_i & ~valid_q) == '0, clk_i, rst_ni)
  `GW_ASSERT(pool_credit_room, (credit_o != '0) |-> (total < CNT_W'(SIZE)), clk_i, rst_ni)
  `GW_ASSERT(pool_shared_bound, shared_used <= CNT_W'(SHARED), clk_i, rst_ni)
  `GW_ASSERT_ONEHOT0(pool_alloc_onehot, alloc_onehot, clk_i, rst_ni)
  `GW_ASSERT_KNOWN(pool_valid_known, valid_q, clk_i, rst_ni)
  `GW_ASSERT(pool_count_state, total_q == total, clk_i, rst_ni)

  for (genvar r = 0; r < RINGS; r++) begin : g_ring_assert
    `GW_ASSERT(pool_credit_state,
               active_q |-> (credit_q[r] == ((ring_count[r] < CNT_W'(RSVD)) || (shared_used < CNT_W'(SHARED)))),
               clk_i, rst_ni)
  end

  // The occupancy and the tag reader counts, which include one arriving job,
  // are 5 bits wide.
  if ((RSVD < 1) || (SIZE < RINGS * RSVD) || (SIZE > 30)) begin : g_param_check
    $error("gw_sched_pool: SIZE must lie from RINGS * RSVD to 30, with RSVD at least 1");
  end

endmodule
