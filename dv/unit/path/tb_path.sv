// ============================================================================
// tb_path.sv : path manager and selection against a list reference
// ============================================================================

module tb_path;

  import gw_cfg_pkg::*;
  import gw_pkg::*;
  import gw_path_pkg::*;

  localparam int unsigned Watchdog = 2000000;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  logic                                          clk;
  logic                                          rst_n;
  logic                                          slot_wr_valid;
  slot_wr_t                                      slot_wr;
  logic                                          start;
  core_job_t                                     job;
  logic                                          walk_done;
  logic                                          done;
  logic                                          busy;
  logic                                          evt_valid;
  dec_evt_t                                      evt;
  logic        [      LMAX-1:0][NODE_LEAVES-1:0] spc_x;
  spc_fork_t   [      LMAX-1:0]                  spc_fork;
  logic        [      LMAX-1:0][       PM_W-1:0] pen0;
  logic        [      LMAX-1:0][       PM_W-1:0] pen1;
  logic        [      LMAX-1:0]                  pc_bit;
  logic                                          surv_valid;
  surv_t       [      LMAX-1:0]                  surv;
  logic        [      LMAX-1:0][       PM_W-1:0] pm;
  logic        [      LMAX-1:0]                  infinite;
  logic        [      LMAX-1:0][KNOWN_CNT_W-1:0] mismatches;
  logic        [  PM_ABS_W-1:0]                  offset;
  logic        [      ROW_AW:0]                  rows;
  logic                                          tb_bank;
  logic                                          tb_row_re;
  logic        [    ROW_AW-1:0]                  tb_row_addr;
  path_row_t                                     tb_row;
  logic                                          tb_uword_re;
  logic        [  UWORD_AW-1:0]                  tb_uword_addr;
  path_uword_t                                   tb_uword;
  logic                                          res_valid;
  logic                                          res_ready;
  core_res_t                                     res;
  logic                                          pay_valid;
  logic                                          pay_ready;
  logic        [MEM_DATA_W-1:0]                  pay_data;
  logic                                          pay_last;
  logic                                          slot_free;
  logic                                          slot_free_idx;

  gw_path u_path (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clk_on_i       (1'b0),
      .start_i        (start),
      .job_i          (job),
      .evt_valid_i    (evt_valid),
      .evt_i          (evt),
      .pen0_i         (pen0),
      .pen1_i         (pen1),
      .mismatch_i     ('0),
      .pc_bit_o       (pc_bit),
      .spc_x_i        (spc_x),
      .surv_valid_o   (surv_valid),
      .surv_o         (surv),
      .pm_o           (pm),
      .inf_o          (infinite),
      .mismatches_o   (mismatches),
      .offset_o       (offset),
      .rows_o         (rows),
      .tb_bank_i      (tb_bank),
      .tb_row_re_i    (tb_row_re),
      .tb_row_addr_i  (tb_row_addr),
      .tb_row_o       (tb_row),
      .tb_uword_re_i  (tb_uword_re),
      .tb_uword_addr_i(tb_uword_addr),
      .tb_uword_o     (tb_uword)
  );

  gw_select u_select (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clk_on_i       (1'b0),
      .slot_wr_valid_i(slot_wr_valid),
      .slot_wr_i      (slot_wr),
      .start_i        (start),
      .job_i          (job),
      .walk_done_i    (walk_done),
      .done_o         (done),
      .busy_o         (busy),
      .last_attempt_i (1'b1),
      .pass_o         (),
      .retry_o        (),
      .evt_valid_i    (evt_valid),
      .evt_i          (evt),
      .surv_valid_i   (surv_valid),
      .surv_i         (surv),
      .spc_fork_i     (spc_fork),
      .pm_i           (pm),
      .inf_i          (infinite),
      .mismatches_i   (mismatches),
      .offset_i       (offset),
      .rows_i         (rows),
      .tb_bank_o      (tb_bank),
      .tb_row_re_o    (tb_row_re),
      .tb_row_addr_o  (tb_row_addr),
      .tb_row_i       (tb_row),
      .tb_uword_re_o  (tb_uword_re),
      .tb_uword_addr_o(tb_uword_addr),
      .tb_uword_i     (tb_uword),
      .res_valid_o    (res_valid),
      .res_ready_i    (res_ready),
      .res_o          (res),
      .pay_valid_o    (pay_valid),
      .pay_ready_i    (pay_ready),
      .pay_data_o     (pay_data),
      .pay_last_o     (pay_last),
      .slot_free_o    (slot_free),
      .slot_free_idx_o(slot_free_idx)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // --------------------------------------------------------------------------
  // Job description
  // --------------------------------------------------------------------------

  typedef enum int {
    OP_FROZEN,
    OP_PC,
    OP_RATE0,
    OP_INFO,
    OP_REP,
    OP_RATE1,
    OP_SPC
  } op_kind_e;

  typedef struct {
    op_kind_e kind;
    int       stage;
    int       leaf;
  } op_t;

  typedef struct {
    status_e             status;
    logic [1:0]          rnti_idx;
    logic [PM_ABS_W-1:0] metric;
    logic [GAP_W-1:0]    gap;
    int                  a_seg;
    logic                slot;
    logic [PAY_BITS-1:0] payload;
  } result_t;

  op_t                   ops          [$];
  logic      [CRC_W-1:0] columns      [$];
  int                    pay_index    [$];
  int                    n_log2;
  int                    a_seg;
  job_type_e             job_type;
  logic      [CRC_W-1:0] crc_expected;
  core_job_t             next_job;
  bit                    pc_open;
  bit                    last_rate1;

  // code tree in SC order with the shortcut rules of the construction
  function automatic void build_node(input int stage, input int leaf, input bit root,
                                     input bit right_of_rate1);
    int pick;
    if (stage == 0) begin
      pick = $urandom_range(0, 9);
      if (pick < 4) ops.push_back('{OP_FROZEN, 0, leaf});
      else if (pick < 5 && pc_open) ops.push_back('{OP_PC, 0, leaf});
      else ops.push_back('{OP_INFO, 0, leaf});
      last_rate1 = 1'b0;
      return;
    end
    if (!root && stage <= 6) begin
      pick = $urandom_range(0, 9);
      if (pick == 0) begin
        ops.push_back('{OP_RATE0, stage, leaf});
        last_rate1 = 1'b0;
        return;
      end
      if (pick == 1) begin
        ops.push_back('{OP_REP, stage, leaf});
        pc_open    = 1'b0;
        last_rate1 = 1'b0;
        return;
      end
      if (pick == 2 && (!right_of_rate1 || stage == 6)) begin
        ops.push_back('{OP_RATE1, stage, leaf});
        pc_open    = 1'b0;
        last_rate1 = 1'b1;
        return;
      end
      if (pick == 3 && stage >= 2 && (!right_of_rate1 || stage == 6)) begin
        ops.push_back('{OP_SPC, stage, leaf});
        pc_open    = 1'b0;
        last_rate1 = 1'b1;
        return;
      end
    end
    last_rate1 = 1'b0;
    build_node(stage - 1, leaf, 1'b0, 1'b0);
    build_node(stage - 1, leaf + (1 << (stage - 1)), 1'b0, last_rate1);
    last_rate1 = 1'b0;
  endfunction

  function automatic int decided_bits();
    int count;
    count = 0;
    foreach (ops[i]) begin
      if (ops[i].kind == OP_INFO || ops[i].kind == OP_REP) count += 1;
      if (ops[i].kind == OP_RATE1) count += 1 << ops[i].stage;
      if (ops[i].kind == OP_SPC) count += (1 << ops[i].stage) - 1;
    end
    return count;
  endfunction

  // random column pool, zero half of the time so that paths pass
  function automatic logic [CRC_W-1:0] draw_column(input logic [RNTI_W-1:0] rnti_mix);
    case ($urandom_range(
        0, 5
    ))
      0, 1, 2: return '0;
      3:       return CRC_W'(rnti_mix);
      4:       return CRC_W'(1) << $urandom_range(0, CRC_W - 1);
      default: return CRC_W'($urandom);
    endcase
  endfunction

  task automatic make_job(input int index);
    int decided;
    int order[$];
    ops.delete();
    columns.delete();
    pay_index.delete();
    do begin
      ops.delete();
      n_log2 = $urandom_range(5, $clog2(NMAX_DEC));
      if ($urandom_range(0, 2) == 0) n_log2 = 5;
      pc_open    = 1'b1;
      last_rate1 = 1'b0;
      build_node(n_log2, 0, 1'b1, 1'b0);
      decided = decided_bits();
    end while (decided < 1);

    next_job            = '0;
    next_job.slot       = 1'(index);
    next_job.half       = 1'($urandom);
    next_job.list_size  = LIST_W'($urandom_range(1, LMAX));
    next_job.rnti_count = 3'($urandom_range(1, NUM_RNTI));
    for (int k = 0; k < NUM_RNTI; k++) next_job.rnti[k] = RNTI_W'($urandom);

    if (DEC_TYPES[JOB_DEC_DCI]) begin
      job_type = ($urandom_range(0, 3) == 0) ? JOB_DEC_PBCH : JOB_DEC_DCI;
    end else begin
      job_type = JOB_DEC_UCI;
    end
    crc_expected = '0;
    if ($urandom_range(0, 2) == 0) next_job.rnti[$urandom_range(1, NUM_RNTI-1)] = next_job.rnti[0];
    if (job_type == JOB_DEC_DCI) begin
      // now and then an RNTI past the list length, which must not pass
      crc_expected = CRC_W'({
        $urandom_range(0, 3) == 0 ? 8'($urandom) : 8'd0,
        next_job.rnti[$urandom_range(
            0, 3
        )==0?$urandom_range(
            0, NUM_RNTI-1
        ) : $urandom_range(
            0, int'(next_job.rnti_count)-1
        )]
      });
    end

    for (int j = 0; j < decided; j++) begin
      columns.push_back(draw_column(
                        next_job.rnti[$urandom_range(
                            0, NUM_RNTI-1
                        )] ^ next_job.rnti[$urandom_range(
                            0, NUM_RNTI-1)]
                        ));
    end

    // payload bits sit on a random subset of the decided bits
    a_seg = $urandom_range(1, decided);
    for (int j = 0; j < decided; j++) order.push_back(j);
    order.shuffle();
    for (int j = 0; j < decided; j++) pay_index.push_back(-1);
    for (int i = 0; i < a_seg; i++) pay_index[order[i]] = i;
  endtask

  // --------------------------------------------------------------------------
  // Slot table writes
  // --------------------------------------------------------------------------

  task automatic write_tables(input logic slot);
    slot_params_t params;
    int           decided;
    decided              = columns.size();
    params               = '0;
    params.crc_expected  = CRC_MAX_W'(crc_expected);
    params.info_count    = K_W'(decided);
    params.job_type      = job_type;
    params.params.a_seg  = A_W'(a_seg);
    params.params.n_log2 = NLOG_W'(n_log2);
    params.params.valid  = 1'b1;

    @(negedge clk);
    slot_wr_valid = 1'b1;
    slot_wr       = '0;
    slot_wr.slot  = slot;
    slot_wr.mem   = SLOT_MEM_PARAMS;
    slot_wr.data  = SLOT_WR_W'(params);
    for (int w = 0; w < (decided + 3) / 4; w++) begin
      @(negedge clk);
      slot_wr_valid = ($urandom_range(0, 3) != 0);
      slot_wr.mem   = SLOT_MEM_INFO;
      slot_wr.addr  = SLOT_ADDR_W'(w);
      slot_wr.data  = $urandom;
      for (int e = 0; e < 4; e++) begin
        info_entry_t entry;
        entry = '0;
        if (4 * w + e < decided) begin
          entry.column      = CRC_MAX_W'(columns[4*w+e]);
          entry.payload     = (pay_index[4*w+e] >= 0);
          entry.payload_idx = entry.payload ? (A_W + 1)'(pay_index[4*w+e]) : '0;
        end
        slot_wr.data[e*INFO_ENTRY_W+:INFO_ENTRY_W] = INFO_ENTRY_W'(entry);
      end
      if (!slot_wr_valid) w--;
    end
    @(negedge clk);
    slot_wr_valid = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Reference list decoder
  // --------------------------------------------------------------------------

  typedef struct {
    int               pm;
    bit infinite;
    logic [4:0]       pc;
    logic [CRC_W-1:0] syn;
    bit               u[$];
    bit               x[64];
    logic [CRC_W-1:0] col_p;
  } path_t;

  path_t            ref_path   [LMAX];
  int               ref_offset;
  int               ref_list;
  int               ref_entry;
  surv_t [LMAX-1:0] surv_expect[   $];

  function automatic void ref_start(input int list);
    ref_list   = list;
    ref_offset = 0;
    ref_entry  = 0;
    for (int r = 0; r < LMAX; r++) begin
      ref_path[r].pm = 0;
      ref_path[r].infinite = (r != 0);
      ref_path[r].pc = '0;
      ref_path[r].syn = '0;
      ref_path[r].u.delete();
    end
  endfunction

  function automatic logic [4:0] rotate(input logic [4:0] value, input int count);
    logic [4:0] result;
    result = value;
    for (int i = 0; i < count; i++) result = {result[0], result[4:1]};
    return result;
  endfunction

  function automatic int sat(input int value, input int limit);
    return (value > limit) ? limit : value;
  endfunction

  function automatic void ref_step(input op_kind_e kind, input int leaves,
                                   input logic [LMAX-1:0][PM_W-1:0] p0,
                                   input logic [LMAX-1:0][PM_W-1:0] p1);
    for (int r = 0; r < LMAX; r++) begin
      ref_path[r].pc = rotate(ref_path[r].pc, leaves);
      if (ref_path[r].infinite) continue;
      if (kind == OP_PC && ref_path[r].pc[0]) begin
        ref_path[r].pm = sat(ref_path[r].pm + int'(p1[r]), PM_MAX);
      end else begin
        ref_path[r].pm = sat(ref_path[r].pm + int'(p0[r]), PM_MAX);
      end
    end
  endfunction

  // candidate a sorts ahead of b: (infinite flag, metric, index)
  function automatic bit ahead(input int a, input int b, input bit inf_c[2*LMAX],
                               input int pm_c[2*LMAX]);
    if (inf_c[a] != inf_c[b]) return !inf_c[a];
    if (pm_c[a] != pm_c[b]) return pm_c[a] < pm_c[b];
    return a < b;
  endfunction

  function automatic void ref_fork(input op_kind_e kind, input int index, input int leaves,
                                   input logic [LMAX-1:0][PM_W-1:0] p0,
                                   input logic [LMAX-1:0][PM_W-1:0] p1);
    bit                inf_c  [2*LMAX];
    int                pm_c   [2*LMAX];
    int                order  [2*LMAX];
    path_t             next   [  LMAX];
    surv_t [ LMAX-1:0] map;
    logic  [CRC_W-1:0] column;

    column = columns[ref_entry];
    for (int p = 0; p < LMAX; p++) begin
      for (int b = 0; b < 2; b++) begin
        inf_c[2*p+b] = ref_path[p].infinite;
        pm_c[2*p+b]  = sat(ref_path[p].pm + int'(b ? p1[p] : p0[p]), PM_MAX);
      end
    end
    // only the slots of the list take part
    for (int i = 0; i < 2 * LMAX; i++) order[i] = i;
    for (int i = 1; i < 2 * ref_list; i++) begin
      for (int j = i; j > 0 && ahead(order[j], order[j-1], inf_c, pm_c); j--) begin
        int held;
        held = order[j];
        order[j] = order[j-1];
        order[j-1] = held;
      end
    end

    for (int r = 0; r < LMAX; r++) begin
      int cand;
      int parent;
      bit value;
      cand             = (r < ref_list) ? order[r] : 2 * r;
      parent           = cand / 2;
      value            = cand % 2;
      map[r].parent    = SLOT_W'(parent);
      map[r].bit_value = value;
      next[r]          = ref_path[parent];
      next[r].infinite = (r < ref_list) ? inf_c[cand] : 1'b1;
      next[r].pm       = next[r].infinite ? pm_c[cand] : pm_c[cand] - pm_c[order[0]];
      if (value) next[r].syn = next[r].syn ^ column;
      if (kind == OP_INFO) begin
        next[r].pc    = rotate(next[r].pc, 1);
        next[r].pc[0] = next[r].pc[0] ^ value;
        next[r].u.push_back(value);
      end else if (kind == OP_REP) begin
        next[r].u.push_back(value);
      end else if (kind == OP_RATE1) begin
        next[r].x[index] = value;
        // u = x G_m once the last code bit is known
        if (index == leaves - 1) begin
          bit u[64];
          for (int i = 0; i < leaves; i++) u[i] = next[r].x[i];
          for (int span = 1; span < leaves; span *= 2) begin
            for (int i = 0; i < leaves; i++) begin
              if ((i & span) == 0) u[i] = u[i] ^ u[i+span];
            end
          end
          for (int i = 0; i < leaves; i++) next[r].u.push_back(u[i]);
        end
      end
    end
    ref_offset = sat(ref_offset + pm_c[order[0]], (1 << PM_ABS_W) - 1);
    ref_path   = next;
    ref_entry++;
    surv_expect.push_back(map);
  endfunction

  // SPC fork k, with the slot fields and code words the datapath would send
  function automatic void ref_fork_spc(input int index, input int leaves,
                                       input logic [LMAX-1:0][PM_W-1:0] p0,
                                       input logic [LMAX-1:0][PM_W-1:0] p1);
    path_t             prior    [LMAX];
    logic  [CRC_W-1:0] col_low;
    logic  [CRC_W-1:0] col_high;
    surv_t [ LMAX-1:0] map;
    prior    = ref_path;
    col_low  = (index == 0) ? '0 : columns[ref_entry-1];
    col_high = columns[ref_entry];
    ref_fork(OP_SPC, index, leaves, p0, p1);
    map = surv_expect[$];
    for (int r = 0; r < LMAX; r++) begin
      spc_fork_t from;
      bit        value;
      from = spc_fork[map[r].parent];
      value = map[r].bit_value;
      ref_path[r].syn = prior[map[r].parent].syn;
      ref_path[r].col_p = from.p_low ? col_low : from.p_high ? col_high :
                          prior[map[r].parent].col_p;
      if (from.hard_j ^ value) ref_path[r].syn ^= from.j_high ? col_high : col_low;
      if (index == leaves - 2) begin
        bit u[64];
        if (from.xp ^ value) ref_path[r].syn ^= ref_path[r].col_p;
        for (int i = 0; i < leaves; i++) u[i] = spc_x[r][i];
        for (int span = 1; span < leaves; span *= 2) begin
          for (int i = 0; i < leaves; i++) begin
            if ((i & span) == 0) u[i] = u[i] ^ u[i+span];
          end
        end
        for (int i = 1; i < leaves; i++) ref_path[r].u.push_back(u[i]);
      end
    end
  endfunction

  // random slot fields of an SPC fork and even-weight code words
  function automatic void draw_spc(input int leaves);
    for (int r = 0; r < LMAX; r++) begin
      spc_fork[r] = spc_fork_t'($urandom);
      spc_x[r]    = '0;
      for (int i = 1; i < leaves; i++) spc_x[r][i] = 1'($urandom);
      spc_x[r][0] = ^spc_x[r];
    end
  endfunction

  function automatic result_t ref_select(input core_job_t decode_job);
    result_t result;
    int      chosen;
    int      other;
    result.status   = ST_CRC_FAIL;
    result.rnti_idx = '0;
    result.a_seg    = a_seg;
    result.slot     = decode_job.slot;
    chosen          = -1;
    for (int r = 0; r < LMAX; r++) begin
      logic [CRC_W-1:0] residual;
      bit               pass;
      int               first_rnti;
      if (ref_path[r].infinite) continue;
      pass       = 1'b0;
      first_rnti = 0;
      if (job_type == JOB_DEC_DCI) begin
        residual = ref_path[r].syn ^ crc_expected;
        for (int k = int'(decode_job.rnti_count) - 1; k >= 0; k--) begin
          if (CRC_MAX_W'(residual) == CRC_MAX_W'(decode_job.rnti[k])) begin
            pass       = 1'b1;
            first_rnti = k;
          end
        end
      end else begin
        pass = (ref_path[r].syn == '0);
      end
      // lowest metric among passing slots, ties to the lower slot
      if (pass && (chosen < 0 || ref_path[r].pm < ref_path[chosen].pm)) begin
        chosen          = r;
        result.status   = ST_OK;
        result.rnti_idx = 2'(first_rnti);
      end
    end
    if (chosen < 0) begin
      chosen = 0;
      for (int r = 0; r < LMAX; r++) begin
        if (!ref_path[r].infinite && ref_path[r].pm < ref_path[chosen].pm) chosen = r;
      end
    end
    if (result.status == ST_CRC_FAIL) result.rnti_idx = '0;

    other = -1;
    for (int r = 0; r < LMAX; r++) begin
      if (!ref_path[r].infinite && r != chosen && (other < 0 || ref_path[r].pm < other))
        other = ref_path[r].pm;
    end
    result.metric = PM_ABS_W'(sat(ref_offset + ref_path[chosen].pm, (1 << PM_ABS_W) - 1));
    result.gap    = (other < 0) ? GAP_W'(32767) : GAP_W'(other - ref_path[chosen].pm);

    result.payload = '0;
    for (int j = 0; j < pay_index.size(); j++) begin
      if (pay_index[j] >= 0) result.payload[pay_index[j]] = ref_path[chosen].u[j];
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Walker model
  // --------------------------------------------------------------------------

  int      errors;
  int      forks_checked;
  int      passed_crc;
  int      cycles;
  int      jobs_done;
  int      jobs_total;
  result_t results       [$];

  function automatic void draw_penalties();
    int mode;
    mode = $urandom_range(0, 3);
    for (int r = 0; r < LMAX; r++) begin
      case (mode)
        0: begin
          pen0[r] = PM_W'($urandom_range(0, 2));
          pen1[r] = PM_W'($urandom_range(0, 2));
        end
        1: begin
          pen0[r] = PM_W'($urandom_range(0, 40));
          pen1[r] = PM_W'($urandom_range(0, 40));
        end
        2: begin
          pen0[r] = '0;
          pen1[r] = PM_W'($urandom_range(0, 1) ? PM_MAX : $urandom_range(0, 200));
        end
        default: begin
          pen0[r] = PM_W'($urandom);
          pen1[r] = PM_W'($urandom);
        end
      endcase
    end
  endfunction

  task automatic check_state();
    for (int r = 0; r < LMAX; r++) begin
      if (infinite[r] !== ref_path[r].infinite || (!ref_path[r].infinite && int'(pm[r]) != ref_path[r].pm)) begin
        if (errors < 20) begin
          $display("%%Error: slot %0d infinite %0b pm %0d, reference infinite %0b pm %0d", r,
                   infinite[r], pm[r], ref_path[r].infinite, ref_path[r].pm);
        end
        errors++;
      end
    end
  endtask

  task automatic idle(input int count);
    repeat (count) begin
      @(negedge clk);
      evt_valid = 1'b0;
    end
  endtask

  task automatic issue(input dec_kind_e kind, input bit crc, input bit first, input bit last,
                       input int stage, input int leaves, input int leaf);
    @(negedge clk);
    check_state();
    draw_penalties();
    evt_valid      = 1'b1;
    evt            = '0;
    evt.kind       = kind;
    evt.crc        = crc;
    evt.node_first = first;
    evt.node_last  = last;
    evt.stage      = 3'(stage);
    evt.rotate     = 7'(leaves);
    evt.leaf       = LEAF_W'(leaf);
  endtask

  task automatic run_job();
    ref_start(int'(next_job.list_size));
    @(negedge clk);
    start = 1'b1;
    job   = next_job;
    @(negedge clk);
    start = 1'b0;
    idle($urandom_range(2, 4));

    foreach (ops[i]) begin
      int leaves;
      leaves = 1 << ops[i].stage;
      case (ops[i].kind)
        OP_FROZEN, OP_RATE0: begin
          issue(ops[i].kind == OP_FROZEN ? DEC_FROZEN : DEC_RATE0, 1'b0, 1'b1, 1'b1, ops[i].stage,
                leaves, ops[i].leaf);
          ref_step(ops[i].kind, leaves, pen0, pen1);
          idle($urandom_range(0, 1) + (ops[i].kind == OP_RATE0 ? 1 : 0));
        end
        OP_PC: begin
          issue(DEC_PC, 1'b0, 1'b1, 1'b1, 0, 1, ops[i].leaf);
          for (int r = 0; r < LMAX; r++) begin
            if (pc_bit[r] !== ref_path[r].pc[1]) begin
              $display("%%Error: slot %0d PC bit %0b, reference %0b", r, pc_bit[r],
                       ref_path[r].pc[1]);
              errors++;
            end
          end
          ref_step(OP_PC, 1, pen0, pen1);
          idle($urandom_range(0, 1));
        end
        OP_INFO, OP_REP: begin
          issue(DEC_FORK, 1'b1, 1'b1, 1'b1, ops[i].stage, leaves, ops[i].leaf);
          ref_fork(ops[i].kind, 0, 1, pen0, pen1);
          idle(COST_FORK - 1 + $urandom_range(0, 1) + (ops[i].kind == OP_REP ? 2 : 0));
        end
        OP_SPC: begin
          issue(DEC_RATE0, 1'b0, 1'b1, 1'b1, ops[i].stage, 0, ops[i].leaf);
          ref_step(OP_RATE0, 0, pen0, pen1);
          for (int j = 0; j < leaves - 1; j++) begin
            issue(DEC_FORK, 1'b1, j == 0, j == leaves - 2, ops[i].stage, leaves, ops[i].leaf);
            evt.spc = 1'b1;
            draw_spc(leaves);
            ref_fork_spc(j, leaves, pen0, pen1);
            idle(COST_FORK - 1);
          end
          idle(1 + (leaves > 8 ? leaves / 8 : 1) + $urandom_range(0, 1));
        end
        default: begin
          for (int j = 0; j < leaves; j++) begin
            issue(DEC_FORK, 1'b1, j == 0, j == leaves - 1, ops[i].stage, leaves, ops[i].leaf);
            ref_fork(OP_RATE1, j, leaves, pen0, pen1);
            idle(COST_FORK - 1);
          end
          // tail cycle, then room for the u words before the next node
          idle(1 + (leaves > 8 ? leaves / 8 : 1) + $urandom_range(0, 1));
        end
      endcase
    end

    @(negedge clk);
    evt_valid = 1'b0;
    check_state();
    walk_done = 1'b1;
    results.push_back(ref_select(job));
    @(negedge clk);
    walk_done = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Checkers
  // --------------------------------------------------------------------------

  int walk_done_cycle;
  int start_cycle;

  always @(posedge clk) begin
    cycles++;
    if (cycles > Watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycles);
      $finish;
    end
    if (rst_n && walk_done) walk_done_cycle <= cycles;
    if (rst_n && start) start_cycle <= cycles;
    if (rst_n && done && (cycles - walk_done_cycle != COST_SELECT)) begin
      $display("%%Error: done %0d cycles after walk_done", cycles - walk_done_cycle);
      errors++;
    end
    if (rst_n && surv_valid) begin
      surv_t [LMAX-1:0] want;
      want = surv_expect.pop_front();
      forks_checked++;
      for (int r = 0; r < LMAX; r++) begin
        if (surv[r] !== want[r]) begin
          if (errors < 20) begin
            $display("%%Error: survivor of slot %0d is %0d/%0b, reference %0d/%0b", r,
                     surv[r].parent, surv[r].bit_value, want[r].parent, want[r].bit_value);
          end
          errors++;
        end
      end
    end
  end

  // result writer with random backpressure
  initial begin
    res_ready = 1'b0;
    pay_ready = 1'b0;
    forever begin
      result_t want;
      int      beats;
      @(negedge clk);
      res_ready = ($urandom_range(0, 2) != 0);
      pay_ready = ($urandom_range(0, 2) != 0);
      if (res_valid && res_ready) begin
        want = results.pop_front();
        if (res.slot !== want.slot || res.status !== want.status || res.rnti_idx !== want.rnti_idx ||
            res.metric !== want.metric || res.gap !== want.gap || int'(res.a_seg) != want.a_seg) begin
          $display("%%Error: result slot %0d status %0d rnti %0d metric %0d gap %0d a %0d",
                   res.slot, res.status, res.rnti_idx, res.metric, $signed(res.gap), res.a_seg);
          $display("%%Error: expected slot %0d status %0d rnti %0d metric %0d gap %0d a %0d",
                   want.slot, want.status, want.rnti_idx, want.metric, $signed(want.gap),
                   want.a_seg);
          errors++;
        end
        if (want.status == ST_OK) passed_crc++;
        beats = (want.a_seg + MEM_DATA_W - 1) / MEM_DATA_W;
        for (int b = 0; b < beats; b++) begin
          do begin
            @(negedge clk);
            res_ready = 1'b0;
            pay_ready = ($urandom_range(0, 2) != 0);
          end while (!(pay_valid && pay_ready));
          if (pay_data !== want.payload[b*MEM_DATA_W+:MEM_DATA_W] || pay_last !== (b == beats - 1)) begin
            $display("%%Error: payload beat %0d is %h last %0b, expected %h", b, pay_data,
                     pay_last, want.payload[b*MEM_DATA_W+:MEM_DATA_W]);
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

  bit slot_busy[2];

  always @(posedge clk) begin
    if (rst_n && slot_free) slot_busy[slot_free_idx] <= 1'b0;
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs_total)) jobs_total = 60;
    void'($urandom(seed));
    rst_n         = 1'b0;
    slot_wr_valid = 1'b0;
    slot_wr       = '0;
    start         = 1'b0;
    job           = '0;
    walk_done     = 1'b0;
    evt_valid     = 1'b0;
    evt           = '0;
    pen0          = '0;
    pen1          = '0;
    spc_x         = '0;
    spc_fork      = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int index = 0; index < jobs_total; index++) begin
      logic slot;
      slot = 1'(index);
      while (slot_busy[slot]) @(negedge clk);
      make_job(index);
      write_tables(slot);
      // the scheduler keeps 4 cycles between done and the next start
      while (busy) @(negedge clk);
      idle(3 + $urandom_range(0, 2));
      slot_busy[slot] = 1'b1;
      run_job();
    end

    while (jobs_done < jobs_total) @(negedge clk);
    repeat (5) @(negedge clk);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors in %0d jobs", errors, jobs_done);
    end else begin
      $display("TEST PASSED: %0d jobs, %0d with a passing path, %0d survivor maps", jobs_done,
               passed_crc, forks_checked);
    end
    $finish;
  end

endmodule
