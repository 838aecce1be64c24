// ============================================================================
// gw_sched_pool_formal.sv : proof harness of the pending pool
// ============================================================================

module gw_sched_pool_formal #(
    parameter  int unsigned SIZE   = 4,
    parameter  int unsigned RINGS  = 2,
    parameter  int unsigned RSVD   = 1,
    parameter  int unsigned COUNTS = 0,
    localparam int unsigned RING_W = $clog2(RINGS)
) (
    input logic              clk,
    input logic              offer,
    input logic [RING_W-1:0] offer_ring,
    input logic [  SIZE-1:0] leave,
    input logic              choose
);

  localparam int unsigned IDX_W = $clog2(SIZE);
  localparam int unsigned CNT_W = $clog2(SIZE + 1);

  logic                        rst_n = 1'b0;

  logic                        alloc;
  logic [IDX_W-1:0]            alloc_idx;
  logic [ SIZE-1:0]            valid;
  logic [RINGS-1:0]            credit;
  logic [CNT_W-1:0]            count;
  logic [RINGS-1:0][CNT_W-1:0] ring_count;
  logic [ SIZE-1:0]            release_vec;

  logic                        settled = 1'b0;

  always_ff @(posedge clk) begin
    rst_n   <= 1'b1;
    settled <= rst_n;
  end

  // descriptors are only handed over with credit, and only live entries leave
  assign alloc       = rst_n && offer && credit[offer_ring];
  assign release_vec = rst_n ? (leave & valid) : '0;

  gw_sched_pool #(
      .SIZE (SIZE),
      .RINGS(RINGS),
      .RSVD (RSVD)
  ) u_pool (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .alloc_i     (alloc),
      .alloc_ring_i(offer_ring),
      .alloc_idx_o (alloc_idx),
      .release_i   (release_vec),
      .valid_o     (valid),
      .credit_o    (credit),
      .count_o     (count),
      .ring_count_o(ring_count)
  );

  // --------------------------------------------------------------------------
  // Watched descriptor
  // --------------------------------------------------------------------------

  // One accepted descriptor, chosen freely, is followed through the pool.
  logic            watch_in;
  logic [     1:0] watch_out;
  logic [SIZE-1:0] holds;
  logic            take;

  assign take = alloc && choose && !watch_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_in  <= 1'b0;
      watch_out <= '0;
      holds     <= '0;
    end else begin
      if (take) begin
        watch_in         <= 1'b1;
        holds[alloc_idx] <= 1'b1;
      end
      if ((release_vec & holds) != '0) begin
        watch_out <= watch_out + 2'd1;
        holds     <= holds & ~release_vec;
      end
    end
  end

  function automatic int unsigned ones(input logic [SIZE-1:0] bits);
    int unsigned total;
    total = 0;
    for (int e = 0; e < SIZE; e++) total += bits[e];
    return total;
  endfunction

  function automatic logic [CNT_W-1:0] ring_total(input logic [RINGS-1:0][CNT_W-1:0] counts);
    logic [CNT_W-1:0] total;
    total = '0;
    for (int r = 0; r < RINGS; r++) total += counts[r];
    return total;
  endfunction

  // --------------------------------------------------------------------------
  // Counting facts
  // --------------------------------------------------------------------------

  // A ring count moves by its allocation less its releases, and the ring
  // counts add up to the occupancy. Both hold because every count is a
  // population count over the valid entries, each entry carrying exactly one
  // ring. COUNTS = 1 assumes the two facts and COUNTS = 2 proves them
  // directly. At 16 entries COUNTS = 4 proves them for each group of four
  // entries and COUNTS = 3 proves the whole-pool facts from the group facts.
  // A step is only claimed for an allocation onto a free entry, which the
  // COUNTS = 1 proof establishes as "nothing lost".
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = SIZE / GROUP;

  // Group counts and their sum are added in the order of the pool's adder
  // tree, so that the group sums meet the pool's own count nodes.
  function automatic logic [CNT_W-1:0] group_ones(input logic [SIZE-1:0] bits, input int group);
    return (CNT_W'(bits[GROUP*group]) + CNT_W'(bits[GROUP*group+1])) +
        (CNT_W'(bits[GROUP*group+2]) + CNT_W'(bits[GROUP*group+3]));
  endfunction

  function automatic logic [CNT_W-1:0] group_sum(input logic [GROUPS-1:0][CNT_W-1:0] groups);
    logic [CNT_W-1:0] level[GROUPS];
    for (int g = 0; g < GROUPS; g++) level[g] = groups[g];
    for (int step = 1; step < GROUPS; step = step * 2) begin
      for (int g = 0; g + step < GROUPS; g = g + 2 * step) level[g] = level[g] + level[g+step];
    end
    return level[0];
  endfunction

  logic                                     clean;
  logic                                     clean_q = 1'b0;
  logic [ RINGS-1:0][GROUPS-1:0][CNT_W-1:0] held_g;
  logic [ RINGS-1:0][GROUPS-1:0][CNT_W-1:0] left_g;
  logic [ RINGS-1:0][GROUPS-1:0][CNT_W-1:0] add_g;
  logic [ RINGS-1:0][GROUPS-1:0][CNT_W-1:0] next_g;
  logic [GROUPS-1:0][ CNT_W-1:0]            live_g;
  logic [ RINGS-1:0][ CNT_W-1:0]            gone;

  assign clean = !alloc || !valid[alloc_idx];

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      logic [SIZE-1:0] on_now;
      logic [SIZE-1:0] on_left;
      logic [SIZE-1:0] on_add;
      logic [SIZE-1:0] on_next;
      for (int e = 0; e < SIZE; e++) begin
        on_now[e]  = valid[e] && (u_pool.ring_q[e] == RING_W'(r));
        on_left[e] = release_vec[e] && (u_pool.ring_q[e] == RING_W'(r));
        on_add[e]  = alloc && u_pool.alloc_onehot[e] && (offer_ring == RING_W'(r));
        on_next[e] = u_pool.valid_d[e] && (u_pool.ring_d[e] == RING_W'(r));
      end
      for (int g = 0; g < GROUPS; g++) begin
        held_g[r][g] = group_ones(on_now, g);
        left_g[r][g] = group_ones(on_left, g);
        add_g[r][g]  = group_ones(on_add, g);
        next_g[r][g] = group_ones(on_next, g);
      end
      gone[r] = group_sum(left_g[r]);
    end
    for (int g = 0; g < GROUPS; g++) live_g[g] = group_ones(valid, g);
  end

  logic group_ok;
  logic group_step_ok;

  always_comb begin
    group_ok      = 1'b1;
    group_step_ok = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      logic [CNT_W-1:0] rings;
      rings = '0;
      for (int r = 0; r < RINGS; r++) begin
        rings = rings + held_g[r][g];
        if (left_g[r][g] > held_g[r][g]) group_ok = 1'b0;
        if (next_g[r][g] != held_g[r][g] - left_g[r][g] + add_g[r][g]) group_step_ok = 1'b0;
      end
      if (rings != live_g[g]) group_ok = 1'b0;
    end
    for (int r = 0; r < RINGS; r++) begin
      if (group_sum(add_g[r]) != CNT_W'(alloc && (offer_ring == RING_W'(r)))) group_step_ok = 1'b0;
    end
  end

  logic [RINGS-1:0][CNT_W-1:0] count_next_q;
  logic                        count_next_valid_q = 1'b0;

  always_ff @(posedge clk) begin
    count_next_valid_q <= rst_n;
    clean_q            <= clean;
    for (int r = 0; r < RINGS; r++) begin
      count_next_q[r] <= ring_count[r] - gone[r] + CNT_W'(alloc && (offer_ring == RING_W'(r)));
    end
  end

  logic counts_ok;

  always_comb begin
    counts_ok = (ring_total(ring_count) == count);
    for (int r = 0; r < RINGS; r++) begin
      if (gone[r] > ring_count[r]) counts_ok = 1'b0;
      if (count_next_valid_q && clean_q && (ring_count[r] != count_next_q[r])) counts_ok = 1'b0;
    end
  end

  if (COUNTS == 1) begin : g_counts_assumed
    always_comb begin
      if (rst_n) assume (counts_ok);
    end
  end else if (COUNTS == 2) begin : g_counts_proven
    always_ff @(posedge clk) begin
      if (rst_n) assert (counts_ok);
    end
  end else if (COUNTS == 3) begin : g_counts_from_groups
    always_comb begin
      if (rst_n) begin
        assume (group_ok);
        if (clean) assume (group_step_ok);
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) assert (counts_ok);
    end
  end else if (COUNTS == 4) begin : g_counts_groups
    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert (group_ok);
        if (clean) assert (group_step_ok);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n && (COUNTS < 3)) begin
      // nothing lost: an accepted descriptor never lands on a live entry
      assert (!alloc || !valid[alloc_idx]);
      // nothing duplicated: the watched descriptor leaves at most once
      assert (watch_out <= 2'd1);
      assert (watch_in || (watch_out == '0));
      assert (ones(holds) <= 1);
      assert (!watch_in || (watch_out != '0) || (ones(holds & valid) == 1));
      assert ((holds & ~valid) == '0);
      assert (watch_in || (holds == '0));
      assert ((watch_out == '0) || (holds == '0));
      // occupancy and reservation
      assert (count == CNT_W'(ones(valid)));
      assert (ring_total(ring_count) == count);
      assert ((credit == '0) || (count < CNT_W'(SIZE)));
      assert (u_pool.shared_used <= CNT_W'(SIZE - RINGS * RSVD));
      assert (!settled || u_pool.active_q);
      for (int r = 0; r < RINGS; r++) begin
        assert (!settled || (ring_count[r] >= CNT_W'(RSVD)) || credit[r]);
      end
    end
  end

  // a watched descriptor that has been taken can still be released
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (watch_out == 2'd1);
      cover (count == CNT_W'(SIZE));
    end
  end

endmodule
