// ============================================================================
// tb_construct.sv : code construction unit testbench
// ============================================================================

module tb_construct;

  import gw_pkg::*;

  localparam int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES;
  localparam int unsigned CASE_LIMIT = 20000;
  localparam int unsigned KEY_W = 2 + SLOT_ADDR_W;
  localparam int unsigned RESET_EVERY = 25;

  typedef logic [KEY_W-1:0] key_t;

  // one case of the file
  class con_case;
    int unsigned                       index;
    int unsigned                       target;
    int unsigned                       slot;
    int unsigned                       job_type;
    int unsigned                       a_len;
    int unsigned                       e_len;
    int unsigned                       sc_rate0;
    int unsigned                       sc_rate1;
    int unsigned                       sc_rep;
    int unsigned                       sc_spc;
    logic            [KNOWN_POS_W-1:0] known_mask;
    logic            [KNOWN_POS_W-1:0] known_value;
    int unsigned                       cycles;
    int                                latency;
    logic            [  SLOT_WR_W-1:0] data        [key_t];
    bit                                seen        [key_t];
    longint unsigned                   accepted;
    int unsigned                       ahead;
  endclass

  logic                          clk;
  logic                          rst_n;
  logic                          req_valid;
  logic                          req_ready;
  con_req_t                      req;
  logic                          done_valid;
  con_done_t                     done;
  logic            [NUM_CORES:0] slot_wr_valid;
  slot_wr_t                      slot_wr;

  longint unsigned               cycle;
  int unsigned                   errors;
  con_case                       cases         [$];
  con_case                       open          [$];
  int unsigned                   finished;
  int unsigned                   resets;
  longint unsigned               last_done;
  int unsigned                   port_writes   [NUM_CORES+1];
  bit                            all_ports;
  bit                            all_cores;
  bit                            isolated;
  int unsigned                   timed;

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------

  initial clk = 1'b0;
  always #1302ps clk = !clk;

  always_ff @(posedge clk) cycle <= cycle + 1;

  gw_construct #(
      .NUM_CORES(NUM_CORES),
      .LANES    (gw_cfg_pkg::LANES)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .done_valid_o   (done_valid),
      .done_o         (done),
      .slot_wr_valid_o(slot_wr_valid),
      .slot_wr_o      (slot_wr)
  );

  // --------------------------------------------------------------------------
  // Case file
  // --------------------------------------------------------------------------

  task automatic read_cases(input string path);
    string                       line;
    string                       word;
    int                          handle;
    int unsigned                 mem;
    int unsigned                 addr;
    logic        [SLOT_WR_W-1:0] data;
    con_case                     item;

    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    while ($fgets(
        line, handle
    ) > 0) begin
      if ($sscanf(line, "%s", word) != 1) continue;
      case (word)
        "case": begin
          item = new();
          item.latency = -1;
          void'($sscanf(line, "case %d", item.index));
        end
        "req": begin
          item.sc_spc      = 0;
          item.known_mask  = '0;
          item.known_value = '0;
          void'($sscanf(
              line,
              "req %d %d %d %d %d %d %d %d %d %h %h",
              item.target,
              item.slot,
              item.job_type,
              item.a_len,
              item.e_len,
              item.sc_rate0,
              item.sc_rate1,
              item.sc_rep,
              item.sc_spc,
              item.known_mask,
              item.known_value
          ));
        end
        "wr": begin
          void'($sscanf(line, "wr %d %d %h", mem, addr, data));
          item.data[{2'(mem), SLOT_ADDR_W'(addr)}] = data;
          item.seen[{2'(mem), SLOT_ADDR_W'(addr)}] = 1'b0;
        end
        "cycles":  void'($sscanf(line, "cycles %d", item.cycles));
        "latency": void'($sscanf(line, "latency %d", item.latency));
        "end": begin
          if ((item.target >= NUM_CORES) && (item.target != TGT_ENC)) begin
            $display("TEST FAILED: case %0d asks for target %0d with %0d cores", item.index,
                     item.target, NUM_CORES);
            errors++;
          end
          cases.push_back(item);
        end
        default:   ;
      endcase
    end
    $fclose(handle);
  endtask

  // --------------------------------------------------------------------------
  // Write and completion checks against the oldest open case
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    key_t         key;
    con_case      head;
    int unsigned  port;
    code_params_t params;
    if (rst_n && (slot_wr_valid != '0 || done_valid)) begin
      if (open.size() == 0) begin
        $display("TEST FAILED: write or done with no request open");
        errors++;
      end else begin
        head = open[0];
        port = (head.target == TGT_ENC) ? NUM_CORES : head.target;
        if (slot_wr_valid != '0) begin
          key = {slot_wr.mem, slot_wr.addr};
          if (slot_wr_valid != (NUM_CORES + 1)'(1) << port) begin
            $display("TEST FAILED: case %0d write on port mask %b, expected port %0d", head.index,
                     slot_wr_valid, port);
            errors++;
          end else if (slot_wr.slot != head.slot[0]) begin
            $display("TEST FAILED: case %0d write to slot %0d", head.index, slot_wr.slot);
            errors++;
          end else if (!head.data.exists(key)) begin
            $display("TEST FAILED: case %0d unexpected write mem %0d addr %0d data %h", head.index,
                     slot_wr.mem, slot_wr.addr, slot_wr.data);
            errors++;
          end else if (head.seen[key]) begin
            $display("TEST FAILED: case %0d second write to mem %0d addr %0d", head.index,
                     slot_wr.mem, slot_wr.addr);
            errors++;
          end else begin
            head.seen[key] = 1'b1;
            port_writes[port]++;
            if (slot_wr.data !== head.data[key]) begin
              $display("TEST FAILED: case %0d mem %0d addr %0d\n  got      %h\n  expected %h",
                       head.index, slot_wr.mem, slot_wr.addr, slot_wr.data, head.data[key]);
              errors++;
            end
          end
        end
        if (done_valid) begin
          if (done.target != con_target_e'(head.target) || done.slot != head.slot[0] ||
              32'(done.cycles) != head.cycles) begin
            $display(
                "TEST FAILED: case %0d done target %0d slot %0d cycles %0d, expected %0d %0d %0d",
                head.index, done.target, done.slot, done.cycles, head.target, head.slot,
                head.cycles);
            errors++;
          end
          foreach (head.seen[index]) begin
            if (!head.seen[index]) begin
              $display("TEST FAILED: case %0d missing write mem %0d addr %0d", head.index,
                       index[KEY_W-1-:2], index[SLOT_ADDR_W-1:0]);
              errors++;
            end
          end
          params = code_params(job_type_e'(head.job_type), A_W'(head.a_len), E_W'(head.e_len));
          $display(
              "case %0d: type %0d target %0d N %0d K %0d E %0d shortcuts %0d%0d%0d%0d latency %0d interval %0d ahead %0d",
              head.index, head.job_type, head.target, 1 << params.n_log2, params.k, params.e_seg,
              head.sc_rate0, head.sc_rate1, head.sc_rep, head.sc_spc, cycle - head.accepted,
              cycle - last_done, head.ahead);
          if (head.known_mask != '0) begin
            $display("case %0d: known mask %h value %h", head.index, head.known_mask,
                     head.known_value);
          end

          // construction time of a request on an idle unit
          if (isolated && head.latency >= 0) begin
            timed++;
            if (cycle - head.accepted != longint'(head.latency)) begin
              $display("TEST FAILED: case %0d construction time %0d, expected %0d", head.index,
                       cycle - head.accepted, head.latency);
              errors++;
            end
          end
          last_done = cycle;
          void'(open.pop_front());
          finished++;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Requests, back to back or with idle gaps
  // --------------------------------------------------------------------------

  initial begin
    string           path;
    longint unsigned span;
    int unsigned     gap;

    cycle     = 0;
    errors    = 0;
    finished  = 0;
    resets    = 0;
    last_done = 0;
    req_valid = 1'b0;
    req       = '0;
    rst_n     = 1'b0;

    if (!$value$plusargs("cases=%s", path)) begin
      $display("TEST FAILED: no +cases file");
      $finish;
    end
    read_cases(path);
    all_ports = $test$plusargs("all_ports");
    all_cores = $test$plusargs("all_cores");
    isolated  = $test$plusargs("timed");
    timed     = 0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    foreach (cases[index]) begin
      req_valid <= 1'b1;
      req.target <= con_target_e'(cases[index].target);
      req.slot <= cases[index].slot[0];
      req.job_type <= job_type_e'(cases[index].job_type);
      req.params <= code_params(
          job_type_e'(cases[index].job_type), A_W'(cases[index].a_len), E_W'(cases[index].e_len)
      );
      req.sc_rate0 <= cases[index].sc_rate0[0];
      req.sc_rate1 <= cases[index].sc_rate1[0];
      req.sc_rep <= cases[index].sc_rep[0];
      req.sc_spc <= cases[index].sc_spc[0];
      req.known_mask <= cases[index].known_mask;
      req.known_value <= cases[index].known_value;

      // ready is sampled mid-cycle, so the request is taken at the next edge
      do @(negedge clk); while (!req_ready);
      @(posedge clk);
      cases[index].accepted = cycle;
      cases[index].ahead = open.size();
      open.push_back(cases[index]);
      if (errors > 20) break;

      // one request at a time on an idle unit
      if (isolated) begin
        req_valid <= 1'b0;
        req       <= '0;
        while (open.size() != 0) @(posedge clk);
        repeat (4) @(posedge clk);
        continue;
      end

      // reset in mid-job, with the next request waiting as reset ends
      if (index % RESET_EVERY == RESET_EVERY - 1) begin
        repeat ($urandom_range(1, 60)) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        open.delete();
        resets++;
        repeat ($urandom_range(1, 4)) @(posedge clk);
        rst_n <= 1'b1;
        continue;
      end

      // half of the requests follow at once, the rest after an idle gap
      gap = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 40);
      if (gap != 0 || index == cases.size() - 1) begin
        req_valid <= 1'b0;
        req       <= '0;
        repeat (gap) @(posedge clk);
      end
    end

    span = 0;
    while (open.size() != 0 && span < CASE_LIMIT) begin
      @(posedge clk);
      span++;
    end
    repeat (5) @(posedge clk);

    // port NUM_CORES is the encoder
    for (int port = 0; port <= NUM_CORES; port++) begin
      $display("port %0d: %0d slot writes", port, port_writes[port]);
      if ((all_ports || (all_cores && (port < NUM_CORES))) && (port_writes[port] == 0)) begin
        $display("TEST FAILED: no write reached port %0d", port);
        errors++;
      end
    end

    if (open.size() != 0) begin
      $display("TEST FAILED: %0d cases did not finish", open.size());
    end else if (isolated && timed != finished) begin
      $display("TEST FAILED: %0d of %0d cases without a construction time", finished - timed,
               finished);
    end else if (finished == 0) begin
      $display("TEST FAILED: no cases in %s", path);
    end else if (errors != 0) begin
      $display("TEST FAILED: %0d errors in %0d cases", errors, finished);
    end else begin
      $display("TEST PASSED: %0d cases, %0d resets in mid-job", finished, resets);
    end
    $finish;
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  initial begin
    #20ms;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
