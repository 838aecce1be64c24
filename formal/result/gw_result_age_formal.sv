// ============================================================================
// gw_result_age_formal.sv : proof harness of the result age order
// ============================================================================

module gw_result_age_formal #(
    parameter int unsigned NUM_SRC = 11,
    parameter int unsigned RUN_W   = 3
) (
    input logic               clk,
    input logic [NUM_SRC-1:0] ready
);

  localparam int unsigned NUM_PAIRS = NUM_SRC * (NUM_SRC - 1) / 2;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  function automatic int unsigned pair_of(input int unsigned lower, input int unsigned upper);
    return lower * NUM_SRC - lower * (lower + 1) / 2 + upper - lower - 1;
  endfunction

  logic               rst_n = 1'b0;
  logic [NUM_SRC-1:0] oldest;

  always_ff @(posedge clk) rst_n <= 1'b1;

  gw_result_age #(
      .NUM_SRC(NUM_SRC)
  ) u_age (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .ready_i (ready),
      .oldest_o(oldest)
  );

  // --------------------------------------------------------------------------
  // Reference order
  // --------------------------------------------------------------------------

  // run_q counts the cycles each source has been ready without a break,
  // saturating at RUN_MAX. A longer run is older and equal runs go by index.
  // Two saturated runs keep the order they had when the later one reached
  // RUN_MAX, which order_q holds.
  logic [  NUM_SRC-1:0][RUN_W-1:0] run_q;
  logic [NUM_PAIRS-1:0]            order_q;
  logic [NUM_PAIRS-1:0]            order_d;

  for (genvar lower = 0; lower < NUM_SRC; lower++) begin : g_lower
    for (genvar upper = lower + 1; upper < NUM_SRC; upper++) begin : g_upper
      localparam int unsigned PAIR = pair_of(lower, upper);
      assign order_d[PAIR] = ((run_q[lower] == RUN_MAX) && (run_q[upper] == RUN_MAX)) ?
          order_q[PAIR] : (run_q[lower] >= run_q[upper]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q   <= '0;
      order_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (!ready[s]) run_q[s] <= '0;
        else if (run_q[s] != RUN_MAX) run_q[s] <= run_q[s] + 1'b1;
      end
      order_q <= order_d;
    end
  end

  function automatic logic precedes(input int unsigned first, input int unsigned second);
    if (first < second) return order_d[pair_of(first, second)];
    return !order_d[pair_of(second, first)];
  endfunction

  function automatic logic stored_precedes(input int unsigned first, input int unsigned second);
    if (first < second) return u_age.lower_first_q[pair_of(first, second)];
    return !u_age.lower_first_q[pair_of(second, first)];
  endfunction

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      // at most one pick, one whenever a source is ready
      assert ((oldest & (oldest - 1'b1)) == '0);
      assert ((ready == '0) || (oldest != '0));

      // the pick is the oldest ready source
      for (int s = 0; s < NUM_SRC; s++) begin
        if (oldest[s]) begin
          assert (ready[s]);
          for (int o = 0; o < NUM_SRC; o++) begin
            if ((o != s) && ready[o]) assert (precedes(s, o));
          end
        end
      end

      // stored state against the reference
      for (int s = 0; s < NUM_SRC; s++) assert (u_age.present_q[s] == (run_q[s] != '0));
      for (int lower = 0; lower < NUM_SRC; lower++) begin
        for (int upper = lower + 1; upper < NUM_SRC; upper++) begin
          if (u_age.present_q[lower] && u_age.present_q[upper]) begin
            assert (u_age.lower_first_q[pair_of(lower, upper)] == order_q[pair_of(lower, upper)]);
          end
        end
      end

      // transitive stored order
      for (int a = 0; a < NUM_SRC; a++) begin
        for (int b = 0; b < NUM_SRC; b++) begin
          for (int c = 0; c < NUM_SRC; c++) begin
            if ((a != b) && (b != c) && (a != c) && u_age.present_q[a] && u_age.present_q[b] &&
                u_age.present_q[c]) begin
              if (stored_precedes(a, b) && stored_precedes(b, c)) assert (stored_precedes(a, c));
            end
          end
        end
      end
    end
  end

endmodule
