// ============================================================================
// gw_core_attempt_check.sv : attempt sequence checker
// ============================================================================

module gw_core_attempt_check
  import gw_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      start_i,
    input core_job_t job_i,
    input logic      busy_o,
    input logic      start_o,
    input core_job_t job_o,
    input logic      last_o,
    input logic      done_i,
    input logic      retry_i,
    input logic      pass_i
);

  function automatic logic same_job(input core_job_t a, input core_job_t b);
    return (a.slot == b.slot) && (a.half == b.half) && (a.first_list == b.first_list) &&
        (a.rnti_count == b.rnti_count) && (a.rnti == b.rnti);
  endfunction

  // --------------------------------------------------------------------------
  // Reference sequence
  // --------------------------------------------------------------------------

  // history_q[k] holds the retry of k + 1 cycles before
  logic                            open_q;
  logic                            running_q;
  core_job_t                       job_q;
  logic      [         LIST_W-1:0] size_q;
  logic      [      ATTEMPT_W-1:0] count_q;
  logic      [COST_TURNAROUND-1:0] history_q;
  logic                            restart;
  logic      [         LIST_W-1:0] first_size;
  logic      [      ATTEMPT_W-1:0] allowed;

  assign restart    = history_q[COST_TURNAROUND-1];
  assign first_size = (job_i.first_list == '0) ? job_i.list_size : job_i.first_list;
  assign allowed    = attempt_count(job_q.first_list, job_q.list_size);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      running_q <= 1'b0;
      size_q    <= '0;
      count_q   <= '0;
      history_q <= '0;
    end else begin
      history_q <= COST_TURNAROUND'({history_q, retry_i});
      if (start_i) begin
        open_q  <= 1'b1;
        size_q  <= first_size;
        count_q <= ATTEMPT_W'(1);
      end else if (restart) begin
        size_q  <= next_list(size_q, job_q.list_size);
        count_q <= count_q + ATTEMPT_W'(1);
      end else if (done_i) begin
        open_q <= 1'b0;
      end
      if (start_o) begin
        running_q <= 1'b1;
      end else if (done_i || retry_i) begin
        running_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) job_q <= job_i;
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  logic start_ok;
  logic first_ok;
  logic restart_ok;
  logic count_ok;
  logic last_ok;
  logic busy_ok;
  logic end_ok;
  logic final_ok;

  always_comb begin
    start_ok = (start_o == (start_i || restart)) && !(start_i && (open_q || (history_q != '0)));
    first_ok = !start_i || (same_job(job_o, job_i) && (job_o.list_size == first_size));
    restart_ok = !restart ||
        (same_job(job_o, job_q) && (job_o.list_size == next_list(size_q, job_q.list_size)) &&
         (job_o.list_size > size_q) && (job_o.list_size <= job_q.list_size) && (count_q < allowed));
    count_ok = !open_q || ((count_q != '0) && (count_q <= allowed));
    last_ok = !running_q || (last_o == (size_q == job_q.list_size));
    busy_ok = busy_o == (start_i || open_q);
    end_ok = !(done_i || retry_i) || (running_q && !(done_i && retry_i));
    final_ok = !running_q || (count_q < allowed) || last_o;
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      attempt_start : assert (start_ok);
      attempt_first : assert (first_ok);
      attempt_restart : assert (restart_ok);
      attempt_count_bound : assert (count_ok);
      attempt_last : assert (last_ok);
      attempt_busy : assert (busy_ok);
      attempt_end : assert (end_ok);
      attempt_final : assert (final_ok);
    end
  end
`else
  attempt_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_ok);
  attempt_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_ok);
  attempt_restart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_ok);
  attempt_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_ok);
  attempt_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_ok);
  attempt_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_ok);
  attempt_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_ok);
  attempt_final_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) final_ok);
`endif

endmodule
