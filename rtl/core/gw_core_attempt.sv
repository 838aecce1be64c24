// ============================================================================
// gw_core_attempt.sv : list size attempts of one decode job
// ============================================================================

module gw_core_attempt
  import gw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // scheduler start
    input  logic      start_i,
    input  core_job_t job_i,
    output logic      busy_o,

    // attempt start
    output logic      start_o,
    output core_job_t job_o,
    output logic      last_o,

    // attempt end
    input logic done_i,
    input logic retry_i,
    input logic pass_i
);

  `include "gw_assert.svh"

  localparam int unsigned GapW = COST_TURNAROUND - 1;

  if (COST_TURNAROUND < 2) begin : g_gap_check
    $error("gw_core_attempt: the restart gap needs at least two cycles");
  end

  // --------------------------------------------------------------------------
  // Job and attempt registers
  // --------------------------------------------------------------------------

  core_job_t              job_q;
  logic      [LIST_W-1:0] first_size;
  logic      [LIST_W-1:0] list_q;
  logic      [LIST_W-1:0] next_q;
  logic                   last_q;
  logic                   active_q;
  logic      [  GapW-1:0] gap_q;
  logic                   restart_q;

  assign first_size = (job_i.first_list != '0) ? job_i.first_list : job_i.list_size;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q <= job_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q    <= '0;
      next_q    <= '0;
      last_q    <= 1'b1;
      active_q  <= 1'b0;
      gap_q     <= '0;
      restart_q <= 1'b0;
    end else begin
      if (start_i) begin
        list_q <= first_size;
        last_q <= (job_i.first_list == '0);
      end else if (restart_q) begin
        list_q <= next_q;
        last_q <= (next_q == job_q.list_size);
      end

      if (retry_i) begin
        next_q <= next_list(list_q, job_q.list_size);
      end

      if (start_i) begin
        active_q <= 1'b1;
      end else if (done_i) begin
        active_q <= 1'b0;
      end

      gap_q     <= GapW'({gap_q, retry_i});
      restart_q <= gap_q[GapW-1];
    end
  end

  // --------------------------------------------------------------------------
  // Attempt start
  // --------------------------------------------------------------------------

  // Both starts come from flops (start_i is registered in gw_core), so the
  // merge below stays a short flop-to-flop path into the wide enable cone.
  always_comb begin
    if (restart_q) begin
      job_o           = job_q;
      job_o.list_size = next_q;
    end else begin
      job_o           = job_i;
      job_o.list_size = first_size;
    end
  end

  assign start_o = start_i || restart_q;
  assign last_o  = last_q;
  assign busy_o  = start_i || active_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_NEVER(start_in_gap_a, start_i && ((gap_q != '0) || restart_q), clk_i, rst_ni)
  `GW_ASSERT_NEVER(first_list_a,
                   start_i && (job_i.first_list != '0) && (job_i.first_list >= job_i.list_size),
                   clk_i, rst_ni)
  `GW_ASSERT_NEVER(restart_shrink_a, restart_q && (next_q <= list_q), clk_i, rst_ni)
  `GW_ASSERT_NEVER(restart_beyond_a, restart_q && (next_q > job_q.list_size), clk_i, rst_ni)
  `GW_ASSERT_NEVER(retry_last_a, retry_i && (last_q || pass_i || done_i), clk_i, rst_ni)
  `GW_ASSERT_NEVER(done_failed_a, done_i && !pass_i && !last_q, clk_i, rst_ni)
  `GW_ASSERT_NEVER(end_idle_a, (done_i || retry_i) && !active_q, clk_i, rst_ni)
  `GW_ASSERT_NEVER(end_in_gap_a, (done_i || retry_i) && ((gap_q != '0) || restart_q), clk_i, rst_ni)
  `GW_ASSERT_KNOWN(start_known_a, start_o, clk_i, rst_ni)
  `GW_COVER(restart_c, restart_q, clk_i, rst_ni)
  `GW_COVER(late_pass_c,
            done_i && pass_i && (job_q.first_list != '0) && (list_q != job_q.first_list), clk_i,
            rst_ni)

`ifndef SYNTHESIS
  // A job holds the core until 4 cycles after its final done, so the
  // scheduler may start the next one in the cycle done + 4 at the earliest.
  logic [     GapW-1:0] turnaround_q;
  logic [ATTEMPT_W-1:0] attempts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turnaround_q <= '0;
      attempts_q   <= '0;
    end else begin
      turnaround_q <= GapW'({turnaround_q, done_i});
      if (start_i) begin
        attempts_q <= ATTEMPT_W'(1);
      end else if (restart_q) begin
        attempts_q <= attempts_q + ATTEMPT_W'(1);
      end
    end
  end

  `GW_ASSERT_NEVER(start_busy_a, start_i && (active_q || (turnaround_q != '0)), clk_i, rst_ni)
  `GW_ASSERT_NEVER(attempt_count_a, active_q && (attempts_q > attempt_count(
                   job_q.first_list, job_q.list_size)), clk_i, rst_ni)
  `GW_ASSERT_NEVER(restart_idle_a, restart_q && !active_q, clk_i, rst_ni)
`endif

endmodule
