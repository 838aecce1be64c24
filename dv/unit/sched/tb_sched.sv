// ============================================================================
// tb_sched.sv : scheduler unit testbench with behavioural neighbours
// ============================================================================

module tb_sched;

  import gw_pkg::*;

  // ==========================================================================
  // Reference rules
  // ==========================================================================

  localparam int NUM_CORES = gw_cfg_pkg::NUM_CORES;
  localparam bit UPLINK = gw_cfg_pkg::DEC_TYPES[JOB_DEC_UCI];
  localparam int LIST_LIMIT = gw_cfg_pkg::LMAX;
  localparam int WATCHDOG = 200000;
  localparam int ANY = -1;
  localparam int ADMIT = 100;

  // smallest decode of a code of 2^n bits, with the channel read latency
  function automatic int ref_min_decode(input int n);
    int rows;
    rows = (1 << (n - 1)) / 64;
    if (rows < 1) rows = 1;
    return 2 * (rows + 2) + 10;
  endfunction

  // decode cycle count returned by the construction stand-in
  function automatic int ref_con_cycles(input int k, input int n);
    return 8 * n + (k % 23) + 30;
  endfunction

  // list size of a descriptor list field, where 0 stands for 16
  function automatic int ref_list(input int field);
    return (field == 0) ? 16 : field;
  endfunction

  function automatic bit ref_list_ok(input int field);
    return ref_list(field) <= LIST_LIMIT;
  endfunction

  // Adaptive list size: attempts at L_1, min(2 L_1, L), ... up to L, each of
  // D cycles, with 4 cycles between a failed attempt and the next.
  localparam int RESTART_GAP = 4;

  function automatic int ref_attempts(input int first, input int list);
    int size;
    int count;
    if (first == 0) return 1;
    size  = first;
    count = 1;
    while (size < list) begin
      size = (2 * size < list) ? 2 * size : list;
      count++;
    end
    return count;
  endfunction

  function automatic int ref_attempt_end(input int cycles, input int attempt);
    return attempt * cycles + RESTART_GAP * (attempt - 1);
  endfunction

  // a first list size is legal when it is 0 or below L
  function automatic bit ref_first_ok(input int first, input int field);
    return (first == 0) || (first < ref_list(field));
  endfunction

  function automatic bit later(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] diff;
    diff = a - b;
    return (diff != 0) && !diff[31];
  endfunction

  function automatic logic [31:0] later_of(input logic [31:0] a, input logic [31:0] b);
    return later(a, b) ? a : b;
  endfunction

  // job shapes with their code parameters worked out by hand
  typedef struct {
    job_type_e jt;
    int        a;
    int        e;
    int        k;
    int        n;
    int        a_seg;
    int        e_seg;
    bit        seg;
  } shape_t;

  localparam shape_t DCI = '{JOB_DEC_DCI, 40, 432, 64, 9, 40, 432, 0};
  localparam shape_t UCI = '{JOB_DEC_UCI, 100, 400, 111, 9, 100, 400, 0};
  localparam shape_t UCI2 = '{JOB_DEC_UCI, 400, 1200, 211, 10, 200, 600, 1};
  localparam shape_t ENCUCI = '{JOB_ENC_UCI, 20, 100, 31, 7, 20, 100, 0};
  localparam shape_t ENCDCI = '{JOB_ENC_DCI, 40, 432, 64, 9, 40, 432, 0};
  localparam shape_t DCI24 = '{JOB_DEC_DCI, 24, 432, 48, 9, 24, 432, 0};
  localparam shape_t UCI20 = '{JOB_DEC_UCI, 20, 100, 31, 7, 20, 100, 0};
  localparam shape_t UCI2ODD = '{JOB_DEC_UCI, 401, 1200, 212, 10, 201, 600, 1};

  localparam shape_t DEC = UPLINK ? UCI : DCI;
  localparam shape_t ENC = UPLINK ? ENCDCI : ENCUCI;
  localparam shape_t SHORT = UPLINK ? UCI20 : DCI24;

  // Known bits of one segment by CRC input bit: a_i at bit i, or at i + 1
  // in segment 1 of a segmented job with a filler bit. Segment 2 and encode
  // jobs have none, and value bits outside the mask read as zero.
  function automatic logic [2*KNOWN_POS_W-1:0] ref_known(
      input shape_t shape, input logic [31:0] mask, input logic [31:0] value, input int seg);
    logic [KNOWN_POS_W-1:0] mask_seg;
    logic [KNOWN_POS_W-1:0] value_seg;
    bit                     filler;
    filler    = shape.seg && (shape.a % 2 == 1);
    mask_seg  = KNOWN_POS_W'(mask) << filler;
    value_seg = KNOWN_POS_W'(value & mask) << filler;
    if (is_encode(shape.jt) || (seg != 0)) begin
      mask_seg  = '0;
      value_seg = '0;
    end
    return {mask_seg, value_seg};
  endfunction

  // The encoder cost is the shared package rule, which the encoder owns.
  function automatic int ref_enc_cycles(input shape_t shape);
    return int'(enc_cycles(code_params(shape.jt, 11'(shape.a), 14'(shape.e))));
  endfunction

  // ==========================================================================
  // Clock, cycle count and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [31:0] cyc = 32'h7FFF_FE00;
  int errors = 0;
  int ticks = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cyc   <= cyc + 32'd1;
    ticks <= ticks + 1;
  end

  ctrl_t ctrl;
  logic desc_valid;
  logic desc_ready;
  desc_entry_t desc;
  logic [NUM_RINGS-1:0] pool_credit;
  logic [4:0] pool_count;
  tag_state_t [NUM_TAGS-1:0] tags;
  logic [NUM_TAGS-1:0][4:0] readers;
  logic rec_req_valid;
  logic rec_req_ready;
  rec_req_t rec_req;
  logic rec_done_valid;
  rec_done_t rec_done;
  logic con_req_valid;
  logic con_req_ready;
  con_req_t con_req;
  logic con_done_valid;
  con_done_t con_done;
  logic [NUM_CORES-1:0] core_start;
  core_job_t [NUM_CORES-1:0] core_job;
  logic [NUM_CORES-1:0] core_done;
  logic [NUM_CORES-1:0] slot_free;
  logic [NUM_CORES-1:0] slot_free_idx;
  logic enc_job_valid;
  logic enc_job_ready;
  enc_job_t enc_job;
  logic enc_loaded;
  logic enc_start;
  logic enc_drop;
  logic enc_done;
  logic enc_idle;
  logic res_valid;
  logic res_ready;
  res_job_t res;
  logic rej_free;
  logic [NUM_CORES*JOB_SLOTS-1:0] ctx_free;
  logic enc_free;

  gw_sched u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cycle_count_i       (cyc),
      .ctrl_i              (ctrl),
      .desc_valid_i        (desc_valid),
      .desc_ready_o        (desc_ready),
      .desc_i              (desc),
      .pool_credit_o       (pool_credit),
      .pool_count_o        (pool_count),
      .tag_state_i         (tags),
      .tag_readers_o       (readers),
      .rec_req_valid_o     (rec_req_valid),
      .rec_req_ready_i     (rec_req_ready),
      .rec_req_o           (rec_req),
      .rec_done_valid_i    (rec_done_valid),
      .rec_done_i          (rec_done),
      .con_req_valid_o     (con_req_valid),
      .con_req_ready_i     (con_req_ready),
      .con_req_o           (con_req),
      .con_done_valid_i    (con_done_valid),
      .con_done_i          (con_done),
      .core_start_o        (core_start),
      .core_job_o          (core_job),
      .core_done_i         (core_done),
      .core_slot_free_i    (slot_free),
      .core_slot_free_idx_i(slot_free_idx),
      .enc_job_valid_o     (enc_job_valid),
      .enc_job_ready_i     (enc_job_ready),
      .enc_job_o           (enc_job),
      .enc_loaded_i        (enc_loaded),
      .enc_start_o         (enc_start),
      .enc_drop_o          (enc_drop),
      .enc_done_i          (enc_done),
      .enc_idle_i          (enc_idle),
      .res_job_valid_o     (res_valid),
      .res_job_ready_i     (res_ready),
      .res_job_o           (res),
      .res_rej_free_i      (rej_free),
      .res_ctx_free_i      (ctx_free),
      .res_enc_free_i      (enc_free)
  );

  task automatic fail(input string text);
    errors++;
    $display("TEST FAILED at cycle %08h: %s", cyc, text);
  endtask

  // ==========================================================================
  // Job book
  // ==========================================================================

  typedef struct {
    bit          live;
    shape_t      shape;
    int          ring;
    logic [31:0] deadline;
    logic [31:0] in_addr;
    int          wanted;
    int          outcome;
    int          records;
    int          admits;
    logic [31:0] admit_cycle;
    logic [31:0] finish;
    logic [31:0] resolved;
    int          order;
    int          list;
    int          first;
    int          attempts;
    int          core;
    int          core2;
    bit          fixed;
    logic [31:0] known_mask;
    logic [31:0] known_value;
  } book_t;

  book_t        book           [int];

  // attempt that ends each segment's decode (0 draws one), and its done cycle
  int           end_attempt    [int]         [2];
  logic  [31:0] done_of        [int]         [2];
  int           admit_order    [          $];
  int           next_id = 1;

  // per unit (cores, then encoder): last predicted finish and whether done
  logic  [31:0] unit_finish    [NUM_CORES+1];
  int           unit_last      [NUM_CORES+1];
  int           unit_last_seg  [NUM_CORES+1];
  bit           unit_busy      [NUM_CORES+1];
  logic  [31:0] unit_done_cycle[NUM_CORES+1];
  bit           unit_seen      [NUM_CORES+1];

  // expected starts per unit in admission order
  typedef struct {
    int          id;
    logic [31:0] start;
    logic [31:0] finish;
    bit          slot;
    int          seg;
    int          cycles;
    bit          fixed;
  } start_t;

  start_t        expected_start     [NUM_CORES+1]         [$];

  // recovery requests per LLR address
  int            rec_count          [logic        [31:0]];
  bit            rec_error_addr     [logic        [31:0]];
  int            rec_slow_addr      [logic        [31:0]];

  // ==========================================================================
  // Descriptor driver
  // ==========================================================================

  // List field of the next descriptors. With word0_raw set, word 0 is taken
  // whole from word0 in place of the fields given to submit.
  logic   [ 3:0] list_field = 4'd8;
  logic   [ 3:0] first_field = 4'd0;
  logic   [31:0] known_mask_field = '0;
  logic   [31:0] known_value_field = '0;
  bit            word0_raw = 0;
  logic   [31:0] word0 = '0;

  task automatic submit(input int id, input shape_t shape, input int ring,
                        input logic [31:0] deadline, input logic [31:0] in_addr, input bit tag_en,
                        input int tag, input int gen, input int wanted);
    desc_entry_t entry;
    entry = '0;
    entry.ring = 2'(ring);
    entry.index = 16'(id);
    entry.desc.job_type = shape.jt;
    entry.desc.list_size = list_field;
    entry.desc.first_list = first_field;
    entry.desc.tag_en = tag_en;
    entry.desc.tag = 4'(tag);
    entry.desc.tag_gen = 8'(gen);
    entry.desc.a_len = 11'(shape.a);
    entry.desc.e_len = 14'(shape.e);
    entry.desc.job_id = 16'(id);
    entry.desc.rnti_count = 3'd1;
    entry.desc.rnti0 = 16'h1234;
    entry.desc.deadline = deadline;
    entry.desc.in_addr = in_addr;
    entry.desc.result_addr = 32'h8000_0000 + 32'(id) * 64;
    entry.desc.out_addr = 32'h9000_0000 + 32'(id) * 256;
    entry.desc.known_mask = known_mask_field;
    entry.desc.known_value = known_value_field;
    if (word0_raw) entry.desc[31:0] = word0;

    book[id] = '{
        live: 1,
        shape: shape,
        ring: ring,
        deadline: deadline,
        in_addr: in_addr,
        wanted: wanted,
        outcome: ANY,
        records: 0,
        admits: 0,
        admit_cycle: 0,
        finish: 0,
        resolved: 0,
        order: 0,
        list: ref_list(int'(entry.desc[7:4])),
        core: -1,
        core2: -1,
        fixed: 0,
        known_mask: known_mask_field,
        known_value: known_value_field,
        first: int'(entry.desc[31:28]),
        attempts:
        is_encode
        (
            shape.jt
        ) ?
        1
        :
        ref_attempts
        (
            int'(entry.desc[31:28]), ref_list(int'(entry.desc[7:4]))
        )
    };
    if (!end_attempt.exists(id)) end_attempt[id] = '{0, 0};

    desc = entry;
    desc_valid = 1'b1;
    forever begin
      #1;
      if (desc_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    desc_valid = 1'b0;
  endtask

  function automatic int new_id();
    return next_id++;
  endfunction

  // ==========================================================================
  // Recovery stand-in
  // ==========================================================================

  // Fixed latencies in every stand-in, so that a scenario can set up its
  // timing by hand and repeat it exactly
  localparam int FIXED_REC = 10;
  localparam int FIXED_CON = 10;
  localparam int FIXED_FREE = 5;

  bit fixed_timing = 0;

  typedef struct {
    logic [31:0]       ready_at;
    logic [CORE_W-1:0] core;
    bit                half;
    bit                error;
  } rec_job_t;

  rec_job_t rec_list[$];

  always @(negedge clk) begin
    rec_done_valid <= 1'b0;
    if (rst_n) begin
      rec_req_ready = fixed_timing || ($urandom_range(0, 3) != 0);
      if (rec_req_valid && rec_req_ready) begin
        rec_job_t job;
        int       wait_cycles;
        wait_cycles = fixed_timing ? FIXED_REC : 6 + $urandom_range(0, 30);
        if (rec_slow_addr.exists(rec_req.llr_addr)) wait_cycles = rec_slow_addr[rec_req.llr_addr];
        job.ready_at = cyc + 32'(wait_cycles);
        job.core     = rec_req.core;
        job.half     = rec_req.half;
        job.error    = rec_error_addr.exists(rec_req.llr_addr);
        if (int'(rec_req.core) >= NUM_CORES)
          fail($sformatf("recovery asked for core %0d", rec_req.core));
        rec_list.push_back(job);
        if (rec_count.exists(rec_req.llr_addr)) rec_count[rec_req.llr_addr]++;
        else rec_count[rec_req.llr_addr] = 1;
      end
      foreach (rec_list[k]) begin
        if (!later(rec_list[k].ready_at, cyc)) begin
          rec_done_valid <= 1'b1;
          rec_done.core  <= rec_list[k].core;
          rec_done.half  <= rec_list[k].half;
          rec_done.error <= rec_list[k].error;
          rec_list.delete(k);
          break;
        end
      end
    end
  end

  // ==========================================================================
  // Construction stand-in
  // ==========================================================================

  typedef struct {
    logic [31:0] ready_at;
    con_target_e target;
    bit          slot;
    int          cycles;
  } con_job_t;

  localparam int TARGETS = int'(TGT_ENC) + 1;

  con_job_t con_list[$];
  int con_given[TARGETS][2];

  // known bits of the last request of each slot, checked at the start
  logic [2*KNOWN_POS_W-1:0] con_known[TARGETS][2];
  int known_checked = 0;
  int known_nonzero = 0;

  // decode cycle count by E, for scenarios that shape their own timing
  int con_cycles_by_e[int];

  always @(negedge clk) begin
    con_done_valid <= 1'b0;
    if (rst_n) begin
      con_req_ready = fixed_timing || ($urandom_range(0, 2) != 0);
      if (con_req_valid && con_req_ready) begin
        con_job_t job;
        job.ready_at = cyc + 32'(fixed_timing ? FIXED_CON : $urandom_range(3, 30));
        job.target   = con_req.target;
        job.slot     = con_req.slot;
        job.cycles   = ref_con_cycles(int'(con_req.params.k), int'(con_req.params.n_log2));
        if (con_cycles_by_e.exists(int'(con_req.params.e_seg)) && (con_req.target != TGT_ENC))
          job.cycles = con_cycles_by_e[int'(con_req.params.e_seg)];
        if ((con_req.target != TGT_ENC) && (int'(con_req.target) >= NUM_CORES))
          fail($sformatf("construction asked for core %0d", con_req.target));
        if ((con_req.target == TGT_ENC) && ((con_req.known_mask | con_req.known_value) != '0))
          fail($sformatf(
               "encoder construction with known bits %h/%h", con_req.known_mask, con_req.known_value
               ));
        con_known[int'(con_req.target)][con_req.slot] = {con_req.known_mask, con_req.known_value};
        con_list.push_back(job);
      end
      foreach (con_list[k]) begin
        if (!later(con_list[k].ready_at, cyc)) begin
          con_done_valid  <= 1'b1;
          con_done.target <= con_list[k].target;
          con_done.slot   <= con_list[k].slot;
          con_done.cycles <= 16'(con_list[k].cycles);
          con_given[int'(con_list[k].target)][con_list[k].slot] = con_list[k].cycles;
          con_list.delete(k);
          break;
        end
      end
    end
  end

  // ==========================================================================
  // Core stand-ins
  // ==========================================================================

  bit          core_run    [NUM_CORES];
  logic [31:0] core_done_at[NUM_CORES];
  bit          core_slot_of[NUM_CORES];
  int          core_id_of  [NUM_CORES];
  int          core_seg_of [NUM_CORES];
  bit          free_pending[NUM_CORES] [2];
  logic [31:0] free_at     [NUM_CORES] [2];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    assign core_done[c] = core_run[c] && (cyc == core_done_at[c]);
    always_comb begin
      slot_free[c]     = 1'b0;
      slot_free_idx[c] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (free_pending[c][s] && (cyc == free_at[c][s]) && !slot_free[c]) begin
          slot_free[c]     = 1'b1;
          slot_free_idx[c] = 1'(s);
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int s = 0; s < 2; s++) begin
          if (free_pending[c][s] && later(cyc, free_at[c][s])) free_pending[c][s] = 0;
        end
        if (core_done[c]) begin
          if ((core_id_of[c] == unit_last[c]) && (core_seg_of[c] == unit_last_seg[c])) begin
            unit_seen[c]       = 1;
            unit_done_cycle[c] = cyc;
          end
          done_of[core_id_of[c]][core_seg_of[c]] = cyc;
          free_pending[c][core_slot_of[c]]       = 1;
          free_at[c][core_slot_of[c]]            = cyc + 32'(fixed_timing ? FIXED_FREE :
                                                                 $urandom_range(2, 25));
          if (free_pending[c][!core_slot_of[c]] && (free_at[c][!core_slot_of[c]] == free_at[c][core_slot_of[c]])) begin
            free_at[c][core_slot_of[c]] += 1;
          end
        end
        if (core_run[c] && later(cyc, core_done_at[c])) core_run[c] = 0;
        // the core start pulse comes one cycle ahead of the start cycle
        if (core_start[c]) begin
          start_t      head;
          logic [31:0] start_cycle;
          start_cycle = cyc + 32'd1;
          if (expected_start[c].size() == 0) begin
            fail($sformatf("core %0d started with nothing admitted", c));
          end else begin
            head = expected_start[c].pop_front();
            if (head.start != start_cycle)
              fail($sformatf(
                   "core %0d job %0d started at %08h, predicted %08h", c, head.id, start_cycle,
                   head.start
                   ));
            if (core_job[c].slot != head.slot)
              fail($sformatf("core %0d job %0d started on slot %0d", c, head.id, core_job[c].slot));
            if (int'(core_job[c].list_size) != book[head.id].list)
              fail($sformatf(
                   "core %0d job %0d started with L = %0d, expected %0d",
                   c,
                   head.id,
                   core_job[c].list_size,
                   book[head.id].list
                   ));
            if (int'(core_job[c].first_list) != (head.fixed ? 0 : book[head.id].first))
              fail($sformatf(
                   "core %0d job %0d started with first list size %0d, expected %0d",
                   c,
                   head.id,
                   core_job[c].first_list,
                   head.fixed ? 0 : book[head.id].first
                   ));
            begin
              logic [2*KNOWN_POS_W-1:0] want;
              want = ref_known(book[head.id].shape, book[head.id].known_mask,
                               book[head.id].known_value, head.seg);
              if (con_known[c][head.slot] != want)
                fail($sformatf(
                     "core %0d job %0d segment %0d built with known bits %h, expected %h",
                     c,
                     head.id,
                     head.seg + 1,
                     con_known[c][head.slot],
                     want
                     ));
              known_checked++;
              if (want != '0) known_nonzero++;
            end
            if (core_run[c]) fail($sformatf("core %0d started while busy", c));
            begin
              int seg;
              int last;
              int planned;
              seg  = head.seg;
              last = end_attempt[head.id][seg];
              if (last == 0) last = $urandom_range(1, book[head.id].attempts);
              if (head.fixed) last = 1;
              planned = head.fixed ? 1 : book[head.id].attempts;
              if (head.finish != start_cycle + 32'(ref_attempt_end(head.cycles, planned)))
                fail($sformatf(
                     "core %0d job %0d predicted finish %08h for %0d attempts",
                     c,
                     head.id,
                     head.finish,
                     planned
                     ));
              core_id_of[c]   = head.id;
              core_seg_of[c]  = seg;
              core_done_at[c] = start_cycle + 32'(ref_attempt_end(head.cycles, last));
            end
            core_run[c]     = 1;
            core_slot_of[c] = head.slot;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Encoder stand-in
  // ==========================================================================

  bit          enc_has;
  bit          enc_running;
  logic [31:0] enc_loaded_at;
  logic [31:0] enc_done_at;
  int          enc_cost;
  int          drops = 0;

  assign enc_done   = enc_running && (cyc == enc_done_at);
  assign enc_loaded = enc_has && !enc_running && !later(enc_loaded_at, cyc);
  assign enc_idle   = !enc_has;

  always @(negedge clk) begin
    if (rst_n) begin
      enc_job_ready = ($urandom_range(0, 2) != 0);
      if (enc_job_valid && enc_job_ready) begin
        if (enc_has) fail("encoder given a second job");
        enc_has       = 1;
        enc_loaded_at = cyc + 32'($urandom_range(4, 40));
        enc_cost      = int'(enc_cycles(enc_job.params));
      end
      if (enc_done && (cyc == unit_finish[NUM_CORES])) begin
        unit_seen[NUM_CORES]       = 1;
        unit_done_cycle[NUM_CORES] = cyc;
      end
      if (enc_running && later(cyc, enc_done_at)) begin
        enc_running = 0;
        enc_has     = 0;
      end
      if (enc_drop) begin
        drops++;
        enc_has = 0;
      end
      if (enc_start) begin
        start_t head;
        if (expected_start[NUM_CORES].size() == 0) begin
          fail("encoder started with nothing admitted");
        end else begin
          head = expected_start[NUM_CORES].pop_front();
          if (head.start != cyc)
            fail($sformatf(
                 "encode job %0d started at %08h, predicted %08h", head.id, cyc, head.start));
          if (head.finish != cyc + 32'(enc_cost))
            fail($sformatf(
                 "encode job %0d finish %08h, encoder needs %0d cycles",
                 head.id,
                 head.finish,
                 enc_cost
                 ));
          enc_running = 1;
          enc_done_at = head.finish;
        end
      end
    end
  end

  // ==========================================================================
  // Result writer stand-in and checks
  // ==========================================================================

  // The first record of an admission is offered two cycles after the cycle
  // whose count the prediction uses.
  localparam int ADMIT_TO_RECORD = 2;

  // A job that can no longer finish is rejected in the next cycle and its
  // record is offered one cycle later, when no other record is queued.
  localparam int EXPIRY_TO_RECORD = 2;

  // worst-case and single-attempt finishes of segment 1, kept for segment 2
  typedef struct {
    logic [31:0] worst;
    logic [31:0] single;
    int          core;
    bit          fixed;
  } first_seg_t;

  first_seg_t first_seg[int];

  task automatic check_admit(input int id, input res_job_t record, input logic [31:0] admit_cycle);
    int            unit;
    int            cost;
    int            worst;
    bit            fixed;
    bit            want_fixed;
    logic   [31:0] start;
    logic   [31:0] end_worst;
    logic   [31:0] end_single;
    start_t        entry;

    unit = (record.kind == RES_ADMIT_ENC) ? NUM_CORES : int'(record.core);
    if (record.kind == RES_ADMIT_ENC) begin
      cost  = ref_enc_cycles(book[id].shape);
      worst = cost;
    end else begin
      cost  = con_given[int'(record.core)][record.slot];
      worst = ref_attempt_end(cost, book[id].attempts);
    end
    if (int'(record.cycles) != cost)
      fail($sformatf("job %0d cycles %0d, expected %0d", id, record.cycles, cost));

    start = admit_cycle + 32'(ADMIT_LATENCY);
    // The last finish counts until the cycle of its done, which may fall
    // between the admission cycle and the record.
    if (unit_busy[unit] && (!unit_seen[unit] || (unit_done_cycle[unit] - admit_cycle < 32'd8))) begin
      start = later_of(start, unit_finish[unit] + 32'(COST_TURNAROUND));
    end
    end_worst  = start + 32'(worst);
    end_single = start + 32'(cost);
    fixed      = (worst != cost) && (record.predicted_finish == end_single);
    if (!fixed && (record.predicted_finish != end_worst)) begin
      fail($sformatf(
           "job %0d predicted %08h, rule gives start %08h and finish %08h or %08h (admitted %08h)",
           id,
           record.predicted_finish,
           start,
           end_worst,
           end_single,
           admit_cycle
           ));
    end

    // A job runs at the fixed list size when its worst case misses the
    // deadline and one attempt meets it, judged on the later segment.
    if (!record.segmented) begin
      want_fixed = later(end_worst, book[id].deadline) && !later(end_single, book[id].deadline);
      if (fixed != want_fixed) fail($sformatf("job %0d fixed-list choice %0d", id, fixed));
    end else if (!record.seg2) begin
      first_seg[id] = '{end_worst, end_single, int'(record.core), fixed};
    end else begin
      logic [31:0] second_worst;
      logic [31:0] second_single;
      second_worst  = end_worst;
      second_single = end_single;
      if (first_seg[id].core == int'(record.core)) begin
        second_worst  = first_seg[id].worst + 32'(COST_TURNAROUND + worst);
        second_single = first_seg[id].single + 32'(COST_TURNAROUND + cost);
      end
      want_fixed = (later(first_seg[id].worst, book[id].deadline) ||
                    later(second_worst, book[id].deadline)) && !later(
          first_seg[id].single, book[id].deadline) && !later(second_single, book[id].deadline);
      if ((fixed != first_seg[id].fixed) || (fixed != want_fixed))
        fail($sformatf("job %0d fixed-list choice %0d and %0d", id, first_seg[id].fixed, fixed));
    end
    if (later(record.predicted_finish, book[id].deadline))
      fail($sformatf("job %0d admitted past its deadline", id));
    if ((int'(record.first_list) != (fixed ? 0 : (record.kind == RES_ADMIT_ENC) ? 0 : book[id].first)) ||
        (int'(record.attempts) != (fixed ? 1 : book[id].attempts)))
      fail($sformatf(
           "job %0d record first list size %0d and %0d attempts",
           id,
           record.first_list,
           record.attempts
           ));
    book[id].fixed      = fixed;

    unit_busy[unit]     = 1;
    unit_seen[unit]     = 0;
    unit_finish[unit]   = record.predicted_finish;
    unit_last[unit]     = id;
    unit_last_seg[unit] = int'(record.seg2);
    entry.id            = id;
    entry.start         = start;
    entry.finish        = record.predicted_finish;
    entry.slot          = record.slot;
    entry.seg           = int'(record.seg2);
    entry.cycles        = cost;
    entry.fixed         = fixed;
    expected_start[unit].push_back(entry);
  endtask

  // The result writer here empties its reject queue at once, unless a
  // scenario holds it, and then gives one entry back per cycle.
  localparam int REJ_QUEUE = 4;
  localparam int REJ_KEPT = 1;

  bit   rej_hold = 0;
  int   rej_held;
  logic rej_taken;

  assign rej_taken = res_valid && res_ready && (res.kind == RES_REJECT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rej_free <= 1'b0;
      rej_held <= 0;
    end else if (rej_hold) begin
      rej_free <= 1'b0;
      rej_held <= rej_held + int'(rej_taken);
    end else if (rej_held != 0) begin
      rej_free <= 1'b1;
      rej_held <= rej_held + int'(rej_taken) - 1;
    end else begin
      rej_free <= rej_taken;
    end
  end

  // Reject queue rule
  // A reject leaving the pool in cycle d is offered in cycle d + 1, and an
  // entry given back in cycle f counts from cycle f + 1. While rejected jobs
  // wait, one must leave in every cycle in which fewer than three entries are
  // taken, and none in a cycle with three or more.
  bit credit_check = 0;
  int credit_pending = 0;
  int rej_sent = 0;
  int rej_returned = 0;
  bit rej_free_last = 0;
  int credit_sent_cycles = 0;
  int credit_held_cycles = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      int taken;
      bit expected;
      taken    = rej_sent - rej_returned;
      expected = (credit_pending > 0) && (taken < REJ_QUEUE - REJ_KEPT);
      if (credit_check && (rej_taken != expected)) begin
        fail($sformatf(
             "reject record %s with %0d reject entries taken and %0d rejects waiting",
             rej_taken ? "sent" : "not sent",
             taken,
             credit_pending
             ));
      end
      if (credit_check && expected) credit_sent_cycles++;
      if (credit_check && !expected && credit_pending > 0) credit_held_cycles++;
      if (rej_taken && credit_pending > 0) credit_pending--;
      rej_sent += int'(rej_taken);
      rej_returned += int'(rej_free_last);
      rej_free_last = rej_free;
    end
  end

  always @(negedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      int id;
      id = int'(res.job_id);
      if (!book.exists(id) || !book[id].live) begin
        fail($sformatf("record for unknown or finished job %0d", id));
      end else begin
        book[id].records++;
        if (res.kind == RES_REJECT) begin
          if (book[id].admits != 0) fail($sformatf("job %0d rejected after admission", id));
          book[id].outcome  = int'(res.status);
          book[id].live     = 0;
          book[id].resolved = cyc;
          if (res.predicted_finish != 0) fail($sformatf("job %0d rejection carries a finish", id));
        end else begin
          if ((res.kind == RES_ADMIT_CORE) && (int'(res.core) >= NUM_CORES))
            fail($sformatf("job %0d admitted on core %0d", id, res.core));
          if (book[id].admits == 0) book[id].admit_cycle = cyc - 32'(ADMIT_TO_RECORD);
          if (!res.seg2) book[id].core = int'(res.core);
          else book[id].core2 = int'(res.core);
          book[id].admits++;
          if (book[id].shape.seg && (res.seg2 != (book[id].admits == 2)))
            fail($sformatf("job %0d segment flag", id));
          if (book[id].shape.seg != res.segmented) fail($sformatf("job %0d segmented flag", id));
          check_admit(id, res, book[id].admit_cycle);
          if (book[id].admits == (book[id].shape.seg ? 2 : 1)) begin
            book[id].outcome  = ADMIT;
            book[id].live     = 0;
            book[id].resolved = cyc;
            book[id].order    = admit_order.size();
            admit_order.push_back(id);
          end
          book[id].finish = res.predicted_finish;
        end
        if (!book[id].live && (book[id].wanted != ANY) && (book[id].outcome != book[id].wanted)) begin
          fail($sformatf("job %0d outcome %0d, expected %0d", id, book[id].outcome, book[id].wanted
               ));
        end
      end
    end
  end

  // recovery and construction requests against the job shapes
  always @(negedge clk) begin
    if (rst_n && con_req_valid && con_req_ready) begin
      if (!(int'(con_req.params.k) inside {DCI.k, UCI.k, UCI2.k, ENCUCI.k, ENCDCI.k, SHORT.k,
                                            UCI2ODD.k})) begin
        fail($sformatf("construction asked for K = %0d", con_req.params.k));
      end
    end
    if (rst_n && rec_req_valid && rec_req_ready) begin
      if (!(int'(rec_req.n_log2) inside {DEC.n, UCI2.n, SHORT.n}))
        fail($sformatf("recovery asked for n = %0d", rec_req.n_log2));
    end
  end

  // ==========================================================================
  // Placement reference
  // ==========================================================================

  // A job that takes a new half goes to a usable core (a free job slot and
  // a free half). Free-now cores rank first, then cores with no bound job
  // waiting by the predicted finish of their unfinished admitted job, then
  // cores with a bound job waiting. Ties go to the lower core.
  localparam int RANK_FREE = 0;
  localparam int RANK_BUSY = 1;
  localparam int RANK_WAIT = 2;

  typedef struct {
    bit          usable;
    int          rank;
    logic [31:0] free_time;
  } place_core_t;

  function automatic int ref_place(input place_core_t cores[NUM_CORES]);
    int best;
    best = -1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!cores[c].usable) continue;
      if (best < 0) best = c;
      else if (cores[c].rank < cores[best].rank) best = c;
      else if ((cores[c].rank == RANK_BUSY) && (cores[best].rank == RANK_BUSY) &&
               later(cores[best].free_time, cores[c].free_time))
        best = c;
    end
    return best;
  endfunction

  // The rule is applied to the slot, half and unit state that the
  // dispatch sees in the cycle of the placement.
  int place_checked = 0;
  int place_all_free = 0;
  int place_two_free = 0;
  int place_equal = 0;
  int place_waiting[8];

  always @(negedge clk) begin
    if (rst_n && u_dut.u_dispatch.half_alloc_o) begin
      place_core_t cores      [NUM_CORES];
      int          want;
      int          got;
      int          free_count;
      int          wait_mask;
      bit          all_usable;
      bit          equal;
      free_count = 0;
      wait_mask  = 0;
      all_usable = 1;
      equal      = 0;
      for (int c = 0; c < NUM_CORES; c++) begin
        bit slot_free;
        bit half_free;
        bit waiting;
        slot_free = 0;
        half_free = 0;
        waiting   = 0;
        for (int k = 0; k < 2; k++) begin
          gw_sched_pkg::slot_state_e slot;
          slot = u_dut.u_dispatch.slot_state_i[2*c+k];
          if (slot == gw_sched_pkg::SLOT_FREE) slot_free = 1;
          if (slot inside {gw_sched_pkg::SLOT_ALLOC, gw_sched_pkg::SLOT_BUILDING,
                           gw_sched_pkg::SLOT_BUILT})
            waiting = 1;
          if (u_dut.u_dispatch.half_state_i[2*c+k] == gw_sched_pkg::HALF_FREE) half_free = 1;
        end
        cores[c].usable    = slot_free && half_free;
        cores[c].free_time = u_dut.u_dispatch.unit_free_time_i[c];
        if (waiting) cores[c].rank = RANK_WAIT;
        else if (u_dut.u_dispatch.unit_free_valid_i[c]) cores[c].rank = RANK_BUSY;
        else cores[c].rank = RANK_FREE;
        all_usable &= cores[c].usable;
        if (cores[c].usable && (cores[c].rank == RANK_FREE)) free_count++;
        if (waiting) wait_mask |= 1 << c;
      end
      want = ref_place(cores);
      got  = int'(u_dut.u_dispatch.dec_binding_o.core);
      if (got != want) begin
        fail($sformatf("new half placed on core %0d, rule gives core %0d", got, want));
      end
      place_checked++;

      // cases the three-core scenarios must reach
      for (int i = 0; i < NUM_CORES; i++) begin
        for (int j = i + 1; j < NUM_CORES; j++) begin
          if (cores[i].usable && cores[j].usable && (cores[i].rank == RANK_BUSY) &&
              (cores[j].rank == RANK_BUSY) && (cores[i].free_time == cores[j].free_time) &&
              (free_count == 0))
            equal = 1;
        end
      end
      if (all_usable && (free_count == 3)) place_all_free++;
      if (free_count == 2) place_two_free++;
      if (equal) place_equal++;
      if (all_usable && (wait_mask < 8)) place_waiting[wait_mask]++;
    end
  end

  // ==========================================================================
  // Scenario helpers
  // ==========================================================================

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_resolved(input int id, input int limit);
    int count;
    count = 0;
    while (book[id].live && count < limit) begin
      @(negedge clk);
      count++;
    end
    if (book[id].live) fail($sformatf("job %0d unresolved after %0d cycles", id, limit));
  endtask

  task automatic wait_quiet(input int limit);
    int count;
    bit busy;
    count = 0;
    do begin
      @(negedge clk);
      count++;
      busy = (pool_count != 0) || res_valid || enc_has;
      for (int u = 0; u <= NUM_CORES; u++) busy |= (expected_start[u].size() != 0);
      for (int c = 0; c < NUM_CORES; c++)
      busy |= core_run[c] || free_pending[c][0] || free_pending[c][1];
    end while (busy && count < limit);
    if (busy) fail("block did not go quiet");
  endtask

  function automatic logic [31:0] addr_of(input int id);
    return 32'h1000_0000 + 32'(id) * 32'h4000;
  endfunction

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  // ring first, then deadline, then age
  task automatic scenario_priority();
    int          ids     [4];
    int          expected[4];
    logic [31:0] base;
    $display("scenario: priority and deadline order");
    ctrl.enable = 1'b0;
    base = cyc;
    foreach (ids[k]) ids[k] = new_id();
    submit(ids[0], DEC, 2, base + 20000, addr_of(ids[0]), 0, 0, 0, ADMIT);
    submit(ids[1], DEC, 0, base + 30000, addr_of(ids[1]), 0, 0, 0, ADMIT);
    submit(ids[2], DEC, 0, base + 10000, addr_of(ids[2]), 0, 0, 0, ADMIT);
    submit(ids[3], DEC, 0, base + 10000, addr_of(ids[3]), 0, 0, 0, ADMIT);
    idle(300);
    admit_order.delete();
    ctrl.enable = 1'b1;
    foreach (ids[k]) wait_resolved(ids[k], 3000);
    expected = '{ids[2], ids[3], ids[1], ids[0]};
    foreach (expected[k]) begin
      if (admit_order.size() <= k || admit_order[k] != expected[k]) begin
        fail($sformatf(
             "admission %0d was job %0d, expected %0d",
             k,
             (admit_order.size() > k) ? admit_order[k] : -1,
             expected[k]
             ));
      end
    end
    wait_quiet(5000);
  endtask

  // ring 3 fills its share with jobs whose tag never arrives
  task automatic scenario_reservation();
    int waiting[10];
    int urgent;
    $display("scenario: ring reservation and expiry");
    tags[5] = '{gen: 8'd0, armed: 1'b0, writing: 1'b0, error: 1'b0};
    foreach (waiting[k]) begin
      waiting[k] = new_id();
      submit(waiting[k], DEC, 3, cyc + 700 + 37 * k, addr_of(waiting[k]), 1, 5, 1, ST_DEADLINE);
    end
    idle(2);
    if (pool_credit[3]) fail("ring 3 still has credit with ten entries");
    if (!pool_credit[0] || !pool_credit[1] || !pool_credit[2])
      fail("reserved entries not available");
    if (readers[5] != 0) fail("waiting jobs counted as readers");
    urgent = new_id();
    submit(urgent, DEC, 0, cyc + 2000, addr_of(urgent), 0, 0, 0, ADMIT);
    wait_resolved(urgent, 2000);
    foreach (waiting[k]) begin
      logic [31:0] expiry;
      expiry = book[waiting[k]].deadline - 32'(ADMIT_LATENCY) - 32'(ref_min_decode(DEC.n));
      wait_resolved(waiting[k], 2000);
      if (book[waiting[k]].resolved != expiry + 32'(EXPIRY_TO_RECORD)) begin
        fail($sformatf(
             "job %0d expired at %08h, rule gives %08h",
             waiting[k],
             book[waiting[k]].resolved,
             expiry
             ));
      end
    end
    wait_quiet(5000);
  endtask

  // generations, writing and error
  task automatic scenario_tags();
    int stale;
    int writing;
    int errored;
    int current;
    int future;
    $display("scenario: tag generations");
    tags[2] = '{gen: 8'd5, armed: 1'b1, writing: 1'b0, error: 1'b0};
    tags[3] = '{gen: 8'd0, armed: 1'b1, writing: 1'b0, error: 1'b1};
    stale   = new_id();
    submit(stale, DEC, 1, cyc + 5000, addr_of(stale), 1, 2, 4, ST_LLR_TAG);
    errored = new_id();
    submit(errored, DEC, 1, cyc + 5000, addr_of(errored), 1, 3, 0, ST_LLR_TAG);
    tags[2].writing = 1'b1;
    writing = new_id();
    submit(writing, DEC, 1, cyc + 5000, addr_of(writing), 1, 2, 5, ST_LLR_TAG);
    wait_resolved(stale, 100);
    wait_resolved(errored, 100);
    wait_resolved(writing, 100);
    tags[2] = '{gen: 8'd6, armed: 1'b1, writing: 1'b0, error: 1'b0};
    future  = new_id();
    submit(future, DEC, 1, cyc + 6000, addr_of(future), 1, 2, 7, ADMIT);
    rec_slow_addr[addr_of(next_id)] = 80;
    current = new_id();
    submit(current, DEC, 1, cyc + 6000, addr_of(current), 1, 2, 6, ADMIT);
    idle(6);
    if (readers[2] != 1) fail($sformatf("tag 2 shows %0d readers, expected 1", readers[2]));
    wait_resolved(current, 2000);
    idle(2);
    if (readers[2] != 0) fail($sformatf("tag 2 shows %0d readers after recovery", readers[2]));
    if (!book[future].live) fail("job on a later generation left early");
    tags[2].gen = 8'd7;
    wait_resolved(future, 2000);
    wait_quiet(5000);
  endtask

  // two jobs with one recovery key share a half, an error fails both
  task automatic scenario_sharing();
    int first;
    int second;
    int bad[2];
    int retry;
    logic [31:0] shared_addr;
    logic [31:0] bad_addr;
    $display("scenario: half sharing and fetch error");
    shared_addr = 32'h2000_0000;
    first = new_id();
    second = new_id();
    rec_slow_addr[shared_addr] = 60;
    submit(first, DEC, 1, cyc + 8000, shared_addr, 0, 0, 0, ADMIT);
    submit(second, DEC, 2, cyc + 8000, shared_addr, 0, 0, 0, ADMIT);
    wait_resolved(first, 3000);
    wait_resolved(second, 3000);
    if (rec_count[shared_addr] != 1)
      fail($sformatf("shared key recovered %0d times", rec_count[shared_addr]));
    wait_quiet(5000);

    bad_addr = 32'h2100_0000;
    rec_error_addr[bad_addr] = 1;
    rec_slow_addr[bad_addr] = 60;
    foreach (bad[k]) begin
      bad[k] = new_id();
      submit(bad[k], DEC, 1, cyc + 8000, bad_addr, 0, 0, 0, ST_LLR_FETCH);
    end
    foreach (bad[k]) wait_resolved(bad[k], 3000);
    if (rec_count[bad_addr] != 1)
      fail($sformatf("failed key recovered %0d times", rec_count[bad_addr]));
    rec_error_addr.delete(bad_addr);
    rec_slow_addr.delete(bad_addr);
    retry = new_id();
    submit(retry, DEC, 1, cyc + 8000, bad_addr, 0, 0, 0, ADMIT);
    wait_resolved(retry, 3000);
    if (rec_count[bad_addr] != 2) fail("retry after a fetch error did not recover again");
    wait_quiet(5000);
  endtask

  // back-to-back jobs, then a long idle gap across the wrap of the count
  task automatic scenario_gap();
    int ids[3];
    $display("scenario: turnaround and idle gap");
    foreach (ids[k]) ids[k] = new_id();
    for (int k = 0; k < 2; k++) submit(ids[k], DEC, 1, cyc + 9000, addr_of(ids[k]), 0, 0, 0, ADMIT);
    for (int k = 0; k < 2; k++) wait_resolved(ids[k], 3000);
    wait_quiet(5000);

    // The count jumps by 2^31 plus a little while the block is idle, so the
    // last finish now reads as lying in the future.
    @(negedge clk);
    cyc = cyc + 32'h8000_0100;
    idle(4);
    submit(ids[2], DEC, 0, cyc + 9000, addr_of(ids[2]), 0, 0, 0, ADMIT);
    wait_resolved(ids[2], 3000);
    wait_quiet(5000);
  endtask

  // deadline equal to the predicted finish is met, one less is not
  task automatic scenario_exact();
    logic [31:0] enable_at;
    int          cost;
    $display("scenario: admission at the exact bound");
    cost = ref_con_cycles(DEC.k, DEC.n);
    for (int pass = 0; pass < 2; pass++) begin
      int id;
      id = new_id();
      ctrl.enable = 1'b0;
      enable_at = cyc + 400;
      submit(id, DEC, 0, enable_at + 1 + 32'(ADMIT_LATENCY) + 32'(cost) - 32'(pass), addr_of(id), 0,
             0, 0, pass == 0 ? ADMIT : ST_DEADLINE);
      while (cyc != enable_at) @(negedge clk);
      ctrl.enable = 1'b1;
      wait_resolved(id, 3000);
      wait_quiet(5000);
    end
  endtask

  // one descriptor, two decodes, admitted or rejected together
  task automatic scenario_segmented();
    int          cost;
    int          worst;
    int          firsts    [2] = '{0, 2};
    logic [31:0] enable_at;
    $display("scenario: segmented pair");
    cost = ref_con_cycles(UCI2.k, UCI2.n);
    foreach (firsts[f]) begin
      first_field = 4'(firsts[f]);
      worst = ref_attempt_end(cost, ref_attempts(firsts[f], ref_list(int'(list_field))));
      for (int pass = 0; pass < 4; pass++) begin
        int          id;
        int          wanted;
        logic [31:0] deadline;
        id = new_id();
        ctrl.enable = 1'b0;
        enable_at = cyc + 400;
        // The segments run on both idle cores at once. One cycle short of the
        // worst case falls back to the fixed list size.
        deadline = enable_at + 1 + 32'(ADMIT_LATENCY) + 32'(worst);
        if (pass == 0) deadline = deadline + 32'd5000;
        if (pass == 2) deadline = deadline - 32'd1;
        if (pass == 3) deadline = enable_at + 32'(ADMIT_LATENCY + cost);
        wanted = ((pass == 3) || ((pass == 2) && (firsts[f] == 0))) ? ST_DEADLINE : ADMIT;
        // segment 1 passes at its first attempt, segment 2 runs them all
        end_attempt[id] = '{1, 0};
        if (firsts[f] != 0)
          end_attempt[id][1] = ref_attempts(firsts[f], ref_list(int'(list_field)));
        submit(id, UCI2, 1, deadline, addr_of(id), 0, 0, 0, wanted);
        while (cyc != enable_at) @(negedge clk);
        ctrl.enable = 1'b1;
        wait_resolved(id, 5000);
        if ((wanted == ADMIT) && (book[id].fixed != ((pass == 2) && (firsts[f] != 0))))
          fail($sformatf("segmented job %0d fixed-list choice %0d", id, book[id].fixed));
        if (book[id].records != (wanted == ADMIT ? 2 : 1))
          fail($sformatf("segmented job %0d gave %0d records", id, book[id].records));
        if ((wanted == ADMIT) && (NUM_CORES > 1) && (book[id].core == book[id].core2))
          fail($sformatf("segmented job %0d ran both segments on core %0d", id, book[id].core));
        if (!rec_count.exists(addr_of(id) + 32'(UCI2.e_seg)))
          fail("second segment not recovered from in_addr + E_r");
        wait_quiet(5000);
      end
    end
    first_field = 4'd0;
  endtask

  // With every other core full, both segments go to the last one, and
  // segment 2 keeps its start when segment 1 ends at its first attempt.
  task automatic scenario_segment_chain();
    int          blocker[NUM_CORES-1];
    int          queued [NUM_CORES-1];
    int          pair;
    logic [31:0] shared_addr;
    logic [31:0] second_start;
    $display("scenario: segmented pair on one core");
    foreach (blocker[c]) begin
      shared_addr = 32'h2600_0000 + 32'(c) * 32'h1_0000;
      first_field = 4'd1;
      blocker[c] = new_id();
      end_attempt[blocker[c]] = '{ref_attempts(1, 8), 0};
      submit(blocker[c], DEC, 1, cyc + 8000, shared_addr, 0, 0, 0, ADMIT);
      wait_resolved(blocker[c], 3000);
      first_field = 4'd0;
      queued[c] = new_id();
      submit(queued[c], DEC, 3, cyc + 8000, shared_addr, 0, 0, 0, ADMIT);
      idle(20);
    end
    first_field = 4'd1;
    pair = new_id();
    end_attempt[pair] = '{1, 0};
    submit(pair, UCI2, 1, cyc + 8000, addr_of(pair), 0, 0, 0, ADMIT);
    wait_resolved(pair, 3000);
    first_field = 4'd0;
    foreach (queued[c]) wait_resolved(queued[c], 5000);
    wait_quiet(5000);
    second_start = book[pair].finish -
        32'(ref_attempt_end(ref_con_cycles(UCI2.k, UCI2.n), book[pair].attempts));
    if (book[pair].core != book[pair].core2)
      fail($sformatf("segments of job %0d on cores %0d and %0d", pair, book[pair].core,
                     book[pair].core2));
    foreach (blocker[c]) begin
      if ((book[pair].core == book[blocker[c]].core) ||
          (book[queued[c]].core != book[blocker[c]].core))
        fail($sformatf(
             "job %0d on core %0d, blocker %0d on core %0d with job %0d on core %0d",
             pair,
             book[pair].core,
             blocker[c],
             book[blocker[c]].core,
             queued[c],
             book[queued[c]].core
             ));
    end
    if (!later(second_start, done_of[pair][0] + 32'(COST_TURNAROUND)))
      fail($sformatf("segment 1 of job %0d did not finish early", pair));
  endtask

  // encode admitted, then one that cannot make its deadline
  task automatic scenario_encode();
    int          ok_id;
    int          late_id;
    int          cost;
    int          drops_before;
    logic [31:0] enable_at;
    $display("scenario: encode jobs");
    ok_id = new_id();
    submit(ok_id, ENC, 1, cyc + 5000, addr_of(ok_id), 0, 0, 0, ADMIT);
    wait_resolved(ok_id, 3000);
    wait_quiet(5000);

    cost = ref_enc_cycles(ENC);
    drops_before = drops;
    late_id = new_id();
    ctrl.enable = 1'b0;
    enable_at = cyc + 400;
    submit(late_id, ENC, 1, enable_at + 1 + 32'(ADMIT_LATENCY) + 32'(cost) - 1, addr_of(late_id), 0,
           0, 0, ST_DEADLINE);
    while (cyc != enable_at) @(negedge clk);
    ctrl.enable = 1'b1;
    wait_resolved(late_id, 3000);
    idle(4);
    if (drops != drops_before + 1) fail("late encode job was not dropped");
    wait_quiet(5000);
  endtask

  // An encode job that takes over the entry of a finished decode keeps that
  // decode's binding, which here names a half whose recovery then fails.
  task automatic scenario_stale_binding();
    int          sharers      [2];
    int          bad_id;
    int          enc_id;
    int          count;
    int          failing_half;
    logic [31:0] shared_addr;
    logic [31:0] bad_addr;
    $display("scenario: encode job over a stale binding");

    // entries 0 and 1 bound to one half
    shared_addr = 32'h2700_0000;
    rec_slow_addr[shared_addr] = 60;
    foreach (sharers[k]) begin
      sharers[k] = new_id();
      submit(sharers[k], DEC, 1, cyc + 8000, shared_addr, 0, 0, 0, ADMIT);
    end
    foreach (sharers[k]) wait_resolved(sharers[k], 3000);
    wait_quiet(5000);

    // failing decode in entry 0, encode held bound in entry 1
    bad_addr = 32'h2800_0000;
    rec_error_addr[bad_addr] = 1;
    rec_slow_addr[bad_addr] = 200;
    ctrl.enable = 1'b0;
    bad_id = new_id();
    submit(bad_id, DEC, 1, cyc + 8000, bad_addr, 0, 0, 0, ST_LLR_FETCH);
    enc_id = new_id();
    submit(enc_id, ENC, 1, cyc + 8000, addr_of(enc_id), 0, 0, 0, ADMIT);

    count = 0;
    while ((u_dut.u_entries.state_q[1] != gw_sched_pkg::ENT_BOUND) && (count < 150)) begin
      @(negedge clk);
      count++;
    end
    failing_half = 2 * int'(u_dut.u_entries.bind_q[0][0].core) +
                   int'(u_dut.u_entries.bind_q[0][0].half);
    if ((u_dut.u_entries.state_q[1] != gw_sched_pkg::ENT_BOUND) ||
        (u_dut.u_halves.state_q[failing_half] != gw_sched_pkg::HALF_LOADING) ||
        (u_dut.u_entries.bind_q[1][0].core != u_dut.u_entries.bind_q[0][0].core) ||
        (u_dut.u_entries.bind_q[1][0].half != u_dut.u_entries.bind_q[0][0].half))
      fail("encode job not bound over the binding of the failing half");

    wait_resolved(bad_id, 3000);
    ctrl.enable = 1'b1;
    wait_resolved(enc_id, 3000);
    rec_error_addr.delete(bad_addr);
    rec_slow_addr.delete(bad_addr);
    wait_quiet(5000);
  endtask

  // every list field value, legal up to the build's limit, 0 meaning 16
  task automatic scenario_list();
    int ids[16];
    $display("scenario: descriptor list field, limit %0d", LIST_LIMIT);
    for (int field = 0; field < 16; field++) begin
      ids[field] = new_id();
      list_field = 4'(field);
      submit(ids[field], DEC, field % NUM_RINGS, cyc + 8000, addr_of(ids[field]), 0, 0, 0,
             ref_list_ok(field) ? ADMIT : ST_INVALID);
    end

    // both segments of a segmented job take the list size of its descriptor
    if (UPLINK) begin
      foreach (ids[k]) wait_resolved(ids[k], 8000);
      wait_quiet(5000);
      for (int field = 0; field < 16; field += 12) begin
        ids[field] = new_id();
        list_field = 4'(field);
        submit(ids[field], UCI2, 1, cyc + 8000, addr_of(ids[field]), 0, 0, 0, ref_list_ok(field
               ) ? ADMIT : ST_INVALID);
      end
    end
    list_field = 4'd8;
    foreach (ids[k]) wait_resolved(ids[k], 8000);
    wait_quiet(5000);
  endtask

  // Word 0 as a release 1.1 driver writes it: the tag enable stays in bit 8
  // next to the list field in bits 7:4, whatever the build's list limit.
  function automatic logic [31:0] word0_of(input job_type_e jt, input int field, input bit tag_en,
                                           input int tag, input int gen);
    return 32'(jt) | (32'(field) << 4) | (32'(tag_en) << 8) | (32'(tag) << 9) | (32'(gen) << 16);
  endfunction

  typedef struct {
    int field;
    bit tag_en;
    int gen;
    int wanted;
  } tag_case_t;

  task automatic scenario_list_tag();
    tag_case_t cases[$];
    int        ids  [$];
    $display("scenario: release 1.1 word 0 with the tag enable");
    tags[6] = '{gen: 8'd3, armed: 1'b1, writing: 1'b0, error: 1'b0};
    cases.push_back('{8, 1, 3, ADMIT});
    cases.push_back('{8, 1, 2, ST_LLR_TAG});
    cases.push_back('{8, 0, 2, ADMIT});
    cases.push_back('{1, 1, 2, ST_LLR_TAG});
    cases.push_back('{0, 1, 3, ref_list_ok(0) ? ADMIT : ST_INVALID});
    cases.push_back('{0, 1, 2, ref_list_ok(0) ? ST_LLR_TAG : ST_INVALID});
    cases.push_back('{9, 1, 3, ref_list_ok(9) ? ADMIT : ST_INVALID});
    cases.push_back('{15, 1, 2, ref_list_ok(15) ? ST_LLR_TAG : ST_INVALID});
    word0_raw = 1;
    foreach (cases[k]) begin
      int id;
      id = new_id();
      word0 = word0_of(DEC.jt, cases[k].field, cases[k].tag_en, 6, cases[k].gen);
      submit(id, DEC, 1, cyc + 8000, addr_of(id), 0, 0, 0, cases[k].wanted);
      ids.push_back(id);
    end
    word0_raw = 0;
    foreach (ids[k]) wait_resolved(ids[k], 8000);
    wait_quiet(5000);
  endtask

  // ==========================================================================
  // Adaptive list size
  // ==========================================================================

  // Each attempt count is admitted on a deadline equal to its worst-case
  // finish. One cycle earlier the job falls back to the fixed list size, down
  // to a deadline equal to the finish of one attempt.
  task automatic scenario_attempts();
    int field;
    int firsts[$];
    int cost;
    $display("scenario: worst-case time of every attempt count");
    field = (LIST_LIMIT >= 16) ? 0 : 8;
    if (LIST_LIMIT >= 16) firsts = '{0, 8, 4, 2, 1, 15};
    else firsts = '{0, 4, 2, 1, 3, 7};
    cost = ref_con_cycles(DEC.k, DEC.n);
    list_field = 4'(field);
    foreach (firsts[f]) begin
      int attempts;
      int worst;
      attempts = ref_attempts(firsts[f], ref_list(field));
      worst = ref_attempt_end(cost, attempts);
      first_field = 4'(firsts[f]);
      for (int pass = 0; pass < 5; pass++) begin
        int          id;
        int          wanted;
        logic [31:0] enable_at;
        logic [31:0] start;
        logic [31:0] deadline;
        id = new_id();
        ctrl.enable = 1'b0;
        enable_at = cyc + 400;
        start = enable_at + 1 + 32'(ADMIT_LATENCY);
        case (pass)
          0: deadline = start + 32'(worst);
          1: deadline = start + 32'(worst) - 32'd1;
          2: deadline = start + 32'(worst) + 32'd3000;
          3: deadline = start + 32'(cost);
          default: deadline = start + 32'(cost) - 32'd1;
        endcase
        wanted = later(start + 32'(cost), deadline) ? ST_DEADLINE : ADMIT;
        end_attempt[id] = '{(pass == 0) ? attempts : 1, 0};
        submit(id, DEC, 0, deadline, addr_of(id), 0, 0, 0, wanted);
        while (cyc != enable_at) @(negedge clk);
        ctrl.enable = 1'b1;
        wait_resolved(id, 3000);
        if (wanted == ADMIT) begin
          bit fixed;
          fixed = later(start + 32'(worst), deadline);
          if (book[id].fixed != fixed)
            fail($sformatf(
                 "job %0d with %0d attempts fixed-list choice %0d", id, attempts, book[id].fixed));
          if (book[id].finish != start + 32'(fixed ? cost : worst))
            fail($sformatf(
                 "job %0d with %0d attempts predicted %08h, rule gives %08h",
                 id,
                 attempts,
                 book[id].finish,
                 start + 32'(fixed ? cost : worst)
                 ));
        end
        wait_quiet(5000);
      end
    end
    first_field = 4'd0;
    list_field  = 4'd8;
  endtask

  // A job admitted after an early finish starts from it.
  task automatic scenario_early();
    int          early;
    int          after;
    int          lead;
    int          follow;
    int          cost;
    logic [31:0] start;
    logic [31:0] shared_addr;
    $display("scenario: early finish");
    cost = ref_con_cycles(DEC.k, DEC.n);
    list_field = 4'd8;

    first_field = 4'd1;
    early = new_id();
    end_attempt[early] = '{1, 0};
    submit(early, DEC, 1, cyc + 8000, addr_of(early), 0, 0, 0, ADMIT);
    wait_resolved(early, 3000);
    while (!done_of.exists(early)) @(negedge clk);
    first_field = 4'd0;
    after = new_id();
    submit(after, DEC, 1, cyc + 8000, addr_of(after), 0, 0, 0, ADMIT);
    wait_resolved(after, 3000);
    start = book[after].finish - 32'(cost);
    if (book[after].core != book[early].core)
      fail($sformatf(
           "job %0d ran on core %0d, not on the core of job %0d", after, book[after].core, early));
    if (!later(book[early].finish + 32'(COST_TURNAROUND), start))
      fail($sformatf("job %0d start %08h waited for the worst case of job %0d", after, start, early
           ));
    wait_quiet(5000);

    // A job sharing the half of a running adaptive job waits for its early
    // done. When the job runs every attempt, the wait ends in time for the
    // start planned on the worst case.
    for (int pass = 0; pass < 2; pass++) begin
      shared_addr = 32'h2400_0000 + 32'(pass) * 32'h1_0000;
      first_field = 4'd1;
      lead = new_id();
      end_attempt[lead] = '{(pass == 0) ? 2 : ref_attempts(1, 8), 0};
      submit(lead, DEC, 1, cyc + 8000, shared_addr, 0, 0, 0, ADMIT);
      wait_resolved(lead, 3000);
      first_field = 4'd0;
      follow = new_id();
      submit(follow, DEC, 1, cyc + 8000, shared_addr, 0, 0, 0, ADMIT);
      wait_resolved(follow, 3000);
      wait_quiet(5000);
      start = book[follow].finish - 32'(cost);
      if (book[follow].core != book[lead].core)
        fail($sformatf("job %0d did not share the core of job %0d", follow, lead));
      if (pass == 0) begin
        if (!later(book[follow].admit_cycle, done_of[lead][0]))
          fail($sformatf(
               "job %0d admitted at %08h ahead of the done of job %0d at %08h",
               follow,
               book[follow].admit_cycle,
               lead,
               done_of[lead][0]
               ));
        if (!later(book[lead].finish + 32'(COST_TURNAROUND), start))
          fail($sformatf(
               "job %0d start %08h not ahead of the worst case of job %0d", follow, start, lead));
      end else if (start != book[lead].finish + 32'(COST_TURNAROUND)) begin
        fail($sformatf(
             "job %0d start %08h, job %0d ends at %08h", follow, start, lead, book[lead].finish));
      end
    end

    // a job for the other core is not held
    first_field = 4'd1;
    lead = new_id();
    end_attempt[lead] = '{ref_attempts(1, 8), 0};
    submit(lead, DEC, 1, cyc + 8000, addr_of(lead), 0, 0, 0, ADMIT);
    wait_resolved(lead, 3000);
    first_field = 4'd0;
    follow = new_id();
    submit(follow, DEC, 1, cyc + 8000, addr_of(follow), 0, 0, 0, ADMIT);
    wait_resolved(follow, 3000);
    wait_quiet(5000);
    if ((NUM_CORES > 1) && ((book[follow].core == book[lead].core) || !later(
            done_of[lead][0], book[follow].admit_cycle
        )))
      fail($sformatf(
           "job %0d on core %0d held behind job %0d on core %0d",
           follow,
           book[follow].core,
           lead,
           book[lead].core
           ));
  endtask

  // Jobs posted back to back on an idle block run on every core, since a
  // core whose bound job still waits for admission is not free now.
  task automatic scenario_placement();
    int ids[NUM_CORES];
    $display("scenario: placement of back-to-back jobs");
    for (int pass = 0; pass < 2; pass++) begin
      first_field = 4'(pass);
      foreach (ids[k]) ids[k] = new_id();
      foreach (ids[k]) submit(ids[k], DEC, 1, cyc + 8000, addr_of(ids[k]), 0, 0, 0, ADMIT);
      foreach (ids[k]) wait_resolved(ids[k], 3000);
      foreach (ids[k]) begin
        if (book[ids[k]].core != k)
          fail($sformatf("job %0d of %0d posted together placed on core %0d", k, NUM_CORES,
                         book[ids[k]].core));
      end
      wait_quiet(5000);
    end
    first_field = 4'd0;
  endtask

  typedef struct {
    int     field;
    int     first;
    shape_t shape;
  } first_case_t;

  // first list sizes equal to L, above L, above the list limit, and 0 as 16
  task automatic scenario_first_list();
    first_case_t cases[$];
    int          ids  [$];
    $display("scenario: first list size field");
    cases.push_back('{8, 8, DEC});
    cases.push_back('{8, 9, DEC});
    cases.push_back('{8, 15, DEC});
    cases.push_back('{4, 4, DEC});
    cases.push_back('{4, 6, DEC});
    cases.push_back('{1, 1, DEC});
    cases.push_back('{2, 1, DEC});
    cases.push_back('{3, 2, DEC});
    cases.push_back('{8, 7, DEC});
    cases.push_back('{0, 15, DEC});
    cases.push_back('{0, 8, DEC});
    cases.push_back('{0, 1, DEC});
    cases.push_back('{12, 12, DEC});
    cases.push_back('{12, 13, DEC});
    cases.push_back('{12, 11, DEC});
    cases.push_back('{15, 15, DEC});
    cases.push_back('{15, 14, DEC});
    cases.push_back('{8, 15, ENC});
    cases.push_back('{0, 12, ENC});
    cases.push_back('{3, 1, ENC});
    foreach (cases[k]) begin
      int id;
      int wanted;
      id = new_id();
      if (is_encode(cases[k].shape.jt)) wanted = ADMIT;
      else if (ref_list_ok(cases[k].field) && ref_first_ok(cases[k].first, cases[k].field))
        wanted = ADMIT;
      else wanted = ST_INVALID;
      list_field  = 4'(cases[k].field);
      first_field = 4'(cases[k].first);
      submit(id, cases[k].shape, k % NUM_RINGS, cyc + 8000, addr_of(id), 0, 0, 0, wanted);
      ids.push_back(id);
    end
    list_field  = 4'd8;
    first_field = 4'd0;
    foreach (ids[k]) wait_resolved(ids[k], 8000);
    wait_quiet(5000);
  endtask

  // rejects held by a full reject queue leave as soon as entries come back
  task automatic scenario_reject_credit();
    int stash = 8;
    int ids[$];
    $display("scenario: reject queue credits");
    ctrl.enable = 1'b0;
    rej_hold = 1;
    idle(2);
    if (rej_sent != rej_returned) fail("reject entries still taken before the scenario");

    // three rejects fill the queue up to the kept entry, the rest wait
    for (int k = 0; k < REJ_QUEUE - REJ_KEPT + stash; k++) begin
      int id;
      id = new_id();
      submit(id, DEC, k % NUM_RINGS, cyc + 32'h4001_0000, addr_of(id), 0, 0, 0, ST_INVALID);
      ids.push_back(id);
    end
    idle(40);
    if (rej_sent - rej_returned != REJ_QUEUE - REJ_KEPT)
      fail($sformatf(
           "%0d rejects sent against a held queue, expected %0d",
           rej_sent - rej_returned,
           REJ_QUEUE - REJ_KEPT
           ));
    if (pool_count != 5'(stash))
      fail($sformatf("%0d jobs in the pool, expected %0d waiting rejects", pool_count, stash));

    // the writer gives entries back one per cycle from here
    credit_pending = stash;
    credit_check = 1;
    rej_hold = 0;
    foreach (ids[k]) wait_resolved(ids[k], 200);
    idle(4);
    credit_check = 0;
    if (credit_pending != 0) fail($sformatf("%0d held rejects never sent", credit_pending));
    if (pool_count != 0) fail("pool not empty after the held rejects");
    $display("reject rule checked in %0d cycles that send and %0d that hold", credit_sent_cycles,
             credit_held_cycles);
    if (credit_sent_cycles == 0 || credit_held_cycles == 0)
      fail("reject rule not exercised both ways");
    ctrl.enable = 1'b1;
    wait_quiet(5000);
  endtask

  // mixed random traffic with random latencies
  task automatic scenario_random(input int count);
    int ids[$];
    $display("scenario: random traffic");
    for (int k = 0; k < count; k++) begin
      int     id;
      shape_t shape;
      id = new_id();
      shape = ($urandom_range(0, 5) == 0) ? ENC : DEC;
      if (UPLINK && $urandom_range(0, 4) == 0) shape = UCI2;
      first_field = ($urandom_range(0, 2) == 0) ? 4'd0 : 4'($urandom_range(1, 7));
      submit(id, shape, $urandom_range(0, 3), cyc + 32'($urandom_range(300, 3000)), ($urandom_range(
             0, 3) == 0) ? 32'h3000_0000 : addr_of(id), 0, 0, 0, ANY);
      ids.push_back(id);
      idle($urandom_range(0, 40));
    end
    first_field = 4'd0;
    foreach (ids[k]) wait_resolved(ids[k], 20000);
    wait_quiet(20000);
  endtask

  // ==========================================================================
  // Known payload bits
  // ==========================================================================

  typedef struct {
    shape_t      shape;
    logic [31:0] mask;
    logic [31:0] value;
    int          wanted;
  } known_case_t;

  // A mask bit at or above A makes a decode job INVALID, value bits outside
  // the mask are ignored, and encode jobs take any words.
  task automatic scenario_known();
    known_case_t cases[$];
    int          ids  [$];
    int          short_all;
    $display("scenario: known payload bits");
    short_all = (1 << SHORT.a) - 1;
    cases.push_back('{SHORT, 32'(short_all), $urandom, ADMIT});
    cases.push_back('{SHORT, 32'h1, 32'h1, ADMIT});
    cases.push_back('{SHORT, 32'(1 << (SHORT.a - 1)), '1, ADMIT});
    cases.push_back('{SHORT, '0, '1, ADMIT});
    cases.push_back('{SHORT, 32'(1 << SHORT.a), '0, ST_INVALID});
    cases.push_back('{SHORT, 32'(short_all) | 32'h8000_0000, '0, ST_INVALID});
    cases.push_back('{SHORT, '1, '1, ST_INVALID});
    cases.push_back('{DEC, '1, $urandom, ADMIT});
    cases.push_back('{DEC, $urandom, $urandom, ADMIT});
    cases.push_back('{ENC, '1, '1, ADMIT});
    cases.push_back('{ENC, 32'h8000_0000, $urandom, ADMIT});
    if (UPLINK) begin
      cases.push_back('{UCI2, '1, $urandom, ADMIT});
      cases.push_back('{UCI2ODD, '1, $urandom, ADMIT});
      cases.push_back('{UCI2ODD, 32'h8000_0001, 32'h8000_0001, ADMIT});
      cases.push_back('{UCI2ODD, $urandom, $urandom, ADMIT});
    end

    // one at a time, then all together so that slots and segments mix
    for (int pass = 0; pass < 2; pass++) begin
      foreach (cases[k]) begin
        int id;
        id                = new_id();
        known_mask_field  = cases[k].mask;
        known_value_field = cases[k].value;
        submit(id, cases[k].shape, k % NUM_RINGS, cyc + 20000, addr_of(id), 0, 0, 0,
               cases[k].wanted);
        ids.push_back(id);
        if (pass == 0) begin
          wait_resolved(id, 8000);
          wait_quiet(8000);
        end
      end
      known_mask_field  = '0;
      known_value_field = '0;
      foreach (ids[k]) wait_resolved(ids[k], 20000);
      wait_quiet(20000);
      ids.delete();
    end
    if (known_nonzero == 0) fail("no segment was built with known bits");
  endtask

  // ==========================================================================
  // Three-core placement
  // ==========================================================================

  localparam int HELD_REC = 900;
  localparam int LONG_JOB = 1500;
  localparam int SHORT_JOB = 40;

  typedef enum int {
    CORES_FREE,
    CORES_BUSY,
    CORES_EQUAL,
    CORES_MIXED
  } others_e;

  int timed_e = 300;

  // placement and finish of every job, the finish taken from trace_base
  logic [31:0] trace_base;
  int trace_core[$];
  logic [31:0] trace_finish[$];

  // A decode job with its own decode and recovery times. Each job takes
  // the next E from 300 to 511, which keeps N = 512 and keys its decode
  // time in the construction stand-in.
  task automatic submit_timed(input int id, input logic [31:0] deadline, input int cycles,
                              input int rec_wait, input int wanted);
    shape_t shape;
    shape = DEC;
    shape.e = timed_e;
    shape.e_seg = timed_e;
    timed_e = (timed_e == 511) ? 300 : timed_e + 1;
    con_cycles_by_e[shape.e] = cycles;
    rec_slow_addr[addr_of(id)] = rec_wait;
    submit(id, shape, 1, deadline, addr_of(id), 0, 0, 0, wanted);
  endtask

  task automatic trace(input int id);
    trace_core.push_back(book[id].core);
    trace_finish.push_back(book[id].finish - trace_base);
  endtask

  task automatic expect_core(input int id, input int core, input string what);
    if (book[id].core != core)
      fail($sformatf("%s: job %0d placed on core %0d, expected %0d", what, id, book[id].core,
                     core));
  endtask

  // Admission spacing of jobs that are ready together
  task automatic core3_spacing(output int spacing);
    int ids[2];
    ctrl.enable = 1'b0;
    foreach (ids[k]) begin
      ids[k] = new_id();
      submit_timed(ids[k], cyc + 20000, 200, FIXED_REC, ADMIT);
    end
    idle(150);
    ctrl.enable = 1'b1;
    foreach (ids[k]) wait_resolved(ids[k], 3000);
    spacing = int'(book[ids[1]].admit_cycle - book[ids[0]].admit_cycle);
    if ((spacing <= 0) || (spacing > 20))
      fail($sformatf("admission spacing of %0d cycles", spacing));
    wait_quiet(5000);
  endtask

  // One job goes to each core. The cores in mask keep theirs waiting for
  // its LLRs, and the others run theirs as the variant asks before a probe
  // job is placed.
  task automatic core3_probe(input int mask, input others_e others, input int spacing);
    int ids     [3];
    int open    [$];
    int probe;
    int expected;
    string what;
    what = $sformatf("waiting mask %0d, %s", mask, others.name());
    for (int c = 0; c < 3; c++) if (((mask >> c) & 1) == 0) open.push_back(c);
    if (others == CORES_EQUAL) ctrl.enable = 1'b0;
    for (int c = 0; c < 3; c++) begin
      int cycles;
      int rank;
      rank = 0;
      foreach (open[r]) if (open[r] == c) rank = r;
      case (others)
        CORES_FREE:  cycles = SHORT_JOB;
        CORES_BUSY:  cycles = LONG_JOB - 300 * c;
        CORES_EQUAL: cycles = LONG_JOB - spacing * rank;
        default:     cycles = ((open.size() != 0) && (c == open[0])) ? LONG_JOB : SHORT_JOB;
      endcase
      ids[c] = new_id();
      submit_timed(ids[c], cyc + 30000, ((mask >> c) & 1) ? 200 : cycles,
                   ((mask >> c) & 1) ? HELD_REC : FIXED_REC, ADMIT);
    end
    if (others == CORES_EQUAL) begin
      idle(150);
      ctrl.enable = 1'b1;
    end
    idle(200);

    if (open.size() == 0) expected = 0;
    else if (others == CORES_BUSY) expected = open[open.size()-1];
    else if ((others == CORES_MIXED) && (open.size() > 1)) expected = open[1];
    else expected = open[0];
    probe = new_id();
    submit_timed(probe, cyc + 30000, 100, FIXED_REC, ADMIT);
    wait_resolved(probe, 6000);
    foreach (ids[c]) wait_resolved(ids[c], 6000);
    foreach (ids[c]) expect_core(ids[c], c, what);
    expect_core(probe, expected, what);
    if ((others == CORES_EQUAL) && (open.size() > 1)) begin
      foreach (open[r]) begin
        if (book[ids[open[r]]].finish != book[ids[open[0]]].finish)
          fail($sformatf("%s: finishes %08h and %08h were meant to be equal", what,
                         book[ids[open[0]]].finish, book[ids[open[r]]].finish));
      end
    end
    foreach (ids[c]) trace(ids[c]);
    trace(probe);
    wait_quiet(8000);
  endtask

  task automatic scenario_core3_ties();
    int spacing;
    $display("scenario: three-core placement ties and waiting cores");
    scenario_placement();
    fixed_timing = 1;
    core3_spacing(spacing);
    for (int mask = 0; mask < 8; mask++) begin
      for (int others = CORES_FREE; others <= CORES_MIXED; others++) begin
        if ((mask != 7) || (others == CORES_FREE)) core3_probe(mask, others_e'(others), spacing);
      end
    end
    fixed_timing = 0;
    $display("placements: %0d all free, %0d two free, %0d equal finishes", place_all_free,
             place_two_free, place_equal);
    if ((place_all_free == 0) || (place_two_free == 0) || (place_equal == 0))
      fail("placement ties not all reached");
    foreach (place_waiting[m]) begin
      if (place_waiting[m] == 0) fail($sformatf("no placement with waiting mask %0d", m));
    end
  endtask

  // Cores 0 and 1 run long jobs to 2,105 and 2,115 and core 2 a short one
  // to 300, counted from the start of the first. Job B is posted at 1,000
  // and goes to core 2, where it waits some 600 cycles for its LLRs. Job C
  // follows at once with D = 2,105 and a deadline of 4,300. Behind B it
  // would start at 3,216 and be rejected, so it must go to core 0.
  task automatic traffic_review();
    int          first;
    int          second;
    int          short_id;
    int          b_id;
    int          c_id;
    logic [31:0] base;
    logic [31:0] start;
    base  = cyc;
    first = new_id();
    submit_timed(first, base + 8000, 2105, FIXED_REC, ADMIT);
    second = new_id();
    submit_timed(second, base + 8000, 2105, FIXED_REC + 9, ADMIT);
    short_id = new_id();
    submit_timed(short_id, base + 8000, 287, FIXED_REC + 9, ADMIT);
    wait_resolved(first, 3000);
    wait_resolved(second, 3000);
    wait_resolved(short_id, 3000);
    start = book[first].finish - 32'd2105;
    while (cyc != start + 32'd994) @(negedge clk);
    b_id = new_id();
    submit_timed(b_id, start + 8000, 1604, 598, ADMIT);
    c_id = new_id();
    submit_timed(c_id, start + 4300, 2105, 605, ADMIT);
    wait_resolved(b_id, 4000);
    wait_resolved(c_id, 4000);
    $display("review case: finishes %0d, %0d and %0d, B %0d, C %0d", book[first].finish - start,
             book[second].finish - start, book[short_id].finish - start, book[b_id].finish - start,
             book[c_id].finish - start);
    expect_core(first, 0, "review case");
    expect_core(second, 1, "review case");
    expect_core(short_id, 2, "review case");
    expect_core(b_id, 2, "review case");
    expect_core(c_id, 0, "review case");
    if (book[c_id].finish != book[first].finish + 32'(COST_TURNAROUND + 2105))
      fail($sformatf("review case: job C finishes at %0d", book[c_id].finish - start));
    foreach (book[id]) if (id >= first && id <= c_id) trace(id);
    wait_quiet(8000);
  endtask

  task automatic scenario_core3_review();
    $display("scenario: placement behind a waiting job");
    fixed_timing = 1;
    traffic_review();
    fixed_timing = 0;
  endtask

  // A bound job is admitted only once the result context of its own core
  // and slot is free. Contexts are given back from core 2 down to core 0.
  task automatic scenario_core3_contexts();
    int ids[3];
    $display("scenario: result contexts of three cores");
    fixed_timing = 1;
    ctx_free = '0;
    foreach (ids[c]) begin
      ids[c] = new_id();
      submit_timed(ids[c], cyc + 30000, 200, FIXED_REC, ADMIT);
    end
    idle(300);
    for (int c = 2; c >= -1; c--) begin
      foreach (ids[k]) begin
        if ((book[ids[k]].admits != 0) != (k > c))
          fail($sformatf("job %0d admitted %0d times with the contexts of cores %0d and up free",
                         ids[k], book[ids[k]].admits, c + 1));
      end
      if (c >= 0) begin
        ctx_free[2*c] = 1'b1;
        idle(40);
      end
    end
    foreach (ids[c]) wait_resolved(ids[c], 3000);
    foreach (ids[c]) expect_core(ids[c], c, "result contexts");
    ctx_free = '1;
    wait_quiet(5000);
    fixed_timing = 0;
  endtask

  // The same traffic from three starting counts must give the same
  // placement and the same finishes, counted from the start.
  task automatic scenario_core3_wrap();
    logic [31:0] bases[3] = '{32'h0000_0000, 32'h9000_0000, 32'hFFFF_F000};
    int          first_core[$];
    logic [31:0] first_finish[$];
    $display("scenario: placement from three starting counts");
    fixed_timing = 1;
    foreach (bases[k]) begin
      wait_quiet(8000);
      @(negedge clk);
      cyc = bases[k];
      idle(4);
      trace_base = bases[k];
      trace_core.delete();
      trace_finish.delete();
      traffic_review();
      core3_probe(1, CORES_BUSY, 0);
      core3_probe(4, CORES_MIXED, 0);
      core3_probe(0, CORES_FREE, 0);
      if (k == 0) begin
        first_core   = trace_core;
        first_finish = trace_finish;
      end else if (trace_core.size() != first_core.size()) begin
        fail($sformatf("%0d jobs traced from %08h, %0d from 0", trace_core.size(), bases[k],
                       first_core.size()));
      end else begin
        foreach (trace_core[j]) begin
          if ((trace_core[j] != first_core[j]) || (trace_finish[j] != first_finish[j]))
            fail($sformatf(
                 "job %0d from %08h on core %0d finishing at +%0d, from 0 on core %0d at +%0d",
                 j,
                 bases[k],
                 trace_core[j],
                 trace_finish[j],
                 first_core[j],
                 first_finish[j]
                 ));
        end
      end
    end
    fixed_timing = 0;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    ctrl           = '0;
    ctrl.enable    = 1'b1;
    desc_valid     = 1'b0;
    desc           = '0;
    tags           = '0;
    rec_req_ready  = 1'b0;
    rec_done_valid = 1'b0;
    rec_done       = '0;
    con_req_ready  = 1'b0;
    con_done_valid = 1'b0;
    con_done       = '0;
    enc_job_ready  = 1'b0;
    res_ready      = 1'b1;
    ctx_free       = '1;
    enc_free       = 1'b1;
    enc_has        = 0;
    enc_running    = 0;
    for (int u = 0; u <= NUM_CORES; u++) begin
      unit_busy[u]     = 0;
      unit_seen[u]     = 0;
      unit_last[u]     = -1;
      unit_last_seg[u] = 0;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      core_run[c] = 0;
      core_id_of[c] = -1;
      core_seg_of[c] = 0;
      free_pending[c][0] = 0;
      free_pending[c][1] = 0;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    if ($test$plusargs("core3_ties") || $test$plusargs("core3_review") ||
        $test$plusargs("core3_wrap") || $test$plusargs("core3_contexts")) begin
      if (NUM_CORES != 3) fail($sformatf("three-core scenario in a build of %0d cores", NUM_CORES));
      else if ($test$plusargs("core3_ties")) scenario_core3_ties();
      else if ($test$plusargs("core3_review")) scenario_core3_review();
      else if ($test$plusargs("core3_contexts")) scenario_core3_contexts();
      else scenario_core3_wrap();
    end else if ($test$plusargs("reject_credit")) begin
      scenario_reject_credit();
    end else if ($test$plusargs("known")) begin
      scenario_known();
    end else if ($test$plusargs("stale_binding")) begin
      scenario_stale_binding();
    end else begin
      scenario_priority();
      scenario_reservation();
      scenario_tags();
      scenario_list();
      scenario_list_tag();
      scenario_sharing();
      scenario_exact();
      scenario_encode();
      if (UPLINK) scenario_segmented();
      if (UPLINK) scenario_segment_chain();
      scenario_attempts();
      scenario_early();
      scenario_placement();
      scenario_first_list();
      scenario_gap();
      scenario_reject_credit();
      scenario_random(60);
    end

    foreach (book[id]) begin
      if (book[id].live) fail($sformatf("job %0d never left the pool", id));
    end
    if (pool_count != 0) fail("pool not empty at the end");
    begin
      int tally[int];
      foreach (book[id]) begin
        if (tally.exists(book[id].outcome)) tally[book[id].outcome]++;
        else tally[book[id].outcome] = 1;
      end
      foreach (tally[outcome]) $display("outcome %0d: %0d jobs", outcome, tally[outcome]);
    end
    $display("%0d placements checked against the rule", place_checked);
    $display("%0d segment builds checked for known bits, %0d of them nonzero", known_checked,
             known_nonzero);
    $display("%0d jobs, %0d errors", next_id - 1, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(WATCHDOG * 10 * 10);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
