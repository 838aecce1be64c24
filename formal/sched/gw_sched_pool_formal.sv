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
  // ring. COUNTS = 1 assumes the two facts and COUNTS = 2 proves them.
  logic [RINGS-1:0][CNT_W-1:0] count_next_q;
  logic                        count_next_valid_q = 1'b0;
  logic [RINGS-1:0][CNT_W-1:0] gone;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      gone[r] = '0;
      for (int e = 0; e < SIZE; e++) begin
        if (release_vec[e] && (u_pool.ring_q[e] == RING_W'(r))) gone[r] = gone[r] + CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    count_next_valid_q <= rst_n;
    for (int r = 0; r < RINGS; r++) begin
      count_next_q[r] <= ring_count[r] - gone[r] + CNT_W'(alloc && (offer_ring == RING_W'(r)));
    end
  end

  if (COUNTS == 1) begin : g_counts_assumed
    always_comb begin
      if (rst_n) begin
        assume (ring_total(ring_count) == count);
        for (int r = 0; r < RINGS; r++) begin
          assume (gone[r] <= ring_count[r]);
          if (count_next_valid_q) assume (ring_count[r] == count_next_q[r]);
        end
      end
    end
  end else if (COUNTS == 2) begin : g_counts_proven
    always_ff @(posedge clk) begin
      if (rst_n) begin
        for (int r = 0; r < RINGS; r++) begin
          assert (gone[r] <= ring_count[r]);
          if (count_next_valid_q) assert (ring_count[r] == count_next_q[r]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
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
