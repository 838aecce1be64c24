// ============================================================================
// tb_recovery.sv : rate recovery unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_recovery;

  import gw_pkg::*;

  localparam int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES;
  localparam int unsigned WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.302 clk = !clk;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  logic                       req_valid;
  logic                       req_ready;
  rec_req_t                   req;
  logic                       done_valid;
  rec_done_t                  done;
  logic                       ar_valid;
  logic                       ar_ready;
  mem_cmd_t                   ar;
  logic                       r_valid;
  logic                       r_ready;
  mem_rdata_t                 r;
  logic       [NUM_CORES-1:0] wr_valid;
  llr_wr_t    [NUM_CORES-1:0] wr_port;
  llr_wr_t                    wr;
  logic       [  NUM_ERR-1:0] err;

  gw_recovery #(
      .NUM_CORES(NUM_CORES)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .done_valid_o  (done_valid),
      .done_o        (done),
      .mem_ar_valid_o(ar_valid),
      .mem_ar_ready_i(ar_ready),
      .mem_ar_o      (ar),
      .mem_r_valid_i (r_valid),
      .mem_r_ready_o (r_ready),
      .mem_r_i       (r),
      .llr_wr_valid_o(wr_valid),
      .llr_wr_o      (wr_port),
      .err_o         (err)
  );

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  string       cases_path;
  int unsigned seed = 1;
  bit          fast = 0;
  bit          rate_check = 0;
  bit          overlap_check = 0;
  bit          deep_check = 0;
  bit          all_cores = 0;
  int unsigned error_every = 0;
  int          reset_after = -1;
  int unsigned failures = 0;
  int unsigned lost_at_reset = 0;
  longint      cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    failures++;
    $display("ERROR t=%0d %s", cycle, text);
  endtask

  function automatic int unsigned draw(input int unsigned range);
    seed = seed * 1103515245 + 12345;
    return (seed >> 8) % range;
  endfunction

  // --------------------------------------------------------------------------
  // Memory model
  // --------------------------------------------------------------------------

  logic [127:0] image[longint];

  typedef struct {
    longint      addr;
    int unsigned beats;
    longint      release_at;
    int          bad_beat;
    int          owner;
  } burst_t;

  burst_t      bursts      [$];

  // Reads are matched to the request in flight whose region holds them. A
  // read of a request's first beat starts its burst count again, because a
  // job is read again from its first beat after an older job fails.
  longint      region_first[int];
  longint      region_last [int];
  int unsigned bursts_seen [int];
  int          error_burst [int];
  int          inflight    [$];

  function automatic int owner(input longint first_byte, input longint last_byte);
    foreach (inflight[k]) begin
      if ((first_byte >= region_first[inflight[k]]) && (last_byte <= region_last[inflight[k]])) begin
        return inflight[k];
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
    end else begin
      ar_ready <= fast ? 1'b1 : (draw(4) != 0);
    end
  end

  // the memory resets with the block
  always @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
    end else if (ar_valid && ar_ready) begin
      burst_t burst;
      longint last_byte;
      int     index;
      burst.addr       = longint'(ar.addr);
      burst.beats      = int'(ar.len) + 1;
      burst.release_at = cycle + (fast ? 8 : 4 + draw(40));
      burst.bad_beat   = -1;
      last_byte        = burst.addr + 16 * burst.beats - 1;
      index            = owner(burst.addr, last_byte);
      burst.owner      = index;
      if (ar.addr[3:0] != 4'd0) fail($sformatf("unaligned read at %0h", ar.addr));
      if ((burst.addr >> 12) != (last_byte >> 12))
        fail($sformatf("read burst at %0h crosses 4 KB", ar.addr));
      if (index < 0) begin
        fail($sformatf("read at %0h outside every request in flight", ar.addr));
      end else begin
        if (burst.addr == region_first[index]) bursts_seen[index] = 0;
        if (int'(bursts_seen[index]) == error_burst[index]) begin
          burst.bad_beat = int'(draw(burst.beats));
        end
        bursts_seen[index]++;
      end
      bursts.push_back(burst);
    end
  end

  // errors met while another job's reads are out, on either side
  int unsigned errors_before_next = 0;
  int unsigned errors_behind_older = 0;
  int unsigned beat_index = 0;
  int unsigned next_failed_first = 0;

  // The next job's read fails while the current job still loads, or a read
  // fails on a job two or more places behind the oldest open one.
  int unsigned later_failed_first = 0;

  always @(posedge clk) begin
    if (rst_n && (dut.u_fetch.failed_q == 'b10) && (dut.u_fetch.failed_d == 'b10) &&
        (dut.state_q != 2'd0)) begin
      next_failed_first++;
    end
    if (rst_n && !dut.u_fetch.failed_q[0] && ((dut.u_fetch.failed_q >> 2) != 0)) begin
      later_failed_first++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid    <= 1'b0;
      r          <= '0;
      beat_index <= 0;
    end else begin
      if (r_valid && r_ready) begin
        r_valid <= 1'b0;
      end
      if ((!r_valid || r_ready) && (bursts.size() != 0) && (bursts[0].release_at <= cycle) &&
          (fast || (draw(
              5
          ) != 0))) begin
        burst_t burst;
        longint addr;
        burst = bursts[0];
        addr  = burst.addr + 16 * beat_index;
        r_valid <= 1'b1;
        r.data  <= image.exists(addr >> 4) ? image[addr>>4] : {4{32'hdead_beef}};
        r.resp  <= (int'(beat_index) == burst.bad_beat) ? 2'b10 : 2'b00;
        r.last  <= (beat_index == burst.beats - 1);
        if (int'(beat_index) == burst.bad_beat) begin
          foreach (bursts[k]) begin
            if (bursts[k].owner > burst.owner) begin
              errors_before_next++;
              break;
            end
          end
          if ((inflight.size() != 0) && (inflight[0] != burst.owner)) errors_behind_older++;
        end
        if (beat_index == burst.beats - 1) begin
          void'(bursts.pop_front());
          beat_index <= 0;
        end else begin
          beat_index <= beat_index + 1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  // every case gets its own 1 MB of address space, which keeps its offset
  // within a 4 KB page
  localparam longint CASE_SPAN = 64'h10_0000;

  rec_req_t           requests       [$];
  int                 case_ids       [$];
  logic        [47:0] expected       [longint];
  bit                 error_case     [int];

  // --------------------------------------------------------------------------
  // Write and done checking
  // --------------------------------------------------------------------------

  longint             accepted_at    [int];
  longint             done_at        [int];
  bit                 seen_group     [longint];
  int unsigned        groups_seen    [int];
  int unsigned        cases_done = 0;
  longint             last_done = 0;
  int unsigned        core_writes    [NUM_CORES];

  // write of whichever core is valid
  always_comb begin
    wr = wr_port[0];
    for (int core = 1; core < NUM_CORES; core++) begin
      if (wr_valid[core]) wr = wr_port[core];
    end
  end

  // A done pulse can share its cycle with the first write of the next job,
  // so the done is taken first.
  always @(posedge clk) begin
    if (rst_n) begin
      if (err[ERR_LLR_FETCH] != (done_valid && done.error))
        fail("ERR_LLR_FETCH does not match the done pulse");
      if ((err & ~(NUM_ERR'(1) << ERR_LLR_FETCH)) != '0) fail("unexpected error bit");
      if (done_valid) begin
        int       index;
        rec_req_t request;
        string    mode;
        if (inflight.size() == 0) begin
          fail("done with no request in flight");
        end else begin
          index   = inflight.pop_front();
          request = requests[index];
          if ((done.core != request.core) || (done.half != request.half))
            fail("done for the wrong buffer");
          if (done.error != error_case[index]) begin
            fail($sformatf("case %0d: done.error %0b", case_ids[index], done.error));
          end
          if (!error_case[index] && (groups_seen[index] != (1 << request.n_log2) / 8)) begin
            fail($sformatf("case %0d: %0d groups written", case_ids[index], groups_seen[index]));
          end
          case (request.rm_mode)
            RM_REPEAT: mode = "repeat";
            RM_PUNCT:  mode = "puncture";
            default:   mode = "shorten";
          endcase
          $display("case %0d N=%0d E=%0d %s ibil=%0d shift=%0d%s latency=%0d interval=%0d",
                   case_ids[index], 1 << request.n_log2, request.e_len, mode, request.ibil,
                   request.llr_shift, error_case[index] ? " error" : "",
                   cycle - accepted_at[index], cycle - last_done);
          done_at[index] = cycle;
          last_done = cycle;
          cases_done++;
        end
      end
    end

    if (rst_n && (wr_valid != '0)) begin
      int     index;
      longint key;
      if (inflight.size() == 0) begin
        fail("group write with no request in flight");
      end else begin
        index = inflight[0];
        key   = (longint'(index) << 16) | longint'(wr.addr);
        if (!wr_valid[requests[index].core] || ($countones(wr_valid) != 1)) begin
          fail($sformatf("write valid %b for core %0d", wr_valid, requests[index].core));
        end
        if (wr.half != requests[index].half) fail("write to the wrong half");
        if (error_case[index]) begin
          fail($sformatf("case %0d: group write after a fetch error", case_ids[index]));
        end else if (!expected.exists(key)) begin
          fail($sformatf("case %0d: group %0d out of range", case_ids[index], wr.addr));
        end else if (seen_group.exists(key)) begin
          fail($sformatf("case %0d: group %0d written twice", case_ids[index], wr.addr));
        end else if (wr.data !== expected[key]) begin
          fail($sformatf(
               "case %0d: group %0d is %012h, expected %012h",
               case_ids[index],
               wr.addr,
               wr.data,
               expected[key]
               ));
        end
        seen_group[key] = 1'b1;
        groups_seen[index]++;
        for (int core = 0; core < NUM_CORES; core++) begin
          if (wr_valid[core]) core_writes[core]++;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Rate
  // --------------------------------------------------------------------------

  // Each run of equal jobs gives one rate from the done pulses of its second
  // to last job. A job moves max(E, N) LLRs, because it reads E and writes N,
  // both at most 8 a cycle.
  localparam int unsigned BUDGET = 8;

  task automatic report_rates();
    int first;
    first = 0;
    while (first < requests.size()) begin
      int       last;
      rec_req_t request;
      longint   span;
      longint   moved;
      string    mode;
      request = requests[first];
      last    = first;
      while ((last + 1 < requests.size()) && (requests[last+1].e_len == request.e_len) &&
             (requests[last+1].n_log2 == request.n_log2) &&
             (requests[last+1].rm_mode == request.rm_mode) &&
             (requests[last+1].ibil == request.ibil)) begin
        last++;
      end
      case (request.rm_mode)
        RM_REPEAT: mode = "repeat";
        RM_PUNCT:  mode = "puncture";
        default:   mode = "shorten";
      endcase
      if ((last - first < 2) || !done_at.exists(first) || !done_at.exists(last)) begin
        fail($sformatf(
             "rate N=%0d E=%0d %s ibil=%0d: no run of three or more jobs",
             1 << request.n_log2,
             request.e_len,
             mode,
             request.ibil
             ));
      end else begin
        span = done_at[last] - done_at[first];
        moved = longint'(last - first) * longint'((request.e_len > (1 << request.n_log2)) ?
                                                 request.e_len : (1 << request.n_log2));
        $display(
            "rate N=%0d E=%0d %s ibil=%0d: %0d cycles a job, %0.2f LLRs per cycle (%0.2f read)%s",
            1 << request.n_log2, request.e_len, mode, request.ibil, span / (last - first),
            real'(moved) / real'(span), real'(longint'(last - first) * request.e_len) / real'(span),
            (moved < span * BUDGET) ? " BELOW BUDGET" : "");
        if (moved < span * BUDGET) begin
          fail($sformatf(
               "rate N=%0d E=%0d %s ibil=%0d below %0d LLRs per cycle",
               1 << request.n_log2,
               request.e_len,
               mode,
               request.ibil,
               BUDGET
               ));
        end
      end
      first = last + 1;
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    int       file;
    string    line;
    string    word;
    int       index;
    int       waited;
    rec_req_t request;
    longint   span;

    req_valid = 1'b0;
    req       = '0;
    if (!$value$plusargs("cases=%s", cases_path)) begin
      $display("TEST FAILED: no +cases file");
      $finish;
    end
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("errors=%d", error_every));
    void'($value$plusargs("reset_after=%d", reset_after));
    fast = $test$plusargs("fast");
    rate_check = $test$plusargs("rate");
    overlap_check = $test$plusargs("overlap");
    deep_check = $test$plusargs("deep");
    all_cores = $test$plusargs("all_cores");

    file = $fopen(cases_path, "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open %s", cases_path);
      $finish;
    end

    // load every case
    while ($fgets(
        line, file
    )) begin
      int core, half, e_len, n_log2, rm_mode, ibil, shift, group;
      longint         addr;
      logic   [127:0] beat;
      logic   [ 47:0] value;
      if ($sscanf(line, "%s", word) != 1) continue;
      span = CASE_SPAN * longint'(requests.size() + 1);
      case (word)
        "case":  void'($sscanf(line, "case %d", index));
        "req": begin
          void'($sscanf(
              line,
              "req %d %d %h %d %d %d %d %d",
              core,
              half,
              addr,
              e_len,
              n_log2,
              rm_mode,
              ibil,
              shift
          ));
          request           = '0;
          request.core      = CORE_W'(core);
          if (core >= NUM_CORES) fail($sformatf("case %0d asks for core %0d", index, core));
          request.half      = 1'(half);
          request.llr_addr  = ADDR_W'(addr + span);
          request.e_len     = E_W'(e_len);
          request.n_log2    = NLOG_W'(n_log2);
          request.rm_mode   = rm_mode_e'(rm_mode);
          request.ibil      = 1'(ibil);
          request.llr_shift = 3'(shift);
        end
        "mem": begin
          void'($sscanf(line, "mem %h %h", addr, beat));
          image[(addr+span)>>4] = beat;
        end
        "expect": begin
          void'($sscanf(line, "expect %d %h", group, value));
          expected[(longint'(requests.size())<<16)|longint'(group)] = value;
        end
        "end": begin
          error_case[requests.size()] = (error_every != 0) && ((requests.size() % error_every) == error_every - 1);
          requests.push_back(request);
          case_ids.push_back(index);
        end
        default: fail($sformatf("bad line: %s", line));
      endcase
    end
    $fclose(file);
    if (requests.size() == 0) fail("no cases in the file");

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // issue requests as fast as they are taken
    for (int i = 0; i < requests.size(); i++) begin
      longint first_beat;
      longint beats;
      if ((reset_after < 0) || (i != reset_after + 1)) begin
        @(negedge clk);
        if (!fast) repeat (draw(3) == 0 ? draw(20) : 0) @(negedge clk);
      end
      req_valid = 1'b1;
      req       = requests[i];
      @(posedge clk);
      while (!req_ready) @(posedge clk);
      first_beat = longint'(requests[i].llr_addr) & ~longint'(15);
      beats = (longint'(requests[i].llr_addr % 16) + longint'(requests[i].e_len) + 15) / 16;
      region_first[i] = first_beat;
      region_last[i] = first_beat + 16 * beats - 1;
      bursts_seen[i] = 0;
      error_burst[i] = error_case[i] ? ((beats > 8) ? 1 : 0) : -1;
      accepted_at[i] = cycle;
      groups_seen[i] = 0;
      inflight.push_back(i);
      @(negedge clk);
      req_valid = 1'b0;

      // reset in mid-job, then offer the next request in the first cycle
      // after reset ends
      if (i == reset_after) begin
        repeat (5 + draw(60)) @(negedge clk);
        $display("reset with %0d requests in flight", inflight.size());
        lost_at_reset = inflight.size();
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        inflight.delete();
        rst_n = 1'b1;
      end
    end

    waited = 0;
    while (inflight.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG) begin
        fail("requests never finished");
        break;
      end
    end
    repeat (20) @(posedge clk);
    if (bursts.size() != 0) fail("read bursts left over");

    $display("%0d cases run", cases_done);
    $display("%0d errors with a later job's reads out, %0d behind an older job",
             errors_before_next, errors_behind_older);
    $display("%0d cycles with the next job failed under a loading one", next_failed_first);
    $display("%0d cycles with a job two or more places behind the oldest failed",
             later_failed_first);
    if (overlap_check && ((errors_before_next == 0) || (next_failed_first == 0)))
      fail("no error met with the reads of two jobs out");
    if (deep_check && (later_failed_first == 0))
      fail("no error met on a job two or more places behind the oldest open one");
    for (int core = 0; core < NUM_CORES; core++) begin
      $display("core %0d: %0d group writes", core, core_writes[core]);
      if (all_cores && (core_writes[core] == 0)) fail($sformatf("no write reached core %0d", core));
    end
    if (rate_check) report_rates();
    if ((reset_after < 0) && (cases_done != requests.size())) fail("not every case finished");
    if ((reset_after >= 0) && (cases_done + lost_at_reset != requests.size()))
      fail("a case other than those cut by the reset did not finish");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

  initial begin
    #(50.0ms);
    $display("TEST FAILED: simulation time limit");
    $finish;
  end

endmodule
