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
  endclass

  core_case cases  [$];
  int       errors;
  bit       log_results;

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
        "payload": begin
          item.payload = '0;
          void'($sscanf(line, "payload %h", item.payload));
        end
        "end": cases.push_back(item);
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
  core_case started     [$];
  int       due         [$];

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
  task automatic write_llrs(input core_case item);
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
      llr_wr.half  = item.half;
      llr_wr.addr  = GROUP_ADDR_W'(item.groups[order[i]]);
      llr_wr.data  = item.llrs[order[i]];
    end
    @(negedge clk);
    llr_wr_valid = 1'b0;
  endtask

  task automatic run_all();
    foreach (cases[n]) begin
      core_case item;
      item = cases[n];

      // tables go into a slot whose previous result has been handed over
      while (slot_pending[item.slot]) @(negedge clk);
      write_slot(item);

      // the half is refilled only once the job reading it is done
      while (running >= 0 && half_user[item.half] == running) @(negedge clk);
      write_llrs(item);

      while (running >= 0 || (cycles - last_done) < int'(COST_TURNAROUND)) @(negedge clk);
      repeat ($urandom_range(0, 3)) @(negedge clk);

      job            = '0;
      job.slot       = item.slot;
      job.half       = item.half;
      job.list_size  = LIST_W'(item.list);
      job.rnti_count = 3'(item.rnti_count);
      for (int k = 0; k < NUM_RNTI; k++) job.rnti[k] = item.rnti[k];
      start                   = 1'b1;
      slot_pending[item.slot] = 1'b1;
      half_user[item.half]    = n;
      running                 = n;
      started.push_back(item);
      due.push_back(cycles + item.cycles);
      @(negedge clk);
      start = 1'b0;
      job   = '0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Checkers
  // --------------------------------------------------------------------------

  // done exactly D cycles after start, busy from start to done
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
  end

  always @(posedge clk) begin
    if (rst_n && slot_free) slot_pending[slot_free_idx] <= 1'b0;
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
          $display("log: job %0d result slot %0d status %0d rnti %0d metric %h gap %h a %0d", item.index,
                   res.slot, res.status, res.rnti_idx, res.metric, res.gap, res.a_seg);
        end
        if (res.slot !== item.slot || int'(res.status) != item.status || int'(res.rnti_idx) != item.rnti_idx ||
            res.metric !== item.metric || res.gap !== item.gap || int'(res.a_seg) != item.a_seg) begin
          $display("%%Error: job %0d result status %0d rnti %0d metric %h gap %h a %0d",
                   item.index, res.status, res.rnti_idx, res.metric, res.gap, res.a_seg);
          $display("%%Error: job %0d expected status %0d rnti %0d metric %h gap %h a %0d",
                   item.index, item.status, item.rnti_idx, item.metric, item.gap, item.a_seg);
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
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    string path;
    int    seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    log_results = $test$plusargs("log");
    void'($urandom(seed));
    rst_n         = 1'b0;
    slot_wr_valid = 1'b0;
    slot_wr       = '0;
    llr_wr_valid  = 1'b0;
    llr_wr        = '0;
    start         = 1'b0;
    job           = '0;
    running       = -1;
    last_done     = -100;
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
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    run_all();
    while (jobs_done < cases.size()) @(negedge clk);
    repeat (5) @(negedge clk);
    if (errors != 0 || done_count != cases.size()) begin
      $display("TEST FAILED: %0d errors, %0d of %0d jobs done", errors, done_count, cases.size());
    end else begin
      $display("TEST PASSED: %0d jobs", jobs_done);
    end
    $finish;
  end

endmodule
