// ============================================================================
// tb_core.sv : decoder core testbench on model case files
// ============================================================================

module tb_core;

  import gw_cfg_pkg::*;
  import gw_pkg::*;

  localparam int unsigned Watchdog = 4000000;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  logic                       clk;
  logic                       rst_n;
  logic                       clk_on;
  logic                       slot_wr_valid;
  slot_wr_t                   slot_wr;
  logic                       llr_wr_valid;
  llr_wr_t                    llr_wr;
  logic                       start;
  core_job_t                  job;
  logic                       done;
  logic                       busy;
  logic                       slot_free;
  logic                       slot_free_idx;
  logic                       res_valid;
  logic                       res_ready;
  core_res_t                  res;
  logic                       pay_valid;
  logic                       pay_ready;
  logic      [MEM_DATA_W-1:0] pay_data;
  logic                       pay_last;

  gw_core dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clk_on_i       (clk_on),
      .slot_wr_valid_i(slot_wr_valid),
      .slot_wr_i      (slot_wr),
      .llr_wr_valid_i (llr_wr_valid),
      .llr_wr_i       (llr_wr),
      .start_i        (start),
      .job_i          (job),
      .done_o         (done),
      .busy_o         (busy),
      .slot_free_o    (slot_free),
      .slot_free_idx_o(slot_free_idx),
      .res_valid_o    (res_valid),
      .res_ready_i    (res_ready),
      .res_o          (res),
      .pay_valid_o    (pay_valid),
      .pay_ready_i    (pay_ready),
      .pay_data_o     (pay_data),
      .pay_last_o     (pay_last)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // --------------------------------------------------------------------------
  // Case file
  // --------------------------------------------------------------------------

  typedef struct {
    logic [1:0]           mem;
    int                   addr;
    logic [SLOT_WR_W-1:0] data;
  } wr_t;

  class core_case;
    int                  index;
    bit                  slot;
    bit                  half;
    int                  list;
    int                  rnti_count;
    logic [  RNTI_W-1:0] rnti       [NUM_RNTI];
    wr_t                 writes     [       $];
    int                  groups     [       $];
    logic [        47:0] llrs       [       $];
    int                  status;
    int                  rnti_idx;
    logic [PM_ABS_W-1:0] metric;
    logic [   GAP_W-1:0] gap;
    int                  cycles;
    int                  a_seg;
    logic [      1023:0] payload;
    int                  first_list;
    int                  list_used;
    int                  attempt;
    int                  attempt_count;
    int                  attempt_cycles;
    bit                  known_seen;
    logic [ KNOWN_W-1:0] known_mask;
    logic [ KNOWN_W-1:0] known_value;
    int                  mismatches;
  endclass

  core_case cases  [$];
  int       errors;
  bit       log_results;
  int       known_jobs;
  int       mismatch_jobs;
  int       known_min;
  int       mismatch_min;

  task automatic read_cases(input string path);
    int       handle;
    string    line;
    string    word;
    core_case item;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("TEST FAILED: cannot open case file %s", path);
      $finish;
    end
    while (!$feof(
        handle
    )) begin
      if ($fgets(line, handle) == 0) break;
      if ($sscanf(line, "%s", word) != 1) continue;
      case (word)
        "job": begin
          item = new();
          void'($sscanf(line, "job %d", item.index));
          item.attempt    = 0;
          item.known_seen = 1'b0;
        end
        "slot": begin
          int slot;
          int half;
          if ($sscanf(
                  line,
                  "slot %d half %d list %d rnti %d %h %h %h %h",
                  slot,
                  half,
                  item.list,
                  item.rnti_count,
                  item.rnti[0],
                  item.rnti[1],
                  item.rnti[2],
                  item.rnti[3]
              ) != 8) begin
            $display("%%Error: bad line %s", line);
            errors++;
          end
          item.slot = 1'(slot);
          item.half = 1'(half);
        end
        "wr": begin
          wr_t write;
          int  mem;
          void'($sscanf(line, "wr %d %d %h", mem, write.addr, write.data));
          write.mem = 2'(mem);
          item.writes.push_back(write);
        end
        "llr": begin
          int          group;
          logic [47:0] data;
          void'($sscanf(line, "llr %d %h", group, data));
          item.groups.push_back(group);
          item.llrs.push_back(data);
        end
        "expect": begin
          if ($sscanf(
                  line,
                  "expect %d %d %h %h %d %d",
                  item.status,
                  item.rnti_idx,
                  item.metric,
                  item.gap,
                  item.cycles,
                  item.a_seg
              ) != 6) begin
            $display("%%Error: bad line %s", line);
            errors++;
          end
        end
        "adaptive": begin
          if ($sscanf(
                  line,
                  "adaptive %d %d %d %d %d",
                  item.first_list,
                  item.list_used,
                  item.attempt,
                  item.attempt_count,
                  item.attempt_cycles
              ) != 5) begin
            $display("%%Error: bad line %s", line);
            errors++;
          end
        end
        "known": begin
          if ($sscanf(
                  line, "known %h %h %d", item.known_mask, item.known_value, item.mismatches
              ) != 3) begin
            $display("%%Error: bad line %s", line);
            errors++;
          end
          item.known_seen = 1'b1;
        end
        "payload": begin
          item.payload = '0;
          void'($sscanf(line, "payload %h", item.payload));
        end
        "end": begin
          if (!item.known_seen) begin
            $display("%%Error: job %0d has no known line", item.index);
            errors++;
          end
          if (item.attempt == 0) begin
            item.first_list     = 0;
            item.list_used      = item.list;
            item.attempt        = 1;
            item.attempt_count  = 1;
            item.attempt_cycles = item.cycles;
          end
          cases.push_back(item);
        end
        default: begin
          $display("%%Error: unknown line %s", line);
          errors++;
        end
      endcase
    end
    $fclose(handle);
  endtask

  // --------------------------------------------------------------------------
  // Job driver
  // --------------------------------------------------------------------------

  int       cycles;
  int       jobs_done;
  bit       slot_pending[2];
  int       half_user   [2];
  int       running;
  int       last_done;
  int       last_worst;
  int       quiet_until;
  core_case started     [$];
  int       due         [$];
  string    spacing;
  string    reset_mode;
  int       spaced;
  int       on_target;
  bit       all_on_target;
  bit       reset_done;
  int       attempt_cycles;

  task automatic write_slot(input core_case item);
    foreach (item.writes[i]) begin
      @(negedge clk);
      while ($urandom_range(
          0, 4
      ) == 0) begin
        slot_wr_valid = 1'b0;
        @(negedge clk);
      end
      slot_wr_valid = 1'b1;
      slot_wr.slot  = item.slot;
      slot_wr.mem   = slot_mem_e'(item.writes[i].mem);
      slot_wr.addr  = SLOT_ADDR_W'(item.writes[i].addr);
      slot_wr.data  = item.writes[i].data;
    end
    @(negedge clk);
    slot_wr_valid = 1'b0;
  endtask

  // groups go in a random order, one per cycle at most
  task automatic write_llrs(input core_case item, input bit half);
    int order[$];
    foreach (item.groups[i]) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      @(negedge clk);
      while ($urandom_range(
          0, 4
      ) == 0) begin
        llr_wr_valid = 1'b0;
        @(negedge clk);
      end
      llr_wr_valid = 1'b1;
      llr_wr.half  = half;
      llr_wr.addr  = GROUP_ADDR_W'(item.groups[order[i]]);
      llr_wr.data  = item.llrs[order[i]];
    end
    @(negedge clk);
    llr_wr_valid = 1'b0;
  endtask

  function automatic int worst_cycles(input core_case item);
    int turnaround;
    turnaround = int'(COST_TURNAROUND);
    return item.attempt_count * (item.attempt_cycles + turnaround) - turnaround;
  endfunction

  // Early spacing starts 4 cycles after the previous done, worst spacing 4
  // cycles after the previous worst-case finish. Both put consecutive jobs
  // on different LLR halves, so the next LLRs are written in time.
  task automatic run_job(input core_case item, input int n, input bit abort);
    string mode;
    bit    half;
    int    target;

    mode = spacing;
    if (mode == "mixed") begin
      case ($urandom_range(0, 2))
        0:       mode = "early";
        1:       mode = "worst";
        default: mode = "random";
      endcase
    end
    half = (mode == "random") ? item.half : 1'(n);

    // tables go into a slot whose previous result has been handed over
    while (slot_pending[item.slot]) @(negedge clk);
    write_slot(item);

    // the half is refilled only once the job reading it is done
    while (running >= 0 && half_user[half] == running) @(negedge clk);
    write_llrs(item, half);

    // an aborted job runs alone, so no other result is pending at reset
    if (abort) begin
      while (running >= 0 || jobs_done < started.size()) @(negedge clk);
    end

    // start_i goes high in the cycle before the start cycle
    if (mode == "random") begin
      while (running >= 0 || (cycles + 1 - last_done) < int'(COST_TURNAROUND)) @(negedge clk);
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end else begin
      while (running >= 0) @(negedge clk);
      target = ((mode == "early") ? last_done : last_worst) + int'(COST_TURNAROUND);
      while (cycles + 1 < target) @(negedge clk);
      spaced++;
      if (cycles + 1 == target) begin
        on_target++;
      end else if (n > 0) begin
        $display("job %0d started %0d cycles after its %s spacing target", item.index,
                 cycles + 1 - target, mode);
      end
    end

    job            = '0;
    job.slot       = item.slot;
    job.half       = half;
    job.list_size  = LIST_W'(item.list);
    job.first_list = LIST_W'(item.first_list);
    job.rnti_count = 3'(item.rnti_count);
    for (int k = 0; k < NUM_RNTI; k++) job.rnti[k] = item.rnti[k];
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    job   = '0;

    // start cycle
    slot_pending[item.slot] = 1'b1;
    half_user[half]         = n;
    running                 = n;
    last_worst              = cycles + worst_cycles(item);
    attempt_cycles          = item.attempt_cycles;
    started.push_back(item);
    due.push_back(cycles + item.cycles);

    if (abort) abort_job(item, cycles);
  endtask

  // Reset inside a failed attempt or inside the gap that follows it. The
  // attempt is drawn from those that fail, and attempt j ends at
  // S + j D + 4 (j - 1).
  task automatic abort_job(input core_case item, input int start_cycle);
    int failed;
    int at;
    failed = $urandom_range(1, item.attempt - 1);
    at     = start_cycle + (failed - 1) * (item.attempt_cycles + int'(COST_TURNAROUND));
    if (reset_mode == "gap") begin
      at += item.attempt_cycles + $urandom_range(1, int'(COST_TURNAROUND));
    end else begin
      at += $urandom_range(1, item.attempt_cycles - 1);
    end
    while (cycles < at) @(negedge clk);
    $display("reset in %s of attempt %0d of job %0d at cycle %0d", reset_mode, failed, item.index,
             cycles);

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    void'(started.pop_back());
    void'(due.pop_back());
    slot_pending[item.slot] = 1'b0;
    half_user[0]            = -1;
    half_user[1]            = -1;
    running                 = -1;
    last_done               = cycles;
    last_worst              = cycles;
    quiet_until             = cycles + worst_cycles(item) + 8;
    rst_n                   = 1'b1;
    while (cycles < quiet_until) @(negedge clk);
    reset_done = 1'b1;
  endtask

  task automatic run_all();
    bit pending_abort;
    pending_abort = (reset_mode != "none");
    foreach (cases[n]) begin
      if (pending_abort && (cases[n].attempt > 1)) begin
        run_job(cases[n], n, 1'b1);
        pending_abort = 1'b0;
      end
      run_job(cases[n], n, 1'b0);
    end
  endtask

  // --------------------------------------------------------------------------
  // Checkers
  // --------------------------------------------------------------------------

  // done exactly at the finish of the last attempt, busy from start to done
  int done_count;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycles);
      $finish;
    end
    if (rst_n && done) begin
      int want;
      if (due.size() == 0) begin
        $display("%%Error: done without a job");
        errors++;
      end else begin
        want = due.pop_front();
        if (log_results) $display("log: job %0d done at cycle %0d", started[done_count].index, cycles);
        if (cycles != want) begin
          $display("%%Error: job %0d done at %0d, expected %0d (%0d cycles late)",
                   started[done_count].index, cycles, want, cycles - want);
          errors++;
        end
      end
      done_count++;
      running   <= -1;
      last_done <= cycles;
    end
    if (rst_n && (running >= 0) && !busy) begin
      $display("%%Error: busy low while a job runs");
      errors++;
    end
    if (rst_n && (running < 0) && busy) begin
      $display("%%Error: busy high at cycle %0d with no job", cycles);
      errors++;
    end
    if (rst_n && (cycles < quiet_until) &&
        (busy || done || res_valid || pay_valid || slot_free)) begin
      $display("%%Error: core active at cycle %0d after reset", cycles);
      errors++;
    end
  end

  // one slot free per finished job, none for a failed attempt
  int slot_frees;

  always @(posedge clk) begin
    if (rst_n && slot_free) begin
      slot_pending[slot_free_idx] <= 1'b0;
      slot_frees++;
      if (slot_frees > done_count) begin
        $display("%%Error: slot free at cycle %0d before the job is done", cycles);
        errors++;
      end
    end
  end

  // result writer with backpressure
  initial begin
    res_ready = 1'b0;
    pay_ready = 1'b0;
    forever begin
      core_case item;
      int       beats;
      @(negedge clk);
      res_ready = ($urandom_range(0, 3) != 0);
      pay_ready = 1'b0;
      if (res_valid && res_ready) begin
        item = started[jobs_done];
        if (log_results) begin
          $display("log: job %0d result slot %0d status %0d rnti %0d metric %h gap %h a %0d",
                   item.index, res.slot, res.status, res.rnti_idx, res.metric, res.gap, res.a_seg);
          $display("log: job %0d list used %0d mismatches %0d", item.index, res.list_used,
                   res.mismatches);
        end
        if (res.slot !== item.slot || int'(res.status) != item.status || int'(res.rnti_idx) != item.rnti_idx ||
            res.metric !== item.metric || res.gap !== item.gap || int'(res.a_seg) != item.a_seg ||
            int'(res.list_used) != item.list_used || res.mismatches !== KNOWN_CNT_W'(item.mismatches)) begin
          $display("%%Error: job %0d result status %0d rnti %0d metric %h gap %h a %0d list %0d mismatches %0d",
                   item.index, res.status, res.rnti_idx, res.metric, res.gap, res.a_seg,
                   res.list_used, res.mismatches);
          $display("%%Error: job %0d expected status %0d rnti %0d metric %h gap %h a %0d list %0d mismatches %0d",
                   item.index, item.status, item.rnti_idx, item.metric, item.gap, item.a_seg,
                   item.list_used, item.mismatches);
          errors++;
        end
        beats = (item.a_seg + MEM_DATA_W - 1) / MEM_DATA_W;
        for (int b = 0; b < beats; b++) begin
          do begin
            @(negedge clk);
            res_ready = 1'b0;
            pay_ready = ($urandom_range(0, 3) != 0);
          end while (!(pay_valid && pay_ready));
          if (log_results) $display("log: job %0d beat %0d %h last %b", item.index, b, pay_data, pay_last);
          if (pay_data !== item.payload[b*MEM_DATA_W+:MEM_DATA_W] || pay_last !== (b == beats - 1)) begin
            $display("%%Error: job %0d payload beat %0d is %h, expected %h", item.index, b,
                     pay_data, item.payload[b*MEM_DATA_W+:MEM_DATA_W]);
            errors++;
          end
        end
        jobs_done++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Clock hold toggling
  // --------------------------------------------------------------------------

  // clk_on_i flips at random negedges, also inside decodes and restart gaps
  bit clk_toggle;
  int clk_toggles;

  initial begin
    clk_toggle = $test$plusargs("clk_toggle");
    wait (rst_n);
    while (clk_toggle) begin
      repeat ($urandom_range(1, 600)) @(negedge clk);
      clk_on = !clk_on;
      clk_toggles++;
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    string path;
    int    seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    log_results = $test$plusargs("log");
    if (!$value$plusargs("spacing=%s", spacing)) spacing = "random";
    if (!$value$plusargs("reset=%s", reset_mode)) reset_mode = "none";
    if (!(spacing inside {"random", "early", "worst", "mixed"}) ||
        !(reset_mode inside {"none", "attempt", "gap"})) begin
      $display("TEST FAILED: unknown +spacing=%s or +reset=%s", spacing, reset_mode);
      $finish;
    end
    all_on_target = $test$plusargs("all_on_target");
    void'($urandom(seed));
    clk_on        = $test$plusargs("clk_on");
    rst_n         = 1'b0;
    slot_wr_valid = 1'b0;
    slot_wr       = '0;
    llr_wr_valid  = 1'b0;
    llr_wr        = '0;
    start         = 1'b0;
    job           = '0;
    running       = -1;
    last_done     = -100;
    last_worst    = -100;
    quiet_until   = 0;
    half_user[0]  = -1;
    half_user[1]  = -1;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("TEST FAILED: no +cases file given");
      $finish;
    end
    read_cases(path);
    if (cases.size() == 0) begin
      $display("TEST FAILED: no cases in %s", path);
      $finish;
    end

    // known-bit jobs of the case file, as the model gives them
    if (!$value$plusargs("known_min=%d", known_min)) known_min = 0;
    if (!$value$plusargs("mismatch_min=%d", mismatch_min)) mismatch_min = 0;
    foreach (cases[n]) begin
      if (cases[n].known_mask != '0) known_jobs++;
      if (cases[n].mismatches != 0) mismatch_jobs++;
    end
    $display("%0d jobs with known bits, %0d with mismatches", known_jobs, mismatch_jobs);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    run_all();
    while (jobs_done < cases.size()) @(negedge clk);
    repeat (5) @(negedge clk);
    if (spacing != "random") begin
      $display("spacing %s: %0d of %0d jobs started on target", spacing, on_target, spaced);
    end
    if (clk_toggle) $display("clk_on toggled %0d times", clk_toggles);
    // The gate-level run compiles this file without the probes of tb_core.f
`ifdef GW_GATE_STATS
    if ($test$plusargs("gate_stats")) errors += gw_gate_stats_pkg::report();
`else
    if ($test$plusargs("gate_stats")) begin
      $display("%%Error: +gate_stats needs the probes of dv/gate_stats/gw_gate_stats.f");
      errors++;
    end
`endif
    if ((spacing != "random") && (on_target == 0)) begin
      $display("TEST FAILED: no job started on its %s spacing target", spacing);
    end else if (all_on_target && (on_target + 1 != cases.size())) begin
      // the first job has no job before it and is never on target
      $display("TEST FAILED: %0d of %0d jobs after the first started on their %s spacing target",
               on_target, cases.size() - 1, spacing);
    end else if (clk_toggle && clk_toggles < 2) begin
      $display("TEST FAILED: clk_on toggled %0d times", clk_toggles);
    end else if ((reset_mode != "none") && !reset_done) begin
      $display("TEST FAILED: no job with a failed attempt for +reset=%s", reset_mode);
    end else if ((known_jobs < known_min) || (mismatch_jobs < mismatch_min)) begin
      $display("TEST FAILED: %0d jobs with known bits and %0d with mismatches, %0d and %0d wanted",
               known_jobs, mismatch_jobs, known_min, mismatch_min);
    end else if (errors != 0 || done_count != cases.size() || slot_frees != done_count) begin
      $display("TEST FAILED: %0d errors, %0d of %0d jobs done, %0d slots freed", errors, done_count,
               cases.size(), slot_frees);
    end else begin
      $display("TEST PASSED: %0d jobs", jobs_done);
    end
    $finish;
  end

endmodule
