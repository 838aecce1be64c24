// ============================================================================
// tb_intake.sv : LLR intake unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_intake;

  import gw_pkg::*;

  localparam int unsigned WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.302 clk = !clk;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  logic       [        63:0]      tdata;
  logic       [         3:0]      tuser;
  logic                           tlast;
  logic                           tvalid;
  logic                           tready;
  logic                           cfg_we;
  logic       [         3:0]      cfg_idx;
  tag_cfg_t                       cfg;
  tag_state_t [NUM_TAGS-1:0]      state;
  logic       [NUM_TAGS-1:0][4:0] readers;
  logic                           ar_valid;
  logic                           ar_ready;
  mem_cmd_t                       ar;
  logic                           r_valid;
  logic                           r_ready;
  mem_rdata_t                     r;
  logic                           aw_valid;
  logic                           aw_ready;
  mem_cmd_t                       aw;
  logic                           w_valid;
  logic                           w_ready;
  mem_wdata_t                     w;
  logic                           b_valid;
  logic                           b_ready;
  logic       [         1:0]      b_resp;
  logic       [ NUM_ERR-1:0]      err;
  logic       [         3:0]      err_tag;

  gw_intake dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_axis_tdata_i    (tdata),
      .s_axis_tuser_i    (tuser),
      .s_axis_tlast_i    (tlast),
      .s_axis_tvalid_i   (tvalid),
      .s_axis_tready_o   (tready),
      .tag_cfg_we_i      (cfg_we),
      .tag_cfg_idx_i     (cfg_idx),
      .tag_cfg_i         (cfg),
      .tag_arm_wait_i    (1'b0),
      .tag_arm_wait_idx_i('0),
      .tag_state_o       (state),
      .tag_readers_i     (readers),
      .mem_ar_valid_o    (ar_valid),
      .mem_ar_ready_i    (ar_ready),
      .mem_ar_o          (ar),
      .mem_r_valid_i     (r_valid),
      .mem_r_ready_o     (r_ready),
      .mem_r_i           (r),
      .mem_aw_valid_o    (aw_valid),
      .mem_aw_ready_i    (aw_ready),
      .mem_aw_o          (aw),
      .mem_w_valid_o     (w_valid),
      .mem_w_ready_i     (w_ready),
      .mem_w_o           (w),
      .mem_b_valid_i     (b_valid),
      .mem_b_ready_o     (b_ready),
      .mem_b_resp_i      (b_resp),
      .err_o             (err),
      .err_tag_o         (err_tag)
  );

  // --------------------------------------------------------------------------
  // Common
  // --------------------------------------------------------------------------

  int unsigned failures = 0;
  longint      cycle = 0;
  int unsigned seed = 1;

  always @(posedge clk) cycle <= cycle + 1;

  // The stimulus samples the DUT and the cycle count in the preponed region
  // of each edge and drives its inputs at the falling edge.
  clocking cb @(posedge clk);
    input tready;
    input cycle;
  endclocking

  task automatic fail(input string text);
    failures++;
    $display("ERROR t=%0d %s", cycle, text);
  endtask

  // Each process draws from a generator of its own. Processes that wake on
  // the same edge run in an order the simulator chooses, so a shared one
  // would give each build different stimulus for the same seed.
  typedef enum int unsigned {
    STREAM_STIMULUS,
    STREAM_READERS,
    STREAM_READY,
    STREAM_READ,
    STREAM_WRITE,
    STREAM_COUNT
  } stream_e;

  int unsigned random_state[STREAM_COUNT];

  function automatic int unsigned draw(input stream_e stream, input int unsigned range);
    random_state[stream] = random_state[stream] * 1103515245 + 12345;
    return (random_state[stream] >> 8) % range;
  endfunction

  function automatic logic [7:0] sat_add(input logic [7:0] a, input logic [7:0] b);
    int sum;
    sum = int'($signed(a)) + int'($signed(b));
    if (sum > 127) sum = 127;
    if (sum < -128) sum = -128;
    return 8'(sum);
  endfunction

  // --------------------------------------------------------------------------
  // Memory model
  // --------------------------------------------------------------------------

  logic        [7:0] mem                    [longint];
  bit                slow_memory = 0;
  int unsigned       b_latency = 10;
  int                read_error_burst = -1;
  int                write_error_burst = -1;
  int unsigned       reads_seen = 0;
  int unsigned       writes_seen = 0;

  typedef struct {
    longint      addr;
    int unsigned beats;
    longint      due;
    bit          bad;
  } burst_t;

  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  int unsigned read_beat = 0;
  int unsigned write_beat = 0;

  function automatic logic [7:0] peek(input longint addr);
    return mem.exists(addr) ? mem[addr] : 8'(addr * 7 + 3);
  endfunction

  task automatic check_burst(input string kind, input mem_cmd_t cmd);
    longint first;
    longint last;
    first = longint'(cmd.addr);
    last  = first + 16 * (longint'(cmd.len) + 1) - 1;
    if (cmd.addr[3:0] != 4'd0) fail($sformatf("%s at %0h not aligned", kind, cmd.addr));
    if ((first >> 12) != (last >> 12)) fail($sformatf("%s at %0h crosses 4 KB", kind, cmd.addr));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
    end else begin
      ar_ready <= !slow_memory || (draw(STREAM_READY, 3) != 0);
      aw_ready <= !slow_memory || (draw(STREAM_READY, 3) != 0);
      w_ready  <= !slow_memory || (draw(STREAM_READY, 4) != 0);
    end
  end

  // reads
  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid   <= 1'b0;
      r         <= '0;
      read_beat <= 0;
      reads.delete();
    end else begin
      if (ar_valid && ar_ready) begin
        burst_t burst;
        check_burst("read", ar);
        burst.addr  = longint'(ar.addr);
        burst.beats = int'(ar.len) + 1;
        burst.due   = cycle + (slow_memory ? 6 + draw(STREAM_READ, 30) : 6);
        burst.bad   = (int'(reads_seen) == read_error_burst);
        reads_seen++;
        reads.push_back(burst);
      end
      if (r_valid && r_ready) r_valid <= 1'b0;
      if ((!r_valid || r_ready) && (reads.size() != 0) && (reads[0].due <= cycle) &&
          (!slow_memory || (draw(
              STREAM_READ, 4
          ) != 0))) begin
        longint addr;
        addr = reads[0].addr + 16 * read_beat;
        r_valid <= 1'b1;
        for (int b = 0; b < 16; b++) r.data[8*b+:8] <= peek(addr + b);
        r.resp <= (reads[0].bad && (read_beat == 0)) ? 2'b10 : 2'b00;
        r_burst_addr <= reads[0].addr;
        r.last <= (read_beat == reads[0].beats - 1);
        if (read_beat == reads[0].beats - 1) begin
          void'(reads.pop_front());
          read_beat <= 0;
        end else begin
          read_beat <= read_beat + 1;
        end
      end
    end
  end

  // writes
  always @(posedge clk) begin
    if (!rst_n) begin
      write_beat <= 0;
      writes.delete();
      responses.delete();
    end else begin
      if (aw_valid && aw_ready) begin
        burst_t burst;
        check_burst("write", aw);
        burst.addr  = longint'(aw.addr);
        burst.beats = int'(aw.len) + 1;
        burst.due   = 0;
        burst.bad   = (int'(writes_seen) == write_error_burst);
        writes_seen++;
        writes.push_back(burst);
      end
      if (w_valid && w_ready) begin
        longint addr;
        if (writes.size() == 0) begin
          fail("W beat without a burst");
        end else begin
          addr = writes[0].addr + 16 * write_beat;
          for (int b = 0; b < 16; b++) begin
            if (w.strb[b]) mem[addr+b] = w.data[8*b+:8];
          end
          if (w.last != (write_beat == writes[0].beats - 1)) fail("WLAST misplaced");
          if (write_beat == writes[0].beats - 1) begin
            burst_t done;
            done     = writes.pop_front();
            done.due = cycle + (slow_memory ? 2 + draw(STREAM_WRITE, b_latency) : 2);
            responses.push_back(done);
            write_beat <= 0;
          end else begin
            write_beat <= write_beat + 1;
          end
        end
      end
    end
  end

  // The burst on B is a register like B itself, so the model reads the
  // response being taken and never the one queued behind it.
  burst_t b_burst;
  longint r_burst_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_resp  <= 2'b00;
    end else begin
      if (b_valid && b_ready) b_valid <= 1'b0;
      if ((!b_valid || b_ready) && (responses.size() != 0) && (responses[0].due <= cycle)) begin
        burst_t next;
        next = responses.pop_front();
        b_burst <= next;
        b_valid <= 1'b1;
        b_resp  <= next.bad ? 2'b10 : 2'b00;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference tag model
  // --------------------------------------------------------------------------

  typedef struct {
    longint      addr;
    int unsigned len;
    bit          accumulate;
    int unsigned gen;
    bit          armed;
    bit          writing;
    bit          error;
    bit          bad;
    int unsigned pending_beats;
    int unsigned segments;
  } tag_model_t;

  tag_model_t                      model                [NUM_TAGS];
  logic        [         7:0]      expect_mem           [longint];
  bit                              changed_q            [NUM_TAGS];
  longint                          clear_from           [NUM_TAGS];
  bit                              skip_content         [NUM_TAGS];

  // stream position of the segment in flight
  bit                              in_segment = 0;
  int unsigned                     seg_tag;
  int unsigned                     seg_beat;
  bit                              seg_dropping;
  bit                              seg_new = 0;

  // first-beat rule of the previous cycle
  logic        [NUM_TAGS-1:0][4:0] readers_prev;
  bit                              offer_prev = 0;
  bit                              allow_prev = 0;
  bit                              idle_prev = 0;

  logic        [ NUM_ERR-1:0]      expect_err;
  logic        [         3:0]      expect_err_tag;
  bit                              expect_err_tag_valid;

  function automatic int unsigned tag_of(input longint addr);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (model[t].armed && (addr >= model[t].addr) && (addr < model[t].addr + 16 * ((model[t].len + 15) / 16))) begin
        return t;
      end
    end
    return NUM_TAGS;
  endfunction

  task automatic check_content(input int unsigned t);
    longint last;
    last = model[t].addr + 16 * ((model[t].len + 15) / 16);
    for (longint a = model[t].addr; a < last; a++) begin
      if (peek(a) !== (expect_mem.exists(a) ? expect_mem[a] : peek(a))) begin
        fail($sformatf("tag %0d byte %0h: %0h, expected %0h", t, a, peek(a), expect_mem[a]));
        break;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      logic [NUM_ERR-1:0] errors;
      int                 error_tag;
      bit                 changed   [NUM_TAGS];
      errors    = '0;
      error_tag = -1;
      for (int t = 0; t < NUM_TAGS; t++) changed[t] = 0;

      // compare the state shown in this cycle
      for (int t = 0; t < NUM_TAGS; t++) begin
        if ((state[t].gen != 8'(model[t].gen)) || (state[t].armed != model[t].armed) ||
            (state[t].writing != model[t].writing) || (state[t].error != model[t].error)) begin
          fail($sformatf(
               "tag %0d state gen %0d armed %0b writing %0b error %0b, expected %0d %0b %0b %0b",
               t,
               state[t].gen,
               state[t].armed,
               state[t].writing,
               state[t].error,
               model[t].gen,
               model[t].armed,
               model[t].writing,
               model[t].error
               ));
        end
      end
      if (err !== expect_err) fail($sformatf("err_o %b, expected %b", err, expect_err));
      if (expect_err_tag_valid && (err_tag !== expect_err_tag)) begin
        fail($sformatf("err_tag_o %0d, expected %0d", err_tag, expect_err_tag));
      end

      // First-beat rule. A first beat offered in cycle d is taken in d + 1
      // only if, in d, the tag is armed, not writing and was not writing in
      // d - 3 to d - 1, the reader count the intake received in d - 1 is
      // zero and no arm of the tag is applied; an unarmed tag is dropped
      // unless an arm is applied. With no segment in flight anywhere it is
      // then taken.
      if (!in_segment && tready) begin
        if (!offer_prev) fail("first beat taken in the first cycle it was offered");
        else if (!allow_prev) fail($sformatf("tag %0d: first beat taken against the rule", tuser));
      end else if (!in_segment && offer_prev && allow_prev && idle_prev) begin
        fail($sformatf("tag %0d: first beat held although the rule lets it in", tuser));
      end
      offer_prev = 0;
      allow_prev = 0;
      idle_prev  = 1;
      for (int t = 0; t < NUM_TAGS; t++) if (model[t].writing) idle_prev = 0;
      if (tvalid && !in_segment && !tready) begin
        int unsigned t;
        bit          arming;
        t          = tuser;
        arming     = cfg_we && (cfg_idx == 4'(t));
        offer_prev = 1;
        if (!model[t].armed) begin
          allow_prev = !arming;
        end else begin
          allow_prev = !arming && !model[t].writing && (clear_from[t] + 3 <= cycle) &&
              (readers_prev[t] == 0);
        end
      end

      // a segment counts from the cycle its TREADY rises
      if (tvalid && tready && !in_segment) begin
        in_segment   = 1;
        seg_tag      = tuser;
        seg_beat     = 0;
        seg_dropping = 0;
        seg_new      = 1;
      end

      // host arm, refused while busy or with TAG_LEN outside 1 to 8192
      if (cfg_we) begin
        int unsigned t;
        bit          busy;
        bit          length_bad;
        t          = cfg_idx;
        busy       = model[t].writing || (readers_prev[t] != 0) || (in_segment && (seg_tag == t));
        length_bad = (cfg.len == 0) || (cfg.len > 8192);
        if (busy || length_bad) begin
          errors[ERR_TAG_REARM] = 1;
          error_tag = int'(t);
        end else begin
          model[t].addr       = longint'(cfg.addr);
          model[t].len        = cfg.len;
          model[t].accumulate = cfg.accumulate;
          model[t].armed      = 1;
          model[t].error      = 0;
          changed[t]          = 1;
        end
      end

      // stream beats
      if (tvalid && tready) begin
        int unsigned t;
        int unsigned expect_beats;
        if (seg_new) begin
          t       = seg_tag;
          seg_new = 0;
          if (!model[t].armed) begin
            seg_dropping = 1;
            errors[ERR_TAG_LEN] = 1;
            error_tag = int'(t);
            model[t].error = 1;
          end else begin
            if (model[t].writing)
              fail($sformatf("tag %0d: segment taken while writes are pending", t));
            if (changed_q[t])
              fail($sformatf("tag %0d: segment taken in the cycle after a state change", t));
            model[t].writing       = 1;
            model[t].bad           = 0;
            model[t].pending_beats = (model[t].len + 15) / 16;
            skip_content[t]        = 0;
            for (
                longint a = model[t].addr; a < model[t].addr + 16 * model[t].pending_beats; a++
            ) begin
              if (!expect_mem.exists(a)) expect_mem[a] = peek(a);
            end
          end
        end
        t = seg_tag;
        expect_beats = (model[t].len + 7) / 8;
        if (!seg_dropping) begin
          for (int lane = 0; lane < 8; lane++) begin
            int unsigned index;
            longint      addr;
            index = 8 * seg_beat + lane;
            addr  = model[t].addr + index;
            if (index < model[t].len) begin
              if (!expect_mem.exists(addr)) expect_mem[addr] = peek(addr);
              expect_mem[addr] = model[t].accumulate ? sat_add(expect_mem[addr], tdata[8*lane+:8]) :
                  tdata[8*lane+:8];
            end
          end
          if ((tlast && (seg_beat + 1 != expect_beats)) || (!tlast && (seg_beat + 1 == expect_beats))) begin
            errors[ERR_TAG_LEN] = 1;
            error_tag = int'(t);
            model[t].error = 1;
            model[t].bad = 1;
            seg_dropping = !tlast;
          end
          seg_beat++;
        end
        if (tlast) in_segment = 0;
      end

      // read errors
      if (r_valid && r_ready && r.resp[1]) begin
        int unsigned t;
        t = tag_of(r_burst_addr);
        errors[ERR_TAG_MEM] = 1;
        if (t < NUM_TAGS) begin
          if (error_tag < 0) error_tag = int'(t);
          model[t].error = 1;
          model[t].bad = 1;
          skip_content[t] = 1;
        end
      end

      // write responses
      if (b_valid && b_ready) begin
        burst_t      done;
        int unsigned t;
        done = b_burst;
        t    = tag_of(done.addr);
        if (t >= NUM_TAGS) begin
          fail($sformatf("response for %0h outside every buffer", done.addr));
        end else begin
          if (done.bad) begin
            errors[ERR_TAG_MEM] = 1;
            if (error_tag < 0) error_tag = int'(t);
            model[t].error  = 1;
            model[t].bad    = 1;
            skip_content[t] = 1;
          end
          if (done.beats > model[t].pending_beats)
            fail($sformatf("tag %0d: more beats written than planned", t));
          model[t].pending_beats -= done.beats;
          if (model[t].pending_beats == 0) begin
            model[t].writing = 0;
            changed[t]       = 1;
            clear_from[t]    = cycle + 1;
            if (!model[t].bad) model[t].gen = (model[t].gen + 1) % 256;
            model[t].segments++;
            if (!skip_content[t]) begin
              check_content(t);
            end else begin
              for (
                  longint a = model[t].addr;
                  a < model[t].addr + 16 * ((model[t].len + 15) / 16);
                  a++
              ) begin
                expect_mem[a] = peek(a);
              end
            end
          end
        end
      end

      expect_err           <= errors;
      expect_err_tag       <= 4'(error_tag);
      expect_err_tag_valid <= (error_tag >= 0) && ($countones(errors) == 1);
      for (int t = 0; t < NUM_TAGS; t++) changed_q[t] <= changed[t];
      readers_prev = readers;
    end else begin
      // the memory keeps what was written before the reset
      for (int t = 0; t < NUM_TAGS; t++) begin
        model[t].gen     = 0;
        model[t].armed   = 0;
        model[t].writing = 0;
        model[t].error   = 0;
        model[t].bad     = 0;
        changed_q[t] <= 0;
        clear_from[t] = -100;
      end
      in_segment   = 0;
      seg_new      = 0;
      offer_prev   = 0;
      allow_prev   = 0;
      readers_prev = '0;
      expect_mem.delete();
      expect_err           <= '0;
      expect_err_tag_valid <= 0;
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  bit     stream_gaps = 0;
  bit     abort_stream = 0;
  longint offered;

  task automatic arm(input int unsigned t, input longint addr, input int unsigned len,
                     input bit accumulate);
    @(negedge clk);
    cfg_we         = 1'b1;
    cfg_idx        = 4'(t);
    cfg.addr       = ADDR_W'(addr);
    cfg.len        = (E_W + 1)'(len);
    cfg.accumulate = accumulate;
    @(negedge clk);
    cfg_we = 1'b0;
  endtask

  // beats of one segment, tlast on beat last_beat
  task automatic send(input int unsigned t, input int unsigned last_beat, input int unsigned scale,
                      output longint first_cycle, output longint last_cycle);
    for (int unsigned beat = 0; beat <= last_beat; beat++) begin
      @(negedge clk);
      while (stream_gaps && (draw(
          STREAM_STIMULUS, 4
      ) == 0)) begin
        tvalid = 1'b0;
        @(negedge clk);
      end
      tvalid = 1'b1;
      if (beat == 0) offered = cycle + 1;
      tuser = 4'(t);
      tlast = (beat == last_beat);
      for (int lane = 0; lane < 8; lane++)
      tdata[8*lane+:8] = 8'(int'(draw(STREAM_STIMULUS, 2 * scale + 1)) - int'(scale));
      @(cb);
      while (!cb.tready && !abort_stream) @(cb);
      if (abort_stream) break;
      if (beat == 0) first_cycle = offered;
      last_cycle = cb.cycle;
    end
    @(negedge clk);
    tvalid = 1'b0;
  endtask

  task automatic wait_idle(input int unsigned t);
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    while (model[t].writing || in_segment || b_valid || (responses.size() != 0) || (writes.size() != 0)) begin
      @(negedge clk);
      waited++;
      if (waited > 20000) begin
        fail($sformatf("tag %0d never finished", t));
        break;
      end
    end
    repeat (3) @(negedge clk);
  endtask

  task automatic expect_held(input int unsigned cycles);
    for (int unsigned i = 0; i < cycles; i++) begin
      @(cb);
      if (tvalid && cb.tready) fail("beat taken while it should be held");
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  initial begin
    longint first;
    longint last;
    int unsigned gen_before;
    int unsigned reset_delay;
    int unsigned writes_before;

    tvalid  = 1'b0;
    tdata   = '0;
    tuser   = '0;
    tlast   = 1'b0;
    cfg_we  = 1'b0;
    cfg_idx = '0;
    cfg     = '0;
    readers = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      model[t] = '{default: 0};
      changed_q[t] = 0;
      skip_content[t] = 0;
    end
    expect_err = '0;
    void'($value$plusargs("seed=%d", seed));
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      random_state[stream] = seed ^ (32'h9E37_79B9 * (stream + 1));
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // overwrite at full rate
    arm(0, 32'h0001_0000, 1024, 0);
    send(0, 127, 127, first, last);
    wait_idle(0);
    $display("overwrite: 128 beats in %0d cycles from the first offer (%.2f beats per cycle)",
             last - first + 1, 128.0 / real'(last - first + 1));
    if (last - first + 1 > 129) fail("overwrite does not sustain one beat per cycle");

    // overwrite across a 4 KB boundary, length not a multiple of 16
    arm(1, 32'h0001_1F80, 1000, 0);
    send(1, 124, 60, first, last);
    wait_idle(1);

    // accumulate across two SS blocks, saturating
    arm(2, 32'h0002_0000, 864, 1);
    send(2, 107, 127, first, last);
    wait_idle(2);
    send(2, 107, 127, first, last);
    wait_idle(2);
    $display("accumulate: 108 beats in %0d cycles from the first offer (%.2f beats per cycle)",
             last - first + 1, 108.0 / real'(last - first + 1));

    // hold while readers are non-zero, refused arm meanwhile
    arm(3, 32'h0003_0000, 64, 0);
    readers[3] = 5'd2;
    fork
      send(3, 7, 20, first, last);
      begin
        expect_held(40);
        arm(3, 32'h0003_4000, 64, 0);
        expect_held(10);
        @(negedge clk);
        readers[3] = 5'd0;
      end
    join
    wait_idle(3);

    // hold while the previous segment of the tag waits for responses
    slow_memory = 1;
    b_latency   = 200;
    arm(4, 32'h0004_0000, 256, 0);
    gen_before = model[4].gen;
    send(4, 31, 50, first, last);
    fork
      send(4, 31, 50, first, last);
      begin
        @(posedge clk);
        arm(4, 32'h0004_8000, 256, 0);
      end
    join
    wait_idle(4);
    if (model[4].gen != (gen_before + 2) % 256) fail("tag 4 generation did not advance twice");
    b_latency   = 10;

    // random backpressure on both sides
    stream_gaps = 1;
    arm(5, 32'h0005_0000, 500, 1);
    for (int i = 0; i < 3; i++) begin
      send(5, 62, 100, first, last);
      wait_idle(5);
    end

    // early and late TLAST
    arm(6, 32'h0006_0000, 100, 0);
    gen_before = model[6].gen;
    send(6, 4, 30, first, last);
    wait_idle(6);
    send(6, 19, 30, first, last);
    wait_idle(6);
    if (model[6].gen != gen_before) fail("tag 6 generation advanced after bad segments");
    arm(6, 32'h0006_0000, 100, 0);
    send(6, 12, 30, first, last);
    wait_idle(6);

    // segment on an unarmed tag
    send(9, 3, 30, first, last);
    wait_idle(9);
    send(9, 0, 30, first, last);
    wait_idle(9);

    // arms with TAG_LEN 0 and 8193, on an unarmed and on an armed tag
    writes_before = writes_seen;
    arm(9, 32'h0009_0000, 0, 0);
    if (state[9].armed) fail("tag 9 armed with TAG_LEN 0");
    send(9, 1, 30, first, last);
    wait_idle(9);
    arm(9, 32'h0009_0000, 8193, 0);
    if (state[9].armed) fail("tag 9 armed with TAG_LEN 8193");
    send(9, 1, 30, first, last);
    wait_idle(9);
    if (writes_seen != writes_before) fail("segment on a refused tag was written");
    arm(0, 32'h0009_8000, 0, 1);
    arm(0, 32'h0009_8000, 8193, 1);
    send(0, 127, 30, first, last);
    wait_idle(0);
    arm(9, 32'h0009_0000, 8192, 0);
    if (!state[9].armed) fail("tag 9 not armed with TAG_LEN 8192");

    // write error response on the first and on the last burst of a segment
    arm(7, 32'h0007_0000, 600, 0);
    write_error_burst = int'(writes_seen);
    send(7, 74, 30, first, last);
    wait_idle(7);
    write_error_burst = int'(writes_seen) + 2;
    send(7, 74, 30, first, last);
    wait_idle(7);
    write_error_burst = -1;
    if (model[7].gen != 0) fail("tag 7 generation advanced after write errors");

    // read error in accumulate mode
    arm(8, 32'h0008_0000, 300, 1);
    read_error_burst = int'(reads_seen) + 1;
    send(8, 37, 30, first, last);
    wait_idle(8);
    read_error_burst = -1;

    // recovery after errors
    arm(7, 32'h0007_0000, 600, 1);
    send(7, 74, 30, first, last);
    wait_idle(7);

    // random traffic over several tags
    for (int t = 10; t < 16; t++)
    arm(t, 32'h0010_0000 + 32'h3000 * t + 16 * draw(STREAM_STIMULUS, 64), 1 + draw(
        STREAM_STIMULUS, 2000), draw(STREAM_STIMULUS, 2));
    for (int i = 0; i < 40; i++) begin
      int unsigned t;
      int unsigned beats;
      int unsigned last_beat;
      t     = 10 + draw(STREAM_STIMULUS, 6);
      beats = (model[t].len + 7) / 8;
      case (draw(
          STREAM_STIMULUS, 10
      ))
        0:       last_beat = draw(STREAM_STIMULUS, beats);
        1:       last_beat = beats + draw(STREAM_STIMULUS, 3);
        default: last_beat = beats - 1;
      endcase

      // The holder keeps its own copy of the tag, because the loop moves on
      // to the next one while it still waits.
      if (draw(STREAM_STIMULUS, 4) == 0) begin
        fork
          begin
            automatic int unsigned held = t;
            @(negedge clk);
            readers[held] = 5'(1 + draw(STREAM_READERS, 3));
            repeat (draw(STREAM_READERS, 30)) @(negedge clk);
            readers[held] = '0;
          end
        join_none
      end
      send(t, last_beat, 1 + draw(STREAM_STIMULUS, 127), first, last);
      if (draw(STREAM_STIMULUS, 3) == 0) wait_idle(t);
      if (model[t].error && (draw(STREAM_STIMULUS, 2) == 0)) begin
        wait_idle(t);
        arm(t, model[t].addr, model[t].len, model[t].accumulate);
      end
    end
    for (int t = 10; t < 16; t++) wait_idle(t);
    readers = '0;
    repeat (50) @(negedge clk);

    // reset in mid-segment with the stream source and memory reset alike,
    // then a beat and an arm offered in the first cycle after reset ends
    stream_gaps = 0;
    slow_memory = 1;
    arm(12, 32'h0012_0000, 4000, 1);
    reset_delay = 40 + draw(STREAM_STIMULUS, 100);
    fork
      send(12, 499, 100, first, last);
      begin
        repeat (reset_delay) @(negedge clk);
        rst_n        = 1'b0;
        abort_stream = 1;
        repeat (2) @(negedge clk);
      end
    join
    tvalid = 1'b0;
    repeat (3) @(negedge clk);
    abort_stream = 0;
    rst_n        = 1'b1;
    fork
      send(13, 3, 50, first, last);
      arm(12, 32'h0012_0000, 64, 0);
    join
    send(12, 7, 50, first, last);
    wait_idle(12);
    if ((model[12].gen != 1) || (state[12].gen != 8'd1))
      fail("tag 12 did not restart from generation 0");

    for (int t = 0; t < NUM_TAGS; t++) begin
      $display("tag %0d: %0d segments, generation %0d, error %0b", t, model[t].segments,
               model[t].gen, model[t].error);
    end
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
