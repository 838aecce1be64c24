// ============================================================================
// tb_enc.sv : encoder unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_enc;

  import gw_pkg::*;

  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned MAX_BITS = 8192;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  logic       job_valid;
  logic       job_ready;
  enc_job_t   job;
  logic       loaded;
  logic       start;
  logic       drop;
  logic       done;
  logic       idle;
  logic       map_wr_valid;
  slot_wr_t   map_wr;
  logic       ar_valid;
  logic       ar_ready;
  mem_cmd_t   ar;
  logic       r_valid;
  logic       r_ready;
  mem_rdata_t r;
  logic       aw_valid;
  logic       aw_ready;
  mem_cmd_t   aw;
  logic       w_valid;
  logic       w_ready;
  mem_wdata_t w;
  logic       b_valid;
  logic       b_ready;
  logic [1:0] b_resp;
  logic       res_valid;
  logic       res_ready;
  enc_res_t   res;
  logic [NUM_ERR-1:0] err;

  gw_enc u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .job_valid_i    (job_valid),
    .job_ready_o    (job_ready),
    .job_i          (job),
    .loaded_o       (loaded),
    .start_i        (start),
    .drop_i         (drop),
    .done_o         (done),
    .idle_o         (idle),
    .map_wr_valid_i (map_wr_valid),
    .map_wr_i       (map_wr),
    .mem_ar_valid_o (ar_valid),
    .mem_ar_ready_i (ar_ready),
    .mem_ar_o       (ar),
    .mem_r_valid_i  (r_valid),
    .mem_r_ready_o  (r_ready),
    .mem_r_i        (r),
    .mem_aw_valid_o (aw_valid),
    .mem_aw_ready_i (aw_ready),
    .mem_aw_o       (aw),
    .mem_w_valid_o  (w_valid),
    .mem_w_ready_i  (w_ready),
    .mem_w_o        (w),
    .mem_b_valid_i  (b_valid),
    .mem_b_ready_o  (b_ready),
    .mem_b_resp_i   (b_resp),
    .res_valid_o    (res_valid),
    .res_ready_i    (res_ready),
    .res_o          (res),
    .err_o          (err)
  );

  // --------------------------------------------------------------------------
  // Memory model: random latency, one read burst served at a time
  // --------------------------------------------------------------------------

  logic [127:0] memory [logic [27:0]];
  int unsigned  seed = 1;
  logic [31:0]  fail_addr;
  int unsigned  errors;

  mem_cmd_t     rd_queue [$];
  mem_cmd_t     wr_queue [$];
  int unsigned  rd_beat;
  int unsigned  wr_beat;
  int unsigned  b_owed;

  function automatic logic [127:0] read_beat(input logic [31:0] addr);
    if (memory.exists(addr[31:4])) return memory[addr[31:4]];
    return '0;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_queue.delete();
      wr_queue.delete();
      rd_beat <= 0;
      wr_beat <= 0;
      b_owed  <= 0;
    end else begin
      if (ar_valid && ar_ready) begin
        rd_queue.push_back(ar);
        if ((32'(ar.addr[11:4]) + 32'(ar.len)) > 255) begin
          $display("TEST FAILED: read burst at %08h of %0d beats crosses 4 KB", ar.addr, ar.len + 1);
          errors++;
        end
      end
      if (r_valid && r_ready) begin
        if (r.last) begin
          void'(rd_queue.pop_front());
          rd_beat <= 0;
        end else begin
          rd_beat <= rd_beat + 1;
        end
      end
      if (aw_valid && aw_ready) begin
        wr_queue.push_back(aw);
        if ((32'(aw.addr[11:4]) + 32'(aw.len)) > 255) begin
          $display("TEST FAILED: write burst at %08h of %0d beats crosses 4 KB", aw.addr, aw.len + 1);
          errors++;
        end
      end
      if (w_valid && w_ready) begin
        mem_cmd_t cmd;
        logic [31:0] addr;
        cmd  = wr_queue[0];
        addr = cmd.addr + 32'(wr_beat * 16);
        memory[addr[31:4]] = w.data;
        if (w.last != (wr_beat == 32'(cmd.len))) begin
          $display("TEST FAILED: WLAST mismatch at beat %0d of burst len %0d", wr_beat, cmd.len);
          errors++;
        end
        if (w.last) begin
          void'(wr_queue.pop_front());
          wr_beat <= 0;
          b_owed  <= b_owed + 1 - ((b_valid && b_ready) ? 1 : 0);
        end else begin
          wr_beat <= wr_beat + 1;
          if (b_valid && b_ready) b_owed <= b_owed - 1;
        end
      end else if (b_valid && b_ready) begin
        b_owed <= b_owed - 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    ar_ready <= ($urandom(seed) % 4) != 0;
    aw_ready <= ($urandom(seed) % 4) != 0;
    w_ready  <= ($urandom(seed) % 3) != 0;
    seed     <= seed + 1;
  end

  always_comb begin
    r_valid = rst_n && (rd_queue.size() != 0);
    r       = '0;
    if (r_valid) begin
      logic [31:0] addr;
      addr   = rd_queue[0].addr + 32'(rd_beat * 16);
      r.data = read_beat(addr);
      r.last = (rd_beat == 32'(rd_queue[0].len));
      r.resp = (addr[31:4] == fail_addr[31:4]) ? 2'b10 : 2'b00;
    end
    b_valid = rst_n && (b_owed != 0);
    b_resp  = 2'b00;
  end

  // --------------------------------------------------------------------------
  // Case runner
  // --------------------------------------------------------------------------

  int unsigned  fd;
  string        word;
  int unsigned  cases;
  int unsigned  cycle;
  logic [MAX_BITS-1:0] expect_bits;

  always_ff @(posedge clk) cycle <= cycle + 1;

  initial begin
    string path;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("TEST FAILED: no +cases file");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
  end

  initial begin
    #(2 * WATCHDOG * 100);
    $display("TEST FAILED: watchdog");
    $finish;
  end

  task automatic run_case(input int unsigned index);
    int unsigned job_type;
    int unsigned a_len;
    int unsigned e_len;
    logic [15:0] rnti;
    int unsigned expect_cycles;
    int unsigned coded_len;
    int unsigned start_cycle;
    int unsigned done_cycle;
    logic [2047:0] payload;
    code_params_t params;
    int unsigned  guard;

    void'($fscanf(fd, " job %d %d %d %h", job_type, a_len, e_len, rnti));
    forever begin
      int unsigned addr;
      logic [127:0] data;
      void'($fscanf(fd, " %s", word));
      if (word != "map") break;
      void'($fscanf(fd, " %d %h", addr, data));
      @(negedge clk);
      map_wr_valid = 1'b1;
      map_wr       = '0;
      map_wr.mem   = SLOT_MEM_NODEMAP;
      map_wr.addr  = SLOT_ADDR_W'(addr);
      map_wr.data  = SLOT_WR_W'(data);
      @(negedge clk);
      map_wr_valid = 1'b0;
    end
    if (word != "payload") begin
      $display("TEST FAILED: case %0d: expected payload, found %s", index, word);
      errors++;
      return;
    end
    void'($fscanf(fd, " %h", payload));
    void'($fscanf(fd, " expect %d %d %h", expect_cycles, coded_len, expect_bits));
    void'($fscanf(fd, " %s", word));

    for (int unsigned beat = 0; beat < 16; beat++) begin
      memory[28'(32'h0001_0000 >> 4) + 28'(beat)] = payload[128*beat+:128];
    end

    params = code_params(job_type_e'(job_type), A_W'(a_len), E_W'(e_len));
    @(negedge clk);
    job_valid     = 1'b1;
    job           = '0;
    job.job_type  = job_type_e'(job_type);
    job.params    = params;
    job.in_addr   = 32'h0001_0000;
    // output buffers start a few beats before a 4 KB page boundary
    job.out_addr  = 32'h0002_1000 + 32'(index % 5) * 32'h1000 - 32'(1 + $urandom(seed) % 40) * 32'h10;
    job.rnti      = rnti;
    job.a_len     = A_W'(a_len);
    job.e_len     = E_W'(e_len);
    do @(posedge clk); while (!job_ready);
    @(negedge clk);
    job_valid = 1'b0;

    guard = 0;
    while (!loaded && guard < 10000) begin
      @(negedge clk);
      guard++;
    end
    repeat ($urandom(seed) % 5) @(negedge clk);
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    guard = 0;
    while (!done && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    done_cycle = cycle;
    if (done_cycle - start_cycle != expect_cycles) begin
      $display("TEST FAILED: case %0d: done after %0d cycles, expected %0d", index,
               done_cycle - start_cycle, expect_cycles);
      errors++;
    end

    res_ready = 1'b1;
    guard = 0;
    while (!res_valid && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    if (res.status != ST_OK) begin
      $display("TEST FAILED: case %0d: status %0d", index, res.status);
      errors++;
    end
    @(negedge clk);
    res_ready = 1'b0;

    for (int unsigned bit_index = 0; bit_index < coded_len; bit_index++) begin
      logic [31:0]  addr;
      logic [127:0] data;
      addr = job.out_addr + 32'(bit_index / 128) * 16;
      data = read_beat(addr);
      if (data[bit_index%128] !== expect_bits[bit_index]) begin
        $display("TEST FAILED: case %0d (type %0d A %0d E %0d): coded bit %0d is %b, expected %b",
                 index, job_type, a_len, e_len, bit_index, data[bit_index%128],
                 expect_bits[bit_index]);
        errors++;
        break;
      end
    end
  endtask

  initial begin
    errors       = 0;
    cases        = 0;
    cycle        = 0;
    fail_addr    = 32'hffff_fff0;
    rst_n        = 1'b0;
    job_valid    = 1'b0;
    job          = '0;
    start        = 1'b0;
    drop         = 1'b0;
    map_wr_valid = 1'b0;
    map_wr       = '0;
    res_ready    = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    forever begin
      int unsigned index;
      if ($fscanf(fd, " case %d", index) != 1) break;
      run_case(index);
      cases++;
    end

    if (cases == 0) begin
      $display("TEST FAILED: no cases read");
    end else if (errors == 0) begin
      $display("encoder: %0d cases", cases);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d cases", errors, cases);
    end
    $finish;
  end

endmodule
