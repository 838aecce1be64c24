// ============================================================================
// gw_result_age.sv : oldest ready source of the result writer
// ============================================================================

`include "gw_assert.svh"

module gw_result_age #(
    parameter int unsigned NUM_SRC = 8
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [NUM_SRC-1:0] ready_i,
    output logic [NUM_SRC-1:0] oldest_o
);

  localparam int unsigned NUM_PAIRS = NUM_SRC * (NUM_SRC - 1) / 2;

  // The pair vector has no bit below two sources.
  if (NUM_SRC < 2) begin : g_param_check
    $error("gw_result_age: NUM_SRC must be at least 2");
  end

  function automatic int unsigned pair_of(input int unsigned lower, input int unsigned upper);
    return lower * NUM_SRC - lower * (lower + 1) / 2 + upper - lower - 1;
  endfunction

  logic [  NUM_SRC-1:0] present_q;
  logic [NUM_PAIRS-1:0] lower_first_q;
  logic [NUM_PAIRS-1:0] lower_first_d;

  // --------------------------------------------------------------------------
  // Pair order
  // --------------------------------------------------------------------------

  // One bit per pair tells whether the lower source is the older one. A
  // source ready in the last cycle is older than one that turns ready now,
  // and two that turn ready together go by index. The bit is rewritten every
  // cycle and read only while both sources stay ready.
  for (genvar lower = 0; lower < NUM_SRC; lower++) begin : g_lower
    for (genvar upper = lower + 1; upper < NUM_SRC; upper++) begin : g_upper
      localparam int unsigned PAIR = pair_of(lower, upper);
      assign lower_first_d[PAIR] = !present_q[upper] || (present_q[lower] && lower_first_q[PAIR]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q     <= '0;
      lower_first_q <= '0;
    end else begin
      present_q     <= ready_i;
      lower_first_q <= lower_first_d;
    end
  end

  // --------------------------------------------------------------------------
  // Oldest ready source
  // --------------------------------------------------------------------------

  for (genvar source = 0; source < NUM_SRC; source++) begin : g_source
    logic [NUM_SRC-1:0] older;
    for (genvar other = 0; other < NUM_SRC; other++) begin : g_other
      if (other < source) begin : g_below
        assign older[other] = ready_i[other] && lower_first_d[pair_of(other, source)];
      end else if (other > source) begin : g_above
        assign older[other] = ready_i[other] && !lower_first_d[pair_of(source, other)];
      end else begin : g_self
        assign older[other] = 1'b0;
      end
    end
    assign oldest_o[source] = ready_i[source] && !(|older);
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_ONEHOT0(a_oldest_single, oldest_o, clk_i, rst_ni)
  `GW_ASSERT(a_oldest_found, (|ready_i) |-> (|oldest_o), clk_i, rst_ni)

endmodule
