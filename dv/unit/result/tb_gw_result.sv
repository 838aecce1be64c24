// ============================================================================
// tb_gw_result.sv : gw_result unit testbench
// ============================================================================

module tb_gw_result;

  import gw_pkg::*;

  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned NCORES = gw_cfg_pkg::NUM_CORES;
  localparam int unsigned NCTX = NCORES * JOB_SLOTS;
  localparam int unsigned REJ_DEPTH = 4;
  // records taken ahead of a ready one, at most
  localparam int unsigned WAIT_BOUND = NCTX + 1 + REJ_DEPTH;
  localparam int unsigned PAY_BEATS = gw_cfg_pkg::NMAX_DEC / MEM_DATA_W;
  localparam logic [31:0] CPL_BASE = 32'h0080_0000;
  localparam logic [31:0] RES_BASE = 32'h0100_0000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $display(
          "  ctx_free %b enc_free %b idle %b job_valid %b job_ready %b prod %0d cons %0d completed %0d",
          ctx_free, enc_free, idle, job_valid, job_ready, cpl_prod, host_cons, completed);
      $display("  queues %0d %0d enc %0d busy %b done %b head %b pay %b offer %b inw %b",
               core_queue[0].size(), core_queue[NCORES-1].size(), enc_queue.size(), u_dut.busy_q,
               u_dut.done_q, u_dut.head_q, u_dut.pay_q, u_dut.offer_valid_q, u_dut.in_writer_q);
      $finish;
    end
  end

  task automatic fail(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  logic                                         slot_strobe;
  logic                                         job_valid;
  logic                                         job_ready;
  res_job_t                                     job;
  logic                                         rej_free;
  logic        [      NCTX-1:0]                 ctx_free;
  logic                                         enc_free;
  logic        [    NCORES-1:0]                 core_done;
  logic        [    NCORES-1:0]                 core_res_valid;
  logic        [    NCORES-1:0]                 core_res_ready;
  core_res_t   [    NCORES-1:0]                 core_res;
  logic        [    NCORES-1:0]                 core_pay_valid;
  logic        [    NCORES-1:0]                 core_pay_ready;
  logic        [    NCORES-1:0][MEM_DATA_W-1:0] core_pay_data;
  logic        [    NCORES-1:0]                 core_pay_last;
  logic                                         enc_done;
  logic                                         enc_res_valid;
  logic                                         enc_res_ready;
  enc_res_t                                     enc_res;
  logic        [    ADDR_W-1:0]                 cpl_addr;
  logic        [RING_IDX_W-1:0]                 cpl_size;
  logic        [RING_IDX_W-1:0]                 cpl_cons;
  logic        [RING_IDX_W-1:0]                 cpl_prod;
  logic        [           1:0]                 irq_mask;
  logic        [           7:0]                 irq_coalesce;
  logic        [           1:0]                 irq_clear;
  logic        [           1:0]                 irq_status;
  logic                                         irq;
  logic                                         aw_valid;
  logic                                         aw_ready;
  mem_cmd_t                                     aw;
  logic                                         w_valid;
  logic                                         w_ready;
  mem_wdata_t                                   w;
  logic                                         b_valid;
  logic                                         b_ready;
  logic        [           1:0]                 b_resp;
  res_events_t                                  events;
  logic        [   NUM_ERR-1:0]                 err;
  logic        [    ADDR_W-1:0]                 err_addr;
  logic                                         irq_err_set;
  logic                                         idle;

  gw_result #(
      .REJ_DEPTH(REJ_DEPTH)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cycle_count_i   (cycle),
      .slot_strobe_i   (slot_strobe),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_i           (job),
      .rej_free_o      (rej_free),
      .ctx_free_o      (ctx_free),
      .enc_free_o      (enc_free),
      .core_done_i     (core_done),
      .core_res_valid_i(core_res_valid),
      .core_res_ready_o(core_res_ready),
      .core_res_i      (core_res),
      .core_pay_valid_i(core_pay_valid),
      .core_pay_ready_o(core_pay_ready),
      .core_pay_data_i (core_pay_data),
      .core_pay_last_i (core_pay_last),
      .enc_done_i      (enc_done),
      .enc_res_valid_i (enc_res_valid),
      .enc_res_ready_o (enc_res_ready),
      .enc_res_i       (enc_res),
      .cpl_addr_i      (cpl_addr),
      .cpl_size_i      (cpl_size),
      .cpl_cons_i      (cpl_cons),
      .cpl_prod_o      (cpl_prod),
      .irq_mask_i      (irq_mask),
      .irq_coalesce_i  (irq_coalesce),
      .irq_clear_i     (irq_clear),
      .irq_status_o    (irq_status),
      .irq_o           (irq),
      .mem_aw_valid_o  (aw_valid),
      .mem_aw_ready_i  (aw_ready),
      .mem_aw_o        (aw),
      .mem_w_valid_o   (w_valid),
      .mem_w_ready_i   (w_ready),
      .mem_w_o         (w),
      .mem_b_valid_i   (b_valid),
      .mem_b_ready_o   (b_ready),
      .mem_b_resp_i    (b_resp),
      .events_o        (events),
      .err_o           (err),
      .err_addr_o      (err_addr),
      .irq_err_set_i   (irq_err_set),
      .idle_o          (idle)
  );

  // --------------------------------------------------------------------------
  // Job bookkeeping
  // --------------------------------------------------------------------------

  typedef enum int {
    KIND_DEC,
    KIND_SEG,
    KIND_ENC,
    KIND_REJ
  } kind_e;

  typedef struct {
    kind_e             kind;
    int unsigned       job_id;
    logic [1:0]        ring;
    logic [15:0]       desc_index;
    logic [ADDR_W-1:0] result_addr;
    job_type_e         job_type;
    int unsigned       a_len;
    status_e           status;
    status_e           status2;
    int unsigned       core;
    int unsigned       slot;
    int unsigned       core2;
    int unsigned       slot2;
    logic [31:0]       predicted;
    logic [31:0]       predicted2;
    logic [31:0]       actual;
    logic [31:0]       actual2;
    logic [15:0]       cycles;
    logic [15:0]       cycles2;
    logic [19:0]       metric;
    logic [19:0]       metric2;
    logic [15:0]       gap;
    logic [15:0]       gap2;
    logic [1:0]        rnti_idx;
    int unsigned       list_used;
    int unsigned       list_used2;
    int unsigned       mismatches;
    int unsigned       mismatches2;
    int unsigned       first_list;
    int unsigned       attempts;
    int unsigned       last;
    int unsigned       last2;
    logic [31:0]       finish_at;
    logic [31:0]       finish_at2;
    bit                payload[];
    bit                payload2[];
    bit                expect_error;
    int unsigned       bursts_issued;
    int unsigned       bursts_answered;
    int unsigned       last_b_cycle;
    int unsigned       completions;
    logic [31:0]       ready1;
    logic [31:0]       ready2;
    int unsigned       parts_ready;
    logic [31:0]       ready_at;
    int unsigned       queued;
    int unsigned       passed;
  } job_t;

  job_t                     jobs            [int unsigned];
  int unsigned              next_job_id;
  int unsigned              expect_done;
  int unsigned              expect_crc_fail;
  int unsigned              expect_reject;
  int unsigned              expect_deadline;
  int unsigned              expect_miss;
  int unsigned              seen_done;
  int unsigned              seen_crc_fail;
  int unsigned              seen_reject;
  int unsigned              seen_deadline;
  int unsigned              seen_miss;
  int unsigned              seen_errors;
  logic        [ADDR_W-1:0] error_addrs     [$];

  always @(posedge clk) begin
    if (rst_n) begin
      seen_done += events.done;
      seen_crc_fail += events.crc_fail;
      seen_reject += events.reject;
      seen_deadline += events.deadline;
      seen_miss += events.miss;
      if (err[ERR_RESULT]) begin
        seen_errors++;
        if (error_addrs.size() == 0 || error_addrs[0] != err_addr) begin
          fail($sformatf("result error at %h not expected", err_addr));
        end else begin
          void'(error_addrs.pop_front());
        end
      end
      if ((err & ~(NUM_ERR'(1) << ERR_RESULT)) != 0) fail("error bit other than ERR_RESULT");
    end
  end

  // --------------------------------------------------------------------------
  // Age order
  // --------------------------------------------------------------------------

  int unsigned        ready_list     [$];
  int unsigned        cpl_list       [$];
  int unsigned        max_passed = 0;
  int unsigned        max_queued     [4] = '{0, 0, 0, 0};
  int unsigned        order_era = 0;
  logic        [63:0] last_key = '0;

  // A decode is ready in the cycle after its last payload beat, a segmented
  // one after the later segment, and an encode in the cycle after its result.
  function automatic void part_ready(input int unsigned id, input bit second);
    if (second) jobs[id].ready2 = cycle + 1;
    else jobs[id].ready1 = cycle + 1;
    jobs[id].parts_ready++;
    if (jobs[id].kind == KIND_SEG && jobs[id].parts_ready < 2) return;
    jobs[id].ready_at = jobs[id].ready1;
    if (jobs[id].kind == KIND_SEG && jobs[id].ready2 > jobs[id].ready1)
      jobs[id].ready_at = jobs[id].ready2;
    ready_list.push_back(id);
    cpl_list.push_back(id);
  endfunction

  // Completion entries of other records written from the ready cycle on
  task automatic entry_written(input int unsigned written);
    int found;
    found = -1;
    foreach (cpl_list[index]) begin
      if (cpl_list[index] == written) found = index;
      else if (jobs[cpl_list[index]].ready_at <= cycle) jobs[cpl_list[index]].passed++;
    end
    if (found >= 0) begin
      if (jobs[written].passed > max_passed) max_passed = jobs[written].passed;
      if (jobs[written].passed > WAIT_BOUND + gw_result_pkg::RES_LIVE)
        fail($sformatf(
             "%0d completion entries written ahead of job %0d", jobs[written].passed, written));
      cpl_list.delete(found);
    end
  endtask

  // Every record taken by the writer counts against each ready record it
  // passes, and so does a record the writer already holds when one turns
  // ready.
  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned picked;
      int          found;
      int unsigned id;
      foreach (ready_list[index]) begin
        id = ready_list[index];
        if (jobs[id].ready_at == cycle)
          jobs[id].queued = (u_dut.offer_valid_q || u_dut.in_writer_q) ? 1 : 0;
      end
      if (u_dut.pick_load) begin
        picked = u_dut.build.cpl.job_id;
        found  = -1;
        foreach (ready_list[index]) begin
          id = ready_list[index];
          if (jobs[id].ready_at <= cycle) begin
            if (id == picked) found = index;
            else jobs[id].queued++;
          end
        end
        if (found < 0) begin
          fail($sformatf("job %0d taken by the writer before it was ready", picked));
        end else begin
          if (jobs[picked].queued > max_queued[jobs[picked].kind])
            max_queued[jobs[picked].kind] = jobs[picked].queued;
          if (jobs[picked].queued > WAIT_BOUND)
            fail($sformatf(
                 "job %0d taken after %0d records, bound %0d",
                 picked,
                 jobs[picked].queued,
                 WAIT_BOUND
                 ));
          ready_list.delete(found);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Memory model
  // --------------------------------------------------------------------------

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned       len;
    int unsigned       owner;
    bit                is_cpl;
    bit                error;
    int unsigned       cycle;
  } burst_t;

  logic        [MEM_DATA_W-1:0] mem            [logic [ADDR_W-5:0]];
  bit                           mem_err        [logic [ADDR_W-5:0]];
  int unsigned                  owner_of       [logic [ADDR_W-1:0]];
  burst_t                       aw_queue       [$];
  burst_t                       b_queue        [$];
  int unsigned                  last_owner;
  int unsigned                  stall_pct;
  int unsigned                  w_beat;
  bit                           w_burst_err;
  int unsigned                  reset_era;
  bit                           b_hold = 0;
  bit                           write_hold = 0;

  always @(posedge clk) begin
    aw_ready <= ($urandom_range(99) >= stall_pct) && !write_hold;
    if (rst_n && aw_valid && aw_ready) begin
      burst_t item;
      item.addr   = aw.addr;
      item.len    = aw.len;
      item.cycle  = cycle;
      item.is_cpl = (aw.addr >= CPL_BASE) && (aw.addr < CPL_BASE + 32'h1_0000);
      if ((int'(aw.addr[11:4]) + int'(aw.len)) > 255)
        fail($sformatf("AW crosses 4 KB at %h", aw.addr));
      if (aw.addr[3:0] != 0) fail("AW unaligned");
      if (!item.is_cpl) begin
        if (owner_of.exists(aw.addr)) begin
          last_owner = owner_of[aw.addr];
        end else if (aw.addr[11:0] != 0) begin
          fail($sformatf("AW at %h belongs to no record", aw.addr));
        end
        item.owner = last_owner;
        jobs[last_owner].bursts_issued++;
      end
      aw_queue.push_back(item);
    end
    if (rst_n && w_valid && w_ready) begin
      if (aw_queue.size() == 0) begin
        fail("W beat before its AW");
      end else begin
        burst_t              head;
        logic   [ADDR_W-1:0] addr;
        head = aw_queue[0];
        addr = head.addr + ADDR_W'(w_beat * 16);
        mem[addr[ADDR_W-1:4]] = w.data;
        if (mem_err.exists(addr[ADDR_W-1:4])) w_burst_err = 1;
        if (w.strb != '1) fail("partial strobe");
        if (head.is_cpl) begin
          cpl_t entry;
          entry = cpl_t'(w.data);
          if (!jobs.exists(entry.job_id)) begin
            fail($sformatf("completion for unknown job %0d", entry.job_id));
          end else begin
            entry_written(entry.job_id);
            if (jobs[entry.job_id].bursts_answered != jobs[entry.job_id].bursts_issued ||
                jobs[entry.job_id].bursts_issued == 0 || jobs[entry.job_id].last_b_cycle >= head.cycle) begin
              fail($sformatf(
                   "completion of job %0d issued before its record writes were answered",
                   entry.job_id
                   ));
            end
          end
        end
        if (w.last != (w_beat == head.len))
          fail($sformatf("WLAST at beat %0d of %0d", w_beat, head.len));
        if (w_beat == head.len) begin
          head.error = w_burst_err;
          b_queue.push_back(head);
          void'(aw_queue.pop_front());
          w_beat      = 0;
          w_burst_err = 0;
        end else begin
          w_beat++;
        end
      end
    end
    // W waits for its AW, as a subordinate may
    w_ready <= ($urandom_range(99) >= stall_pct) && (aw_queue.size() != 0) && !write_hold;
  end

  initial begin
    b_valid <= 1'b0;
    b_resp  <= OKAY;
    forever begin
      @(posedge clk);
      if (b_queue.size() != 0 && rst_n && !b_hold) begin
        burst_t      head;
        int unsigned era;
        head = b_queue.pop_front();
        era  = reset_era;
        repeat ($urandom_range(4)) @(posedge clk);
        if (era != reset_era) continue;
        b_valid <= 1'b1;
        b_resp  <= head.error ? SLVERR : OKAY;
        @(posedge clk);
        if (!b_ready) fail("B not accepted at once");
        b_valid <= 1'b0;
        if (!head.is_cpl) begin
          jobs[head.owner].bursts_answered++;
          jobs[head.owner].last_b_cycle = cycle;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Attempt plan
  // --------------------------------------------------------------------------

  // list size of attempt k: L_1, min(2 L_1, L), ... up to L
  function automatic int unsigned list_at(input int unsigned first, input int unsigned list,
                                          input int unsigned attempt);
    int unsigned size;
    if (first == 0) return list;
    size = first;
    for (int unsigned step = 1; step < attempt; step++) size = (2 * size < list) ? 2 * size : list;
    return size;
  endfunction

  function automatic int unsigned attempts_of(input int unsigned first, input int unsigned list);
    int unsigned count;
    count = 1;
    while (list_at(first, list, count) < list) count++;
    return count;
  endfunction

  // cycles by which attempt k of a ends ahead of the prediction
  function automatic int unsigned ahead_of(input int unsigned attempts, input int unsigned last,
                                           input int unsigned cycles);
    return (attempts - last) * (cycles + 4);
  endfunction

  // Half of the jobs run adaptive, with a short D so that all their attempts
  // fit between records, and each segment ends at an attempt of its own.
  bit          plan_forced = 0;
  int unsigned forced_first;
  int unsigned forced_list;
  int unsigned forced_last;
  int unsigned forced_last2;

  function automatic void plan_attempts(ref job_t item, input bit adaptive);
    int unsigned list;
    list            = $urandom_range(1, gw_cfg_pkg::LMAX);
    item.first_list = 0;
    if (adaptive && list > 1) begin
      item.first_list = $urandom_range(1, list - 1);
      item.cycles     = 16'($urandom_range(4, 40));
      item.cycles2    = 16'($urandom_range(4, 40));
    end
    if (plan_forced) begin
      list            = forced_list;
      item.first_list = forced_first;
    end
    item.attempts = attempts_of(item.first_list, list);
    item.last     = $urandom_range(1, item.attempts);
    item.last2    = $urandom_range(1, item.attempts);
    if (plan_forced) begin
      item.last  = forced_last;
      item.last2 = forced_last2;
    end
    item.list_used  = list_at(item.first_list, list, item.last);
    item.list_used2 = list_at(item.first_list, list, item.last2);
  endfunction

  // --------------------------------------------------------------------------
  // Payload helpers
  // --------------------------------------------------------------------------

  function automatic logic [MEM_DATA_W-1:0] beat_of(input bit bits[], input int unsigned beat);
    logic [MEM_DATA_W-1:0] value;
    value = '0;
    for (int unsigned index = 0; index < MEM_DATA_W; index++) begin
      if (beat * MEM_DATA_W + index < bits.size()) value[index] = bits[beat*MEM_DATA_W+index];
    end
    return value;
  endfunction

  function automatic void random_bits(ref bit bits[], input int unsigned count);
    bits = new[count];
    foreach (bits[index]) bits[index] = $urandom_range(1);
  endfunction

  // --------------------------------------------------------------------------
  // Core and encoder models
  // --------------------------------------------------------------------------

  int unsigned core_queue[NCORES][$];
  int unsigned core_seg[NCORES][$];
  logic [31:0] core_last_finish[NCORES];
  int unsigned enc_queue[$];
  int unsigned miss_slip[int unsigned];
  int unsigned misreport[int unsigned];

  initial begin
    core_done      <= '0;
    core_res_valid <= '0;
    core_res       <= '0;
    core_pay_valid <= '0;
    core_pay_data  <= '0;
    core_pay_last  <= '0;
    enc_done       <= 1'b0;
    enc_res_valid  <= 1'b0;
    enc_res        <= '0;
  end

  for (genvar core = 0; core < NCORES; core++) begin : g_core
    initial begin
      forever begin
        @(posedge clk);
        if (rst_n && core_queue[core].size() != 0) begin
          int unsigned        id;
          int unsigned        second;
          logic        [31:0] finish;
          bit                 bits   [];
          core_res_t          header;
          int unsigned        beats;
          int unsigned        era;
          era    = reset_era;
          id     = core_queue[core][0];
          second = core_seg[core][0];
          finish = second ? jobs[id].finish_at2 : jobs[id].finish_at;
          if (miss_slip.exists(id) && !second) finish += miss_slip[id];
          while (cycle + 1 < finish && era == reset_era) @(posedge clk);
          if (era != reset_era) continue;
          void'(core_queue[core].pop_front());
          void'(core_seg[core].pop_front());
          core_done[core] <= 1'b1;
          @(posedge clk);
          core_done[core] <= 1'b0;
          if (second) jobs[id].actual2 = cycle;
          else jobs[id].actual = cycle;
          repeat ($urandom_range(3)) @(posedge clk);
          if (era != reset_era) continue;
          header.slot       = second ? jobs[id].slot2[0] : jobs[id].slot[0];
          header.status     = second ? jobs[id].status2 : jobs[id].status;
          header.rnti_idx   = jobs[id].rnti_idx;
          header.metric     = second ? jobs[id].metric2 : jobs[id].metric;
          header.gap        = second ? jobs[id].gap2 : jobs[id].gap;
          header.list_used  = LIST_W'(second ? jobs[id].list_used2 : jobs[id].list_used);
          header.mismatches = KNOWN_CNT_W'(second ? jobs[id].mismatches2 : jobs[id].mismatches);
          if (misreport.exists(id) && !second) begin
            header.list_used   = LIST_W'(misreport[id]);
            jobs[id].list_used = misreport[id];
          end
          bits         = second ? jobs[id].payload2 : jobs[id].payload;
          header.a_seg = A_W'(bits.size());
          core_res[core]       <= header;
          core_res_valid[core] <= 1'b1;
          @(posedge clk);
          // a reset asserted in this cycle refuses the header
          if (!core_res_ready[core] && rst_n) fail("core result header not taken at once");
          core_res_valid[core] <= 1'b0;
          beats = (bits.size() + MEM_DATA_W - 1) / MEM_DATA_W;
          for (int unsigned beat = 0; beat < beats && era == reset_era; beat++) begin
            core_pay_valid[core] <= 1'b1;
            core_pay_data[core]  <= beat_of(bits, beat);
            core_pay_last[core]  <= (beat == beats - 1);
            @(posedge clk);
            if (!core_pay_ready[core] && rst_n) fail("payload beat not taken at once");
            if (beat == beats - 1 || $urandom_range(3) == 0) begin
              core_pay_valid[core] <= 1'b0;
              if (beat != beats - 1) @(posedge clk);
            end
          end
          if (era == reset_era) part_ready(id, second);
        end
      end
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && enc_queue.size() != 0) begin
        int unsigned id;
        int unsigned era;
        era = reset_era;
        id  = enc_queue[0];
        while (cycle + 1 < jobs[id].predicted && era == reset_era) @(posedge clk);
        if (era != reset_era) continue;
        void'(enc_queue.pop_front());
        enc_done <= 1'b1;
        @(posedge clk);
        enc_done <= 1'b0;
        jobs[id].actual = cycle;
        repeat ($urandom_range(20)) @(posedge clk);
        if (era != reset_era) continue;
        enc_res_valid  <= 1'b1;
        enc_res.status <= jobs[id].status;
        @(posedge clk);
        enc_res_valid <= 1'b0;
        part_ready(id, 0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scheduler model
  // --------------------------------------------------------------------------

  // Threads take turns on the job port, and a segment pair goes in one turn.
  bit port_busy;

  task automatic port_take();
    while (port_busy) @(posedge clk);
    port_busy = 1;
  endtask

  task automatic port_give();
    port_busy = 0;
  endtask

  // Reject credits, as the scheduler keeps them. A reject waits for its
  // credit before it takes the port, so records behind it go on.
  int rej_credits;

  always @(posedge clk) begin
    if (rst_n && rej_free) rej_credits++;
  end

  logic [31:0] sent_at;

  task automatic send(input res_job_t value);
    job_valid <= 1'b1;
    job       <= value;
    do @(posedge clk); while (!job_ready);
    sent_at = cycle;
    job_valid <= 1'b0;
    // Keeps this deassertion and the next assertion in separate time steps.
    @(negedge clk);
  endtask

  function automatic res_job_t base_job(input int unsigned id);
    res_job_t value;
    value             = '0;
    value.job_type    = jobs[id].job_type;
    value.job_id      = JOB_ID_W'(id);
    value.ring        = jobs[id].ring;
    value.desc_index  = jobs[id].desc_index;
    value.result_addr = jobs[id].result_addr;
    value.a_len       = A_W'(jobs[id].a_len);
    value.first_list  = LIST_W'(jobs[id].first_list);
    value.attempts    = ATTEMPT_W'(jobs[id].attempts);
    return value;
  endfunction

  // every fifth record starts 32 bytes before a 4 KB boundary
  function automatic logic [ADDR_W-1:0] result_addr_of(input int unsigned id);
    return (id % 5 == 3) ? RES_BASE + ADDR_W'(id * 32'h2000) + 32'hFE0 : RES_BASE + ADDR_W'(id * 32'h2000);
  endfunction

  function automatic int unsigned new_job(input kind_e kind, input job_type_e job_type,
                                          input int unsigned a_len);
    job_t        item;
    int unsigned id;
    id               = next_job_id++;
    item.kind        = kind;
    item.job_id      = id;
    item.ring        = 2'($urandom_range(3));
    item.desc_index  = 16'($urandom);
    item.result_addr = result_addr_of(id);
    item.job_type    = job_type;
    item.a_len       = a_len;
    item.status      = ($urandom_range(3) == 0) ? ST_CRC_FAIL : ST_OK;
    item.status2     = ($urandom_range(3) == 0) ? ST_CRC_FAIL : ST_OK;
    item.cycles      = 16'($urandom);
    item.cycles2     = 16'($urandom);
    item.metric      = 20'($urandom);
    item.metric2     = 20'($urandom);
    item.gap         = 16'($urandom);
    item.gap2        = 16'($urandom);
    item.rnti_idx    = (job_type == JOB_DEC_DCI) ? 2'($urandom_range(3)) : 2'd0;
    item.mismatches  = (id * 7) % (KNOWN_W + 1);
    item.mismatches2 = (id * 11 + 5) % (KNOWN_W + 1);
    plan_attempts(item, (kind == KIND_DEC || kind == KIND_SEG) && $urandom_range(1) == 1);
    jobs[id]                   = item;
    owner_of[item.result_addr] = id;
    return id;
  endfunction

  // A forced finish lets several cores end in one cycle. It never moves a
  // job ahead of the one before it on its core.
  logic [31:0] finish_forced = '0;
  logic [31:0] enc_forced = '0;

  function automatic logic [31:0] finish_on(input int unsigned core);
    logic [31:0] finish;
    finish = (finish_forced != '0) ? finish_forced : cycle + 40 + $urandom_range(30);
    if (core_last_finish[core] + 60 > finish) finish = core_last_finish[core] + 60;
    core_last_finish[core] = finish;
    return finish;
  endfunction

  task automatic wait_ctx(input int unsigned ctx);
    while (!ctx_free[ctx]) @(posedge clk);
  endtask

  task automatic run_decode(input int unsigned core, input int unsigned slot,
                            input job_type_e job_type, input int unsigned a_len,
                            input int unsigned slip);
    int unsigned id;
    res_job_t    value;
    id = new_job(KIND_DEC, job_type, a_len);
    random_bits(jobs[id].payload, a_len);
    jobs[id].core = core;
    jobs[id].slot = slot;
    wait_ctx(core * 2 + slot);
    jobs[id].finish_at = finish_on(core);
    jobs[id].predicted = jobs[id].finish_at +
        ahead_of(jobs[id].attempts, jobs[id].last, jobs[id].cycles);
    value = base_job(id);
    value.kind = RES_ADMIT_CORE;
    value.core = CORE_W'(core);
    value.slot = 1'(slot);
    value.cycles = jobs[id].cycles;
    value.predicted_finish = jobs[id].predicted;
    if (slip != 0) begin
      miss_slip[id] = slip;
      expect_miss++;
    end
    port_take();
    send(value);
    port_give();
    core_queue[core].push_back(id);
    core_seg[core].push_back(0);
    count_status(jobs[id].status);
  endtask

  task automatic run_segmented(input int unsigned core1, input int unsigned slot1,
                               input int unsigned core2, input int unsigned slot2,
                               input int unsigned a_len);
    int unsigned id;
    int unsigned a_seg;
    res_job_t    value;
    id    = new_job(KIND_SEG, JOB_DEC_UCI, a_len);
    a_seg = (a_len + 1) / 2;
    random_bits(jobs[id].payload, a_seg);
    random_bits(jobs[id].payload2, a_seg);
    if (a_len % 2 == 1) jobs[id].payload[0] = 0;
    jobs[id].core  = core1;
    jobs[id].slot  = slot1;
    jobs[id].core2 = core2;
    jobs[id].slot2 = slot2;
    wait_ctx(core1 * 2 + slot1);
    wait_ctx(core2 * 2 + slot2);
    jobs[id].finish_at = finish_on(core1);
    jobs[id].finish_at2 = finish_on(core2);
    jobs[id].predicted = jobs[id].finish_at +
        ahead_of(jobs[id].attempts, jobs[id].last, jobs[id].cycles);
    jobs[id].predicted2 = jobs[id].finish_at2 +
        ahead_of(jobs[id].attempts, jobs[id].last2, jobs[id].cycles2);
    value = base_job(id);
    value.kind = RES_ADMIT_CORE;
    value.segmented = 1'b1;
    value.filler = a_len[0];
    value.core = CORE_W'(core1);
    value.slot = 1'(slot1);
    value.cycles = jobs[id].cycles;
    value.predicted_finish = jobs[id].predicted;
    port_take();
    send(value);
    core_queue[core1].push_back(id);
    core_seg[core1].push_back(0);
    value.seg2             = 1'b1;
    value.core             = CORE_W'(core2);
    value.slot             = 1'(slot2);
    value.cycles           = jobs[id].cycles2;
    value.predicted_finish = jobs[id].predicted2;
    send(value);
    port_give();
    core_queue[core2].push_back(id);
    core_seg[core2].push_back(1);
    count_status(((jobs[id].status == ST_OK) && (jobs[id].status2 == ST_OK)) ? ST_OK : ST_CRC_FAIL);
  endtask

  task automatic run_encode(input int unsigned a_len);
    int unsigned id;
    res_job_t    value;
    id = new_job(KIND_ENC, JOB_ENC_UCI, a_len);
    jobs[id].status = ($urandom_range(4) == 0) ? ST_MEM_ERR : ST_OK;
    while (!enc_free) @(posedge clk);
    jobs[id].predicted     = (enc_forced != '0) ? enc_forced : cycle + 30 + $urandom_range(40);
    value                  = base_job(id);
    value.kind             = RES_ADMIT_ENC;
    value.cycles           = jobs[id].cycles;
    value.predicted_finish = jobs[id].predicted;
    port_take();
    send(value);
    port_give();
    enc_queue.push_back(id);
    count_status(jobs[id].status);
  endtask

  task automatic run_reject(input status_e status);
    int unsigned id;
    res_job_t    value;
    id              = new_job(KIND_REJ, JOB_DEC_DCI, 40);
    jobs[id].status = status;
    value           = base_job(id);
    value.kind      = RES_REJECT;
    value.status    = status;
    while (rej_credits == 0) @(posedge clk);
    rej_credits--;
    port_take();
    send(value);
    port_give();
    jobs[id].ready_at = sent_at + 2;
    ready_list.push_back(id);
    cpl_list.push_back(id);
    count_status(status);
  endtask

  function automatic void count_status(input status_e status);
    if (status == ST_OK || status == ST_CRC_FAIL) expect_done++;
    if (status == ST_CRC_FAIL) expect_crc_fail++;
    if (status != ST_OK && status != ST_CRC_FAIL) expect_reject++;
    if (status == ST_DEADLINE) expect_deadline++;
  endfunction

  // --------------------------------------------------------------------------
  // Host model: completion ring consumer
  // --------------------------------------------------------------------------

  int unsigned host_cons;
  int unsigned ring_size;
  int unsigned cpl_order   [$];
  bit          host_paused;
  int unsigned completed;

  function automatic logic [31:0] later(input logic [31:0] a, input logic [31:0] b);
    return cycle_after(a, b) ? a : b;
  endfunction

  task automatic check_entry(input cpl_t entry);
    int unsigned        id;
    record_t            want;
    record_t            got;
    bit                 merged[];
    int unsigned        beats;
    logic        [63:0] key;
    id = entry.job_id;
    if (!jobs.exists(id)) return;
    cpl_order.push_back(id);
    key = {jobs[id].ready_at, 32'(source_of(id))};
    if (order_era == reset_era && key <= last_key)
      fail($sformatf(
           "completion of job %0d (ready at %0d, source %0d) out of age order",
           id,
           key[63:32],
           key[31:0]
           ));
    order_era = reset_era;
    last_key  = key;
    if (jobs[id].expect_error)
      fail($sformatf("job %0d completed although its record write failed", id));
    jobs[id].completions++;
    completed++;

    want          = '0;
    want.job_type = jobs[id].job_type;
    want.ring     = jobs[id].ring;
    want.job_id   = JOB_ID_W'(id);
    want.a_len    = A_W'(jobs[id].a_len);
    case (jobs[id].kind)
      KIND_DEC: begin
        want.status           = jobs[id].status;
        want.core             = 1'(jobs[id].core);
        want.core_num         = CORE_W'(jobs[id].core);
        want.rnti_idx         = jobs[id].rnti_idx;
        want.predicted_finish = jobs[id].predicted;
        want.actual_finish    = jobs[id].actual;
        want.metric           = jobs[id].metric;
        want.list_used        = LIST_W'(jobs[id].list_used);
        want.mismatches       = KNOWN_CNT_W'(jobs[id].mismatches);
        want.gap              = jobs[id].gap;
        want.cycles           = jobs[id].cycles;
        merged                = jobs[id].payload;
      end
      KIND_SEG: begin
        int unsigned skip;
        want.status = (jobs[id].status == ST_OK && jobs[id].status2 == ST_OK) ? ST_OK : ST_CRC_FAIL;
        want.core = 1'(jobs[id].core);
        want.core_num = CORE_W'(jobs[id].core);
        want.segmented = 1'b1;
        want.predicted_finish = later(jobs[id].predicted, jobs[id].predicted2);
        want.actual_finish = later(jobs[id].actual, jobs[id].actual2);
        if (jobs[id].actual != jobs[id].actual2) begin
          bit actual_second;
          bit predicted_second;
          actual_second = (want.actual_finish == jobs[id].actual2);
          predicted_second = (want.predicted_finish == jobs[id].predicted2) &&
                             (jobs[id].predicted != jobs[id].predicted2);
          seg_seen[actual_second]++;
          if (actual_second != predicted_second) seg_crossed++;
        end
        want.metric = jobs[id].metric;
        want.list_used = LIST_W'(jobs[id].list_used);
        want.gap = jobs[id].gap;
        want.cycles = jobs[id].cycles;
        want.metric2 = jobs[id].metric2;
        want.list_used2 = LIST_W'(jobs[id].list_used2);
        want.mismatches = KNOWN_CNT_W'(jobs[id].mismatches);
        want.mismatches2 = KNOWN_CNT_W'(jobs[id].mismatches2);
        want.gap2 = jobs[id].gap2;
        want.cycles2 = jobs[id].cycles2;
        skip = jobs[id].a_len % 2;
        merged = new[jobs[id].a_len];
        for (int unsigned index = 0; index < jobs[id].a_len; index++) begin
          if (index + skip < jobs[id].payload.size()) merged[index] = jobs[id].payload[index+skip];
          else merged[index] = jobs[id].payload2[index+skip-jobs[id].payload.size()];
        end
      end
      KIND_ENC: begin
        want.status           = jobs[id].status;
        want.predicted_finish = jobs[id].predicted;
        want.actual_finish    = jobs[id].actual;
        want.cycles           = jobs[id].cycles;
      end
      default: begin
        want.status = jobs[id].status;
      end
    endcase

    if (entry.status != want.status || entry.job_type != want.job_type || entry.ring != want.ring ||
        entry.desc_index != jobs[id].desc_index || entry.result_addr != jobs[id].result_addr ||
        entry.actual_finish != want.actual_finish) begin
      fail($sformatf("completion entry of job %0d wrong", id));
    end
    got = {mem[(jobs[id].result_addr+16)>>4], mem[jobs[id].result_addr>>4]};
    if (got !== want) begin
      fail($sformatf("record of job %0d wrong:\n  got  %p\n  want %p", id, got, want));
    end else begin
      if (want.mismatches != 0) mismatch_seen[0]++;
      if (want.mismatches2 != 0) mismatch_seen[1]++;
    end
    beats = (merged.size() + MEM_DATA_W - 1) / MEM_DATA_W;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      logic [ADDR_W-1:0] addr;
      addr = jobs[id].result_addr + 32 + ADDR_W'(beat * 16);
      if (!mem.exists(addr >> 4) || mem[addr>>4] !== beat_of(merged, beat)) begin
        fail($sformatf(
             "payload beat %0d of job %0d (A %0d, kind %0d) wrong",
             beat,
             id,
             jobs[id].a_len,
             jobs[id].kind
             ));
      end
    end
    if (mem.exists((jobs[id].result_addr + 32 + ADDR_W'(beats * 16)) >> 4)) begin
      fail($sformatf("job %0d wrote past its payload", id));
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && !host_paused && (32'(cpl_prod) != host_cons)) begin
        cpl_t entry;
        repeat ($urandom_range(3)) @(posedge clk);
        entry = cpl_t'(mem[(CPL_BASE+ADDR_W'(host_cons*16))>>4]);
        check_entry(entry);
        host_cons = (host_cons + 1) % ring_size;
        cpl_cons <= RING_IDX_W'(host_cons);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Interrupt watch
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if ($test$plusargs("trace")) begin
      if (job_valid && job_ready)
        $display(
            "%0d admit kind %0d core %0d slot %0d id %0d",
            cycle,
            job.kind,
            job.core,
            job.slot,
            job.job_id
        );
      if (core_done[0])
        $display("%0d done core0 busy %b first %b", cycle, u_dut.busy_q, u_dut.first_q);
      if (core_res_valid[0]) $display("%0d head core0 slot %0d", cycle, core_res[0].slot);
      if (u_dut.task_done) $display("%0d release %b", cycle, u_dut.release_ctx);
    end
  end

  int unsigned cpl_irq_sets;
  int unsigned seg_seen[2] = '{0, 0};
  int unsigned seg_crossed = 0;
  int unsigned mismatch_seen[2] = '{0, 0};
  always @(posedge clk) begin
    if (rst_n && irq_status[IRQ_CPL] && !$past(irq_status[IRQ_CPL])) cpl_irq_sets++;
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  function automatic int unsigned max_a();
    return (gw_cfg_pkg::NMAX_DEC > 512) ? 1012 : 140;
  endfunction

  task automatic wait_all(input int limit);
    for (int waited = 0; waited < limit; waited++) begin
      bit pending;
      pending = 0;
      foreach (jobs[id]) begin
        if (!jobs[id].expect_error && jobs[id].completions == 0) pending = 1;
      end
      if (!pending && idle) break;
      @(posedge clk);
    end
  endtask

  task automatic random_traffic(input int count);
    fork
      begin
        for (int index = 0; index < count; index++) begin
          int unsigned a_len;
          a_len = 12 + $urandom_range(max_a() - 12);
          run_decode(0, index % 2, JOB_DEC_DCI, a_len, 0);
        end
      end
      begin
        for (int index = 0; index < count; index++) begin
          if (NCORES > 1)
            run_decode(NCORES - 1, index % 2, JOB_DEC_PBCH, 32 + $urandom_range(max_a() - 32), 0);
        end
      end
      begin
        for (int index = 0; index < count; index++) begin
          if (NCORES > 2)
            run_decode(1, index % 2, JOB_DEC_UCI, 12 + $urandom_range(max_a() - 12), 0);
        end
      end
      begin
        for (int index = 0; index < count / 3; index++) begin
          repeat ($urandom_range(50)) @(posedge clk);
          run_encode(12 + $urandom_range(100));
        end
      end
    join
  endtask

  // --------------------------------------------------------------------------
  // Three-core scenarios
  // --------------------------------------------------------------------------

  int unsigned meet_cycles = 0;
  int unsigned meet_full_cycles = 0;

  function automatic bit ring_full();
    return ((32'(cpl_prod) + 1) % ring_size) == host_cons;
  endfunction

  always @(posedge clk) begin
    if (rst_n && (NCORES > 2) && (core_done == '1)) begin
      meet_cycles++;
      if (ring_full()) meet_full_cycles++;
    end
  end

  function automatic int unsigned records_started();
    int unsigned count;
    count = 0;
    foreach (jobs[id]) count += (jobs[id].bursts_issued != 0) ? 1 : 0;
    return count;
  endfunction

  // source of a record, which orders records ready in one cycle
  function automatic int unsigned source_of(input int unsigned id);
    case (jobs[id].kind)
      KIND_DEC, KIND_SEG: return jobs[id].core * JOB_SLOTS + jobs[id].slot;
      KIND_ENC: return NCTX;
      default: return NCTX + 1;
    endcase
  endfunction

  task automatic wait_cores_quiet();
    bit busy;
    do begin
      @(posedge clk);
      busy = (enc_queue.size() != 0);
      foreach (core_queue[core]) if (core_queue[core].size() != 0) busy = 1;
    end while (busy);
    // last header and payload beats
    repeat (100) @(posedge clk);
  endtask

  function automatic int unsigned fill_count();
    return gw_result_pkg::RES_LIVE + ring_size - 1;
  endfunction

  // Fills the completion ring and then the live records, so that the next
  // result is held in the offer register.
  task automatic fill_writer();
    int unsigned first;
    int unsigned count;
    int unsigned waited;
    first       = records_started();
    count       = fill_count();
    host_paused = 1;
    for (int index = 0; index < count; index++) begin
      int unsigned a_len;
      a_len = 20 + $urandom_range(max_a() - 20);
      run_decode(index % NCORES, (index / NCORES) % 2, JOB_DEC_UCI, a_len, 0);
    end
    waited = 0;
    while ((records_started() != first + count || !ring_full()) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    repeat (50) @(posedge clk);
    if (!ring_full()) fail("completion ring did not fill");
    if (records_started() != first + count)
      fail($sformatf("%0d records written, expected %0d", records_started() - first, count));
    if (u_dut.u_writer.live_q != gw_result_pkg::RES_LIVE)
      fail($sformatf(
           "%0d live records, expected %0d", u_dut.u_writer.live_q, gw_result_pkg::RES_LIVE));
  endtask

  // Every core ends a job in one cycle with the ring full, twice, and the
  // encoder joins the first meeting. The records wait until the ring drains
  // and must then leave in age order.
  task automatic meet_round(input bit with_segment);
    int unsigned held;
    int unsigned first_cpl;
    int unsigned started;
    int unsigned meets;
    int unsigned waiting[$];
    int unsigned want[$];
    logic [31:0] finish;

    first_cpl = cpl_order.size();
    meets     = meet_full_cycles;
    fill_writer();

    // a reject is taken into the offer register and stays there
    held = next_job_id;
    run_reject(ST_DEADLINE);
    repeat (50) @(posedge clk);
    if (jobs[held].bursts_issued != 0) fail("record written past the live limit");
    started = records_started();

    // slot 1 of each core ends first, and the cores are loaded from the top
    finish  = cycle + 200;
    for (int core = NCORES - 1; core >= 0; core--) begin
      finish_forced = finish;
      waiting.push_back(next_job_id);
      run_decode(core, 1, JOB_DEC_UCI, 12 + $urandom_range(max_a() - 12), 0);
    end
    finish_forced = finish + 200;
    if (with_segment) begin
      waiting.push_back(next_job_id);
      run_segmented(2, 0, 0, 0, 401 + $urandom_range(max_a() - 400));
      waiting.push_back(next_job_id);
      run_decode(1, 0, JOB_DEC_UCI, 12 + $urandom_range(max_a() - 12), 0);
    end else begin
      for (int core = NCORES - 1; core >= 0; core--) begin
        waiting.push_back(next_job_id);
        run_decode(core, 0, JOB_DEC_UCI, 12 + $urandom_range(max_a() - 12), 0);
      end
    end
    finish_forced = '0;
    enc_forced = finish;
    waiting.push_back(next_job_id);
    run_encode(12 + $urandom_range(100));
    enc_forced = '0;
    waiting.push_back(next_job_id);
    run_reject(ST_INVALID);
    if (ctx_free != '0) fail($sformatf("contexts %b free with all six taken", ctx_free));
    foreach (waiting[index]) begin
      int unsigned id;
      id = waiting[index];
      if ((jobs[id].kind == KIND_DEC || jobs[id].kind == KIND_SEG) &&
          jobs[id].finish_at != finish && jobs[id].finish_at != finish + 200)
        fail($sformatf("job %0d not on a meeting cycle", id));
    end

    wait_cores_quiet();
    if (meet_full_cycles != meets + 2)
      fail($sformatf("%0d meetings with the ring full, expected 2", meet_full_cycles - meets));
    if (records_started() != started) fail("record written while the ring was full");
    if (ctx_free != '0) fail("context released while its record waits");

    // expected order: the held reject, then by ready cycle and source
    waiting.sort() with ({jobs[item].ready_at, 32'(source_of(item))});
    want.push_back(held);
    foreach (waiting[index]) want.push_back(waiting[index]);

    host_paused = 0;
    wait_all(20000);
    if (cpl_order.size() != first_cpl + fill_count() + want.size())
      fail($sformatf(
           "%0d completions in the round, expected %0d",
           cpl_order.size() - first_cpl,
           fill_count() + want.size()
           ));
    for (int index = 0; index < want.size(); index++) begin
      int unsigned position;
      position = cpl_order.size() - want.size() + index;
      if (position < cpl_order.size() && cpl_order[position] != want[index])
        fail($sformatf(
             "completion %0d after the fill is job %0d, expected job %0d",
             index,
             cpl_order[position],
             want[index]
             ));
    end
  endtask

  task automatic scenario_meet();
    meet_round(0);
    meet_round(1);
    $display("meet: %0d completions in order at cycle %0d", completed, cycle);
  endtask

  // All six contexts taken at once, by single jobs and segment pairs over
  // every pair of cores, with the first job of each core ending in one
  // cycle in every other round
  task automatic scenario_busy();
    int unsigned meets;
    meets = meet_cycles;
    for (int round = 0; round < 24; round++) begin
      int unsigned        free_ctx[     $];
      bit                 meet;
      bit                 used    [NCORES];
      logic        [31:0] finish;
      meet   = (round % 2 == 0);
      finish = cycle + 150;
      foreach (used[core]) used[core] = 0;
      for (int ctx = 0; ctx < NCTX; ctx++) free_ctx.push_back(ctx);
      free_ctx.shuffle();
      while (free_ctx.size() != 0) begin
        if (!meet && free_ctx.size() >= 2 && $urandom_range(1) == 1) begin
          int unsigned first;
          int unsigned second;
          int unsigned a_len;
          first  = free_ctx.pop_front();
          second = free_ctx.pop_front();
          a_len  = 401 + $urandom_range(max_a() - 400);
          run_segmented(first / 2, first % 2, second / 2, second % 2, a_len);
        end else begin
          int unsigned ctx;
          ctx           = free_ctx.pop_front();
          finish_forced = (meet && !used[ctx/2]) ? finish : '0;
          used[ctx/2]   = 1;
          run_decode(ctx / 2, ctx % 2, JOB_DEC_UCI, 12 + $urandom_range(max_a() - 12), 0);
          finish_forced = '0;
        end
      end
      if (ctx_free != '0)
        fail($sformatf("round %0d: contexts %b free with all six taken", round, ctx_free));
      if (round % 4 == 1) run_encode(12 + $urandom_range(100));
      if (round % 4 == 3) run_reject(ST_LLR_TAG);
      wait_all(20000);
    end
    if (meet_cycles - meets < 12)
      fail($sformatf("%0d cycles with three done pulses, expected 12", meet_cycles - meets));
    $display("busy: %0d completions at cycle %0d", completed, cycle);
  endtask

  // Eight live records, first held by a full ring and then by write
  // responses that do not come
  task automatic scenario_live();
    int unsigned extra;
    int unsigned started;
    int unsigned waited;

    fill_writer();
    if (u_dut.u_writer.u_pending.count_q != gw_result_pkg::RES_LIVE)
      fail("pending completions not full");
    extra = next_job_id;
    run_decode(1, 1, JOB_DEC_UCI, 12 + $urandom_range(max_a() - 12), 0);
    wait_cores_quiet();
    if (jobs[extra].bursts_issued != 0) fail("ninth live record written");
    host_paused = 0;
    wait_all(20000);
    if (jobs[extra].completions != 1) fail("held record lost");

    b_hold  = 1;
    started = records_started();
    for (int index = 0; index < 10; index++) begin
      int unsigned a_len;
      a_len = 12 + $urandom_range(max_a() - 12);
      run_decode(index % NCORES, (index / NCORES) % 2, JOB_DEC_UCI, a_len, 0);
    end
    waited = 0;
    while (records_started() != started + gw_result_pkg::RES_LIVE && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    wait_cores_quiet();
    if (records_started() != started + gw_result_pkg::RES_LIVE)
      fail($sformatf(
           "%0d records written without responses, expected %0d",
           records_started() - started,
           gw_result_pkg::RES_LIVE
           ));
    if (u_dut.u_writer.live_q != gw_result_pkg::RES_LIVE) fail("live count below the limit");
    if (u_dut.u_writer.u_track.count_q != gw_result_pkg::RES_LIVE) fail("write tracker not full");
    b_hold = 0;
    wait_all(20000);
    $display("live: %0d completions at cycle %0d", completed, cycle);
  endtask

  // Short jobs end back to back on every core while the write channels are
  // held off for thousands of cycles, several times, with encode and reject
  // records in the mix.
  bit hold_over;

  task automatic hold_core(input int unsigned core);
    int unsigned slot;
    slot = 0;
    while (!hold_over) begin
      run_decode(core, slot, JOB_DEC_DCI, 12 + $urandom_range(60), 0);
      slot = 1 - slot;
    end
  endtask

  task automatic scenario_hold();
    hold_over = 0;
    fork
      begin
        for (int round = 0; round < 5; round++) begin
          repeat (300 + $urandom_range(700)) @(posedge clk);
          write_hold = 1;
          repeat (2000 + $urandom_range(3000)) @(posedge clk);
          write_hold = 0;
        end
        hold_over = 1;
      end
      for (int core = 0; core < NCORES; core++) begin
        fork
          automatic int unsigned index = core;
          hold_core(index);
        join_none
      end
      while (!hold_over) begin
        repeat (100 + $urandom_range(400)) @(posedge clk);
        if (!hold_over) run_encode(12 + $urandom_range(100));
      end
      while (!hold_over) begin
        repeat (50 + $urandom_range(300)) @(posedge clk);
        if (!hold_over) run_reject(($urandom_range(1) == 0) ? ST_DEADLINE : ST_LLR_TAG);
      end
    join
    wait fork;
    wait_all(50000);
    $display("hold: %0d completions at cycle %0d", completed, cycle);
    $display(
        "hold: longest wait in records taken ahead: decode %0d, encode %0d, reject %0d, bound %0d",
        max_queued[KIND_DEC], max_queued[KIND_ENC], max_queued[KIND_REJ], WAIT_BOUND);
    $display("hold: most completion entries written ahead of a ready record %0d, bound %0d",
             max_passed, WAIT_BOUND + gw_result_pkg::RES_LIVE);
    if (max_queued[KIND_ENC] < NCORES || max_queued[KIND_REJ] < NCORES)
      fail("encode or reject records never waited behind a full set of cores");
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // Every model queue is dropped, and a job without a completion entry must
  // never get one.
  task automatic reset_unit();
    rst_n <= 1'b0;
    @(posedge clk);
    reset_era++;
    rej_credits = REJ_DEPTH;
    aw_queue.delete();
    b_queue.delete();
    w_beat = 0;
    b_valid        <= 1'b0;
    core_done      <= '0;
    core_res_valid <= '0;
    core_pay_valid <= '0;
    enc_done       <= 1'b0;
    enc_res_valid  <= 1'b0;
    foreach (core_queue[core]) begin
      core_queue[core].delete();
      core_seg[core].delete();
    end
    enc_queue.delete();
    ready_list.delete();
    cpl_list.delete();
    foreach (jobs[id]) begin
      if (jobs[id].completions == 0) jobs[id].expect_error = 1;
    end
    repeat (3) @(posedge clk);
    if (ctx_free !== '0 && !idle) fail("not idle in reset");
    host_cons = 0;
    cpl_cons <= '0;
    rst_n    <= 1'b1;
    expect_done = seen_done;
    expect_crc_fail = seen_crc_fail;
    expect_reject = seen_reject;
    expect_deadline = seen_deadline;
  endtask

  // decode, encode and rejects mixed, then segments, a full ring, errors,
  // interrupts and a reset
  task automatic mixed_sequence();
    // decode, encode and rejects mixed, with memory stalls
    fork
      random_traffic(12);
      begin
        run_reject(ST_INVALID);
        run_reject(ST_DEADLINE);
        run_reject(ST_LLR_TAG);
      end
    join
    wait_all(20000);
    $display(
        "phase 1: %0d completions at cycle %0d prod %0d cons %0d idle %0d ctx_free %b live %0d",
        completed, cycle, cpl_prod, host_cons, idle, ctx_free, u_dut.u_writer.live_q);

    // segmented merge, odd and even A, both cores and one core
    if (gw_cfg_pkg::NMAX_DEC > 512) begin
      run_segmented(0, 0, 1, 0, 1013);
      run_segmented(1, 1, 0, 1, 1706);
      run_segmented(0, 0, 0, 1, 361);
      run_segmented(1, 0, 0, 0, 360);
      run_segmented(0, 1, 1, 1, 1023);
      run_segmented(1, 1, 1, 0, 1537);
      if (NCORES > 2) begin
        run_segmented(2, 0, 0, 0, 1011);
        run_segmented(1, 0, 2, 1, 1706);
        run_segmented(2, 1, 2, 0, 777);
      end

      // adaptive segments on two cores ending at different attempts
      plan_forced  = 1;
      forced_first = 1;
      forced_list  = gw_cfg_pkg::LMAX;
      for (int index = 0; index < 8; index++) begin
        forced_last  = (index % 2 == 0) ? 1 : attempts_of(1, gw_cfg_pkg::LMAX);
        forced_last2 = (index % 2 == 0) ? attempts_of(1, gw_cfg_pkg::LMAX) : 1;
        if (index >= 4) forced_last2 = 2;
        run_segmented(index % 2, index / 2 % 2, (index + 1) % 2, index / 2 % 2, 400 + index);
      end
      plan_forced = 0;
      wait_all(20000);
      if (seg_seen[0] == 0 || seg_seen[1] == 0 || seg_crossed == 0)
        fail($sformatf(
             "segment finish orders not all seen: segment 1 later %0d, segment 2 later %0d, crossed %0d",
             seg_seen[0],
             seg_seen[1],
             seg_crossed
             ));
      if (mismatch_seen[1] == 0) fail("no segmented record with a segment 2 mismatch count");
      $display("phase 2: %0d completions at cycle %0d", completed, cycle);
    end

    // a full completion ring stalls the writer and drops nothing
    host_paused = 1;
    fork
      for (int index = 0; index < 6; index++)
      run_decode(index % NCORES, (index / NCORES) % 2, JOB_DEC_DCI, 64, 0);
      repeat (REJ_DEPTH + 2) run_reject(ST_DEADLINE);
    join_none
    repeat (3000) @(posedge clk);
    if (((32'(cpl_prod) + 1) % ring_size) != host_cons) fail("completion ring did not fill");
    if (ctx_free != '0 && $countones(ctx_free) == NCTX)
      fail("contexts released while the ring is full");
    host_paused = 0;
    wait fork;
    wait_all(20000);
    $display("phase 3: %0d completions at cycle %0d", completed, cycle);

    // record write error
    $display("phase 4 at cycle %0d", cycle);
    begin
      int unsigned id;
      id = next_job_id;
      mem_err[(result_addr_of(id)+16)>>4] = 1;
      error_addrs.push_back(result_addr_of(id));
      fork
        run_decode(0, 0, JOB_DEC_DCI, 100, 0);
      join
      jobs[id].expect_error = 1;
      expect_done -= (jobs[id].status == ST_OK || jobs[id].status == ST_CRC_FAIL);
      expect_crc_fail -= (jobs[id].status == ST_CRC_FAIL);
      run_decode(0, 1, JOB_DEC_DCI, 50, 0);
      wait_all(20000);
      repeat (100) @(posedge clk);
      if (seen_errors != 1) fail($sformatf("%0d result errors seen", seen_errors));
      mem_err.delete();
    end

    // a late finish counts as a miss
    run_decode(NCORES - 1, 0, JOB_DEC_DCI, 20, 2);
    wait_all(20000);

    // so do an early finish at the attempt before the one reported and a
    // reported list size beyond the job's own
    plan_forced = 1;
    forced_first = 1;
    forced_list = gw_cfg_pkg::LMAX;
    forced_last = 2;
    forced_last2 = 2;
    misreport[next_job_id] = list_at(1, gw_cfg_pkg::LMAX, 3);
    expect_miss++;
    run_decode(0, 1, JOB_DEC_DCI, 24, 0);
    run_decode(NCORES - 1, 1, JOB_DEC_DCI, 26, 0);
    forced_last = 1;
    misreport[next_job_id] = gw_cfg_pkg::LMAX + 1;
    expect_miss++;
    run_decode(0, 0, JOB_DEC_DCI, 28, 0);
    plan_forced = 0;
    wait_all(20000);

    // interrupt coalescing
    $display("phase 5 at cycle %0d", cycle);
    irq_clear <= 2'b11;
    @(posedge clk);
    irq_clear    <= 2'b00;
    irq_coalesce <= 8'd3;
    @(posedge clk);
    cpl_irq_sets = 0;
    run_reject(ST_INVALID);
    run_reject(ST_INVALID);
    wait_all(5000);
    repeat (20) @(posedge clk);
    if (irq_status[IRQ_CPL]) fail("completion interrupt before the threshold");
    run_reject(ST_INVALID);
    wait_all(5000);
    repeat (5) @(posedge clk);
    if (!irq_status[IRQ_CPL] || !irq) fail("completion interrupt missing at the threshold");
    irq_clear <= 2'b01;
    @(posedge clk);
    irq_clear <= 2'b00;
    run_reject(ST_INVALID);
    wait_all(5000);
    repeat (20) @(posedge clk);
    if (irq_status[IRQ_CPL]) fail("completion interrupt set below the threshold");
    slot_strobe <= 1'b1;
    @(posedge clk);
    slot_strobe <= 1'b0;
    repeat (2) @(posedge clk);
    if (!irq_status[IRQ_CPL]) fail("slot strobe did not flush the completion count");
    irq_mask <= 2'b10;
    repeat (2) @(posedge clk);
    if (irq) fail("masked completion still drives irq_o");
    irq_err_set <= 1'b1;
    @(posedge clk);
    irq_err_set <= 1'b0;
    repeat (2) @(posedge clk);
    if (!irq_status[IRQ_ERR] || !irq) fail("error cause did not raise irq_o");

    $display("phase 6 at cycle %0d", cycle);

    // reset in mid-traffic, then a job in the first cycles after reset
    fork
      run_decode(0, 0, JOB_DEC_DCI, 90, 0);
    join
    repeat (50) @(posedge clk);
    reset_unit();
    run_reject(ST_MEM_ERR);
    run_decode(1 % NCORES, 1, JOB_DEC_DCI, 33, 0);
    wait_all(20000);
    repeat (10) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Source reuse and wait bound
  // --------------------------------------------------------------------------

  localparam int unsigned ENTRY_BOUND = WAIT_BOUND + RES_SLOTS;

  int unsigned          record_writes    [int unsigned];
  logic        [  31:0] taken_at         [int unsigned];
  logic        [  31:0] free_at          [NCTX+1];
  logic        [NCTX:0] free_last = '0;
  logic        [NCTX:0] free_now;
  int unsigned          credits_back = 0;
  logic        [  31:0] credit_at = '0;

  assign free_now = {enc_free, ctx_free};

  // The pick is read inside the unit, as the age checks above do, to time
  // the credit and the release against it.
  always @(posedge clk) begin
    if (rst_n && aw_valid && aw_ready && owner_of.exists(aw.addr)) begin
      if (record_writes.exists(owner_of[aw.addr])) record_writes[owner_of[aw.addr]]++;
      else record_writes[owner_of[aw.addr]] = 1;
    end
    if (rst_n && u_dut.pick_load) taken_at[u_dut.build.cpl.job_id] = cycle;
    if (rst_n && rej_free) begin
      credits_back++;
      credit_at = cycle;
    end
    for (int source = 0; source <= NCTX; source++) begin
      if (rst_n && free_now[source] && !free_last[source]) free_at[source] = cycle;
    end
    free_last = free_now;
  end

  function automatic int unsigned writes_of(input int unsigned ids[$]);
    int unsigned count;
    count = 0;
    foreach (ids[index]) count += record_writes.exists(ids[index]) ? record_writes[ids[index]] : 0;
    return count;
  endfunction

  // The rejects of the fill end completely, so no record is live afterwards.
  task automatic fill_ring(ref int unsigned ids[$]);
    int unsigned waited;
    host_paused = 1;
    for (int index = 0; index < ring_size - 1; index++) begin
      ids.push_back(next_job_id);
      run_reject(ST_DEADLINE);
    end
    waited = 0;
    while (!(ring_full() && idle) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (!ring_full() || !idle) fail("completion ring not full and idle after the fill");
  endtask

  task automatic free_one_entry();
    int unsigned old_cons;
    int unsigned waited;
    old_cons    = host_cons;
    host_paused = 0;
    wait (host_cons != old_cons);
    host_paused = 1;
    waited      = 0;
    while (!ring_full() && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!ring_full()) fail("no completion entry written into a freed ring entry");
  endtask

  task automatic check_once(input int unsigned ids[$]);
    foreach (ids[index]) begin
      int unsigned id;
      int unsigned writes;
      id     = ids[index];
      writes = record_writes.exists(id) ? record_writes[id] : 0;
      if (writes != 1 || jobs[id].completions != 1)
        fail($sformatf(
             "job %0d: record written %0d times, %0d completion entries",
             id,
             writes,
             jobs[id].completions
             ));
    end
  endtask

  task automatic check_order(input int unsigned first, input int unsigned want[$]);
    if (cpl_order.size() != first + want.size())
      fail($sformatf("%0d completions, expected %0d", cpl_order.size() - first, want.size()));
    foreach (want[index]) begin
      if (first + index < cpl_order.size() && cpl_order[first+index] != want[index])
        fail($sformatf(
             "completion %0d is job %0d, expected job %0d",
             index,
             cpl_order[first+index],
             want[index]
             ));
    end
  endtask

  // Rejects R1 to R4 take the four reject entries with the ring full. The
  // core 0 slot 0 record turns ready after R1 is taken, and R5 and R6 are
  // sent on returned credits only after that. With hold_writes the writer
  // is stalled until R6 is in, so the decode turns ready before R1 to R4
  // are written.
  task automatic reuse_round(input bit hold_writes);
    int unsigned        first_cpl;
    int unsigned        decode;
    int unsigned        fill      [$];
    int unsigned        rejects   [$];
    int unsigned        records   [$];
    int unsigned        want      [$];
    int unsigned        credits;
    int unsigned        live;
    logic        [31:0] taken;

    first_cpl = cpl_order.size();
    fill_ring(fill);

    // decode ending well after the first pick
    finish_forced = cycle + 200;
    decode        = next_job_id;
    run_decode(0, 0, JOB_DEC_DCI, 12 + $urandom_range(60), 0);
    finish_forced = '0;

    // R1 to R4
    write_hold = hold_writes;
    credits    = credits_back;
    for (int index = 0; index < REJ_DEPTH; index++) begin
      rejects.push_back(next_job_id);
      run_reject(ST_INVALID);
    end
    while (credits_back == credits) @(posedge clk);
    taken = credit_at - 1;
    if (!taken_at.exists(rejects[0]) || taken_at[rejects[0]] != taken)
      fail("R1 credit not returned in the cycle after its pick");

    while (jobs[decode].parts_ready == 0) @(posedge clk);
    @(posedge clk);
    if (jobs[decode].ready_at <= taken)
      fail($sformatf(
           "decode ready at %0d, not after R1 was taken at %0d", jobs[decode].ready_at, taken));

    // R5 and R6 on returned credits
    for (int index = 0; index < 2; index++) begin
      rejects.push_back(next_job_id);
      run_reject(ST_INVALID);
    end
    repeat (20) @(posedge clk);
    write_hold = 0;
    repeat (300) @(posedge clk);

    // live records only, nothing completed
    for (int index = 0; index < REJ_DEPTH; index++) records.push_back(rejects[index]);
    records.push_back(decode);
    records.push_back(rejects[REJ_DEPTH]);
    records.push_back(rejects[REJ_DEPTH+1]);
    if (!ring_full()) fail("completion entry written with the ring full");
    live = (records.size() < gw_result_pkg::RES_LIVE) ? records.size() : gw_result_pkg::RES_LIVE;
    if (writes_of(records) != live)
      fail($sformatf(
           "%0d records written with the ring full, expected %0d", writes_of(records), live));

    foreach (records[index]) free_one_entry();
    host_paused = 0;
    wait_all(20000);

    foreach (fill[index]) want.push_back(fill[index]);
    foreach (records[index]) want.push_back(records[index]);
    check_order(first_cpl, want);
    check_once(records);
    if (rej_credits != REJ_DEPTH)
      fail($sformatf("%0d reject credits held, expected %0d", rej_credits, REJ_DEPTH));
    $display("reuse: writer %s, R1 taken at %0d, core 0 slot 0 ready at %0d, R5 ready at %0d",
             hold_writes ? "held" : "free", taken, jobs[decode].ready_at,
             jobs[rejects[REJ_DEPTH]].ready_at);
  endtask

  // The encoder and every context but the top one end a job with the ring
  // full, and their records stay live. Each source then takes a second job
  // at once, and the second jobs end with context 0 last and the encoder
  // between the contexts.
  task automatic reuse_context_round();
    int unsigned        first_cpl;
    int unsigned        waited;
    int unsigned        written;
    int unsigned        release_min;
    int unsigned        release_max;
    int unsigned        fill        [$];
    int unsigned        first       [$];
    int unsigned        records     [$];
    int unsigned        want        [$];
    logic        [31:0] start;

    first_cpl = cpl_order.size();
    fill_ring(fill);

    // first jobs
    start = cycle + 100;
    for (int ctx = 0; ctx < NCTX - 1; ctx++) begin
      finish_forced = start + 10 * ctx;
      first.push_back(next_job_id);
      run_decode(ctx / 2, ctx % 2, JOB_DEC_DCI, 12 + $urandom_range(60), 0);
    end
    finish_forced = '0;
    enc_forced    = start + 10 * NCTX;
    first.push_back(next_job_id);
    run_encode(12 + $urandom_range(100));
    enc_forced = '0;

    waited = 0;
    written = writes_of(first);
    while ((written != NCTX || ctx_free != '1 || !enc_free) && waited < 5000) begin
      @(posedge clk);
      waited++;
      written = writes_of(first);
    end
    if (written != NCTX || ctx_free != '1 || !enc_free)
      fail($sformatf(
           "first jobs: %0d records written, contexts %b and encoder %b free",
           written,
           ctx_free,
           enc_free
           ));
    if (!ring_full()) fail("completion entry written with the ring full");

    // release against pick, after the monitor has seen the last rise
    @(posedge clk);
    release_min = '1;
    release_max = 0;
    foreach (first[index]) begin
      int unsigned id;
      int unsigned delay;
      id    = first[index];
      delay = free_at[source_of(id)] - taken_at[id];
      if (delay < release_min) release_min = delay;
      if (delay > release_max) release_max = delay;
    end

    // second jobs, slot 1 from the top core down, then slot 0
    start = cycle + 100;
    for (int rank = 0; rank < NCTX; rank++) begin
      int unsigned core;
      int unsigned slot;
      slot          = (rank < NCORES) ? 1 : 0;
      core          = NCORES - 1 - (rank % NCORES);
      finish_forced = start + 30 * rank;
      records.push_back(next_job_id);
      run_decode(core, slot, JOB_DEC_DCI, 12 + $urandom_range(60), 0);
    end
    finish_forced = '0;
    enc_forced    = start + 15 * NCTX;
    records.push_back(next_job_id);
    run_encode(12 + $urandom_range(100));
    enc_forced = '0;

    wait_cores_quiet();
    if (!ring_full()) fail("completion entry written with the ring full");
    written = writes_of(first) + writes_of(records);
    if (written != gw_result_pkg::RES_LIVE)
      fail($sformatf(
           "%0d records written with the ring full, expected %0d", written, gw_result_pkg::RES_LIVE
           ));

    foreach (first[index]) records.push_back(first[index]);
    foreach (records[index]) free_one_entry();
    host_paused = 0;
    wait_all(20000);

    foreach (fill[index]) want.push_back(fill[index]);
    records.sort() with ({jobs[item].ready_at, 32'(source_of(item))});
    foreach (records[index]) want.push_back(records[index]);
    check_order(first_cpl, want);
    check_once(records);
    if (ctx_free != '1 || !enc_free) fail("context or encoder not released");
    if (records[records.size()-1] != first[first.size()-1] + NCTX)
      fail("second job of context 0 not the last record");
    $display("reuse: sources free %0d to %0d cycles after the pick, %0d records in order",
             release_min, release_max, records.size());
  endtask

  task automatic scenario_reuse();
    reuse_round(1);
    reuse_round(0);
    reuse_context_round();
    $display("reuse: %0d completions at cycle %0d", completed, cycle);
  endtask

  // Every other source turns ready before the last context, which then
  // counts the completion entries written ahead of its own. The writer is
  // held by a full ring (mode 0), by withheld write responses (mode 1) or
  // by stalled write channels (mode 2) while the reject credits flow.
  task automatic bound_round(input int unsigned mode);
    int unsigned        target;
    int unsigned        ahead;
    int unsigned        fill   [$];
    logic        [31:0] start;
    string              name;

    name = (mode == 0) ? "ring full" : (mode == 1) ? "responses held" : "writes held";
    if (mode == 0) fill_ring(fill);

    // other contexts and the encoder end first
    start = cycle + 400;
    for (int ctx = 0; ctx < NCTX - 1; ctx++) begin
      finish_forced = start + 10 * ctx;
      run_decode(ctx / 2, ctx % 2, JOB_DEC_DCI, 12 + $urandom_range(60), 0);
    end
    finish_forced = start + 300;
    target        = next_job_id;
    run_decode(NCORES - 1, 1, JOB_DEC_DCI, 12 + $urandom_range(60), 0);
    finish_forced = '0;
    enc_forced    = start + 50;
    run_encode(12 + $urandom_range(100));
    enc_forced = '0;

    // rejects on every credit the writer returns
    b_hold     = (mode == 1);
    write_hold = (mode == 2);
    fork
      repeat (gw_result_pkg::RES_LIVE + 1 + REJ_DEPTH) run_reject(ST_INVALID);
    join_none

    while (jobs[target].parts_ready == 0) @(posedge clk);
    @(posedge clk);
    ahead = 0;
    foreach (cpl_list[index]) ahead += (jobs[cpl_list[index]].ready_at < jobs[target].ready_at);

    repeat (20) @(posedge clk);
    host_paused = 0;
    b_hold      = 0;
    write_hold  = 0;
    wait fork;
    wait_all(20000);

    $display(
        "bound, %s: %0d completion entries ahead of the last context, %0d waiting at its ready cycle, bound %0d",
        name, jobs[target].passed, ahead, ENTRY_BOUND);
    if (jobs[target].passed != ahead)
      fail($sformatf(
           "%0d completion entries ahead of the last context, %0d older records waited",
           jobs[target].passed,
           ahead
           ));
    if (mode != 2 && ahead != ENTRY_BOUND)
      fail($sformatf(
           "worst case not built: %0d older records waiting, expected %0d", ahead, ENTRY_BOUND));
  endtask

  task automatic scenario_bound();
    bound_round(0);
    bound_round(1);
    bound_round(2);
    $display("bound: %0d completions at cycle %0d", completed, cycle);
    $display("bound: most completion entries written ahead of a ready record %0d, bound %0d",
             max_passed, ENTRY_BOUND);
    $display("bound: most records taken ahead: decode %0d, encode %0d, reject %0d, bound %0d",
             max_queued[KIND_DEC], max_queued[KIND_ENC], max_queued[KIND_REJ], WAIT_BOUND);
    if (max_passed > ENTRY_BOUND) fail("completion entry bound exceeded");
  endtask

  // --------------------------------------------------------------------------
  // Reset with records in every stage
  // --------------------------------------------------------------------------

  // Full ring and writer, a reject in the offer register, every reject entry
  // taken, and slot 1 of each core and the encoder ready behind them. Slot 0
  // of each core is still decoding when the reset comes.
  task automatic reset_round(input int unsigned round);
    int unsigned        held;
    int unsigned        first_cpl;
    int unsigned        waited;
    int unsigned        lost;
    int unsigned        waiting   [$];
    int unsigned        after     [$];
    int unsigned        old_writes[int unsigned];
    logic        [31:0] finish;

    fill_writer();

    held = next_job_id;
    run_reject(ST_DEADLINE);
    repeat (50) @(posedge clk);
    if (jobs[held].bursts_issued != 0) fail("record written past the live limit");
    repeat (REJ_DEPTH) run_reject(ST_INVALID);

    finish = cycle + 100;
    for (int core = 0; core < NCORES; core++) begin
      finish_forced = finish;
      waiting.push_back(next_job_id);
      run_decode(core, 1, JOB_DEC_UCI, 12 + $urandom_range(max_a() - 12), 0);
      finish_forced = finish + 3000;
      run_decode(core, 0, JOB_DEC_DCI, 12 + $urandom_range(max_a() - 12), 0);
    end
    finish_forced = '0;
    enc_forced    = finish;
    waiting.push_back(next_job_id);
    run_encode(12 + $urandom_range(100));
    enc_forced = '0;

    waited = 0;
    foreach (waiting[index]) begin
      while (jobs[waiting[index]].parts_ready == 0 && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
    end
    repeat (10 + $urandom_range(40)) @(posedge clk);

    // state ahead of the reset
    if (u_dut.rej_valid_q != '1)
      fail($sformatf("reject entries %b, expected all taken", u_dut.rej_valid_q));
    if (!u_dut.offer_valid_q) fail("offer register empty ahead of the reset");
    if (u_dut.u_writer.live_q != gw_result_pkg::RES_LIVE)
      fail($sformatf("%0d live records ahead of the reset", u_dut.u_writer.live_q));
    if ($countones(u_dut.u_age.present_q) != NCORES + 1 + REJ_DEPTH)
      fail($sformatf("sources %b ready ahead of the reset", u_dut.u_age.present_q));
    for (int core = 0; core < NCORES; core++) begin
      if (!u_dut.busy_q[core*JOB_SLOTS] || u_dut.done_q[core*JOB_SLOTS])
        fail($sformatf("slot 0 of core %0d not decoding ahead of the reset", core));
    end

    lost = 0;
    foreach (jobs[id]) begin
      old_writes[id] = jobs[id].bursts_issued;
      if (jobs[id].completions == 0 && !jobs[id].expect_error) lost++;
    end
    reset_unit();
    @(posedge clk);

    // empty after the reset
    if (u_dut.busy_q != '0 || u_dut.done_q != '0 || u_dut.head_q != '0 || u_dut.pay_q != '0)
      fail("context state held over the reset");
    if (u_dut.enc_busy_q || u_dut.enc_done_q || u_dut.enc_head_q)
      fail("encoder state held over the reset");
    if (u_dut.rej_valid_q != '0) fail("reject entry held over the reset");
    if (u_dut.u_age.present_q != '0) fail("age order holds a source over the reset");
    if (u_dut.offer_valid_q || u_dut.in_writer_q) fail("offer register held over the reset");
    if (u_dut.u_writer.live_q != '0 || u_dut.u_writer.u_pending.count_q != '0 ||
        u_dut.u_writer.u_track.count_q != '0 || u_dut.u_writer.s1_busy_q)
      fail("writer state held over the reset");
    if (cpl_prod != '0) fail("completion producer index not cleared");
    foreach (core_last_finish[core]) core_last_finish[core] = cycle;
    repeat (20) @(posedge clk);
    if (ctx_free != '1 || !enc_free || !idle)
      fail($sformatf("contexts %b, encoder %b, idle %b after the reset", ctx_free, enc_free, idle));
    if (rej_credits != REJ_DEPTH)
      fail($sformatf("%0d reject credits after the reset, expected %0d", rej_credits, REJ_DEPTH));

    // Writes are held while the sources fill, so the records leave in age
    // order once they are released. Slot 1 of every core and the encoder end
    // in one cycle.
    first_cpl   = cpl_order.size();
    host_paused = 0;
    write_hold  = 1;
    finish      = cycle + 150;
    for (int core = NCORES - 1; core >= 0; core--) begin
      finish_forced = finish;
      after.push_back(next_job_id);
      run_decode(core, 1, JOB_DEC_UCI, 12 + $urandom_range(max_a() - 12), 0);
    end
    for (int core = 0; core < NCORES; core++) begin
      finish_forced = finish + 20 * core;
      after.push_back(next_job_id);
      run_decode(core, 0, JOB_DEC_DCI, 12 + $urandom_range(max_a() - 12), 0);
    end
    finish_forced = '0;
    enc_forced    = finish;
    after.push_back(next_job_id);
    run_encode(12 + $urandom_range(100));
    enc_forced = '0;
    repeat (60) @(posedge clk);
    after.push_back(next_job_id);
    run_reject(ST_LLR_TAG);
    after.push_back(next_job_id);
    run_reject(ST_INVALID);
    wait_cores_quiet();
    write_hold = 0;
    wait_all(20000);

    after.sort() with ({jobs[item].ready_at, 32'(source_of(item))});
    check_order(first_cpl, after);
    check_once(after);
    foreach (old_writes[id]) begin
      if (jobs[id].bursts_issued != old_writes[id])
        fail($sformatf("record of job %0d written after the reset", id));
    end
    if (rej_credits != REJ_DEPTH)
      fail($sformatf("%0d reject credits at the end, expected %0d", rej_credits, REJ_DEPTH));
    $display("reset %0d: %0d jobs dropped by the reset, %0d records written after it in order",
             round, lost, after.size());
  endtask

  task automatic scenario_reset();
    reset_round(0);
    reset_round(1);
    $display("reset: %0d completions at cycle %0d", completed, cycle);
  endtask

  string scenario;

  initial begin
    cycle       = 0;
    errors      = 0;
    next_job_id = 1;
    port_busy   = 0;
    rej_credits = REJ_DEPTH;
    foreach (core_last_finish[core]) core_last_finish[core] = 0;
    stall_pct = 20;
    void'($value$plusargs("stall=%d", stall_pct));
    ring_size   = 4;
    host_cons   = 0;
    host_paused = 0;
    rst_n       = 1'b0;
    job_valid    <= 1'b0;
    job          <= '0;
    slot_strobe  <= 1'b0;
    cpl_addr     <= CPL_BASE;
    cpl_size     <= 16'd4;
    cpl_cons     <= '0;
    irq_mask     <= 2'b11;
    irq_coalesce <= 8'd0;
    irq_clear    <= 2'b00;
    irq_err_set  <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    void'($value$plusargs("scenario=%s", scenario));
    if (scenario == "hold") begin
      scenario_hold();
    end else if (scenario == "reuse") begin
      scenario_reuse();
    end else if (scenario == "bound") begin
      scenario_bound();
    end else if (scenario == "reset") begin
      scenario_reset();
    end else if (scenario != "") begin
      if (NCORES != 3)
        fail($sformatf("scenario %s needs three cores, the build has %0d", scenario, NCORES));
      else if (scenario == "meet") scenario_meet();
      else if (scenario == "busy") scenario_busy();
      else if (scenario == "live") scenario_live();
      else fail($sformatf("unknown scenario %s", scenario));
    end else begin
      mixed_sequence();
    end
    repeat (10) @(posedge clk);

    // totals
    foreach (jobs[id]) begin
      if (!jobs[id].expect_error && jobs[id].completions != 1) begin
        fail($sformatf("job %0d completed %0d times", id, jobs[id].completions));
      end
    end
    if (seen_done != expect_done)
      fail($sformatf("done events %0d, expected %0d", seen_done, expect_done));
    if (seen_crc_fail != expect_crc_fail)
      fail($sformatf("crc_fail events %0d, expected %0d", seen_crc_fail, expect_crc_fail));
    if (seen_reject != expect_reject)
      fail($sformatf("reject events %0d, expected %0d", seen_reject, expect_reject));
    if (seen_deadline != expect_deadline) fail("deadline events");
    if (seen_miss != expect_miss)
      fail($sformatf("miss events %0d, expected %0d", seen_miss, expect_miss));
    $display("%0d jobs, %0d completions checked", next_job_id - 1, completed);
    $display("records with mismatch counts: %0d in segment 1, %0d in segment 2", mismatch_seen[0],
             mismatch_seen[1]);
    if (mismatch_seen[0] == 0) fail("no record with a segment 1 mismatch count");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
