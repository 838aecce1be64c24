// ============================================================================
// gw_core_attempt_formal.sv : proof harness of the attempt unit
// ============================================================================

module gw_core_attempt_formal
  import gw_pkg::*;
(
    input logic      clk,
    input logic      reset_req,
    input logic      start_req,
    input core_job_t job_req,
    input logic      end_req,
    input logic      pass_req
);

  logic      rst_n = 1'b0;
  logic      start;
  core_job_t job;
  logic      busy;
  logic      attempt_start;
  core_job_t attempt_job;
  logic      last;
  logic      done;
  logic      retry;
  logic      pass;

  // reset may come in any cycle
  always_ff @(posedge clk) begin
    rst_n <= !reset_req;
  end

  // --------------------------------------------------------------------------
  // Scheduler and selection as the core sees them
  // --------------------------------------------------------------------------

  // The scheduler starts a valid job only on an idle core. An attempt ends at
  // any cycle after its start, as selection does, with done when a slot
  // passes or the attempt is the last one, and with retry otherwise.
  logic job_open_q;
  logic running_q;
  logic job_valid;
  logic attempt_end;

  assign job_valid = (job_req.list_size != '0) && (job_req.list_size <= LIST_W'(gw_cfg_pkg::LMAX)) &&
      ((job_req.first_list == '0) || (job_req.first_list < job_req.list_size));

  assign start = rst_n && start_req && job_valid && !job_open_q;
  assign job = job_req;
  assign attempt_end = rst_n && end_req && running_q && !attempt_start;
  assign pass = attempt_end && pass_req;
  assign done = attempt_end && (pass_req || last);
  assign retry = attempt_end && !pass_req && !last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q <= 1'b0;
      running_q  <= 1'b0;
    end else begin
      if (start) begin
        job_open_q <= 1'b1;
      end else if (done) begin
        job_open_q <= 1'b0;
      end
      if (attempt_start) begin
        running_q <= 1'b1;
      end else if (attempt_end) begin
        running_q <= 1'b0;
      end
    end
  end

  gw_core_attempt u_attempt (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start),
      .job_i  (job),
      .busy_o (busy),
      .start_o(attempt_start),
      .job_o  (attempt_job),
      .last_o (last),
      .done_i (done),
      .retry_i(retry),
      .pass_i (pass)
  );

  gw_core_attempt_check u_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start),
      .job_i  (job),
      .busy_o (busy),
      .start_o(attempt_start),
      .job_o  (attempt_job),
      .last_o (last),
      .done_i (done),
      .retry_i(retry),
      .pass_i (pass)
  );

  // --------------------------------------------------------------------------
  // Induction lemmas
  // --------------------------------------------------------------------------

  // list size of attempt number count, 1 being the first
  function automatic logic [LIST_W-1:0] attempt_size(input logic [LIST_W-1:0] first,
                                                     input logic [LIST_W-1:0] list,
                                                     input logic [ATTEMPT_W-1:0] count);
    logic [LIST_W-1:0] size;
    size = (first == '0) ? list : first;
    for (int step = 2; step < (1 << ATTEMPT_W); step++) begin
      if (ATTEMPT_W'(step) <= count) size = next_list(size, list);
    end
    return size;
  endfunction

  // Internal state tied to the reference, so that induction needs no long
  // unrolling.
  logic gap;

  assign gap = u_check.history_q != '0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (u_attempt.active_q == u_check.open_q);
      assert (job_open_q == u_check.open_q);
      assert (running_q == u_check.running_q);
      assert ({u_attempt.gap_q, u_attempt.restart_q} ==
              {u_check.history_q[COST_TURNAROUND-2:0], u_check.history_q[COST_TURNAROUND-1]});
      assert (!running_q || job_open_q);
      assert (!(running_q && gap));
      assert ((u_check.history_q & (u_check.history_q - 1'b1)) == '0);
      assert (!gap || job_open_q);
      assert (running_q || gap || !job_open_q);
      if (job_open_q) begin
        assert (u_attempt.job_q == u_check.job_q);
        assert (u_check.job_q.list_size != '0);
        assert (u_check.job_q.list_size <= LIST_W'(gw_cfg_pkg::LMAX));
        assert ((u_check.job_q.first_list == '0) ||
                (u_check.job_q.first_list < u_check.job_q.list_size));
        assert (u_attempt.list_q == u_check.size_q);
        assert (u_attempt.last_q == (u_check.size_q == u_check.job_q.list_size));
        assert (u_check.size_q == attempt_size(
            u_check.job_q.first_list, u_check.job_q.list_size, u_check.count_q
        ));
        assert ((u_check.count_q != '0) && (u_check.count_q <= attempt_count(
            u_check.job_q.first_list, u_check.job_q.list_size
        )));
      end
      if (gap) begin
        assert (u_attempt.next_q == next_list(u_check.size_q, u_check.job_q.list_size));
        assert (u_check.size_q != u_check.job_q.list_size);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cover
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (done && (u_check.count_q == ATTEMPT_W'(5)));
      cover (done && pass && (u_check.count_q == ATTEMPT_W'(3)));
      cover (attempt_start && !start && (attempt_job.list_size == LIST_W'(16)));
    end
  end

endmodule
