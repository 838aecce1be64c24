// ============================================================================
// gw_select.sv : CRC syndromes, path selection and reliability
// ============================================================================

module gw_select
  import gw_pkg::*;
  import gw_path_pkg::*;
#(
    parameter int unsigned LMAX     = gw_cfg_pkg::LMAX,
    parameter int unsigned NMAX_DEC = gw_cfg_pkg::NMAX_DEC
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_on_i,

    // job-slot tables
    input logic     slot_wr_valid_i,
    input slot_wr_t slot_wr_i,

    // job control
    input  logic      start_i,
    input  core_job_t job_i,
    input  logic      walk_done_i,
    output logic      done_o,
    output logic      busy_o,

    // attempt outcome
    input  logic last_attempt_i,
    output logic pass_o,
    output logic retry_o,

    // walker events and survivor map
    input logic                 evt_valid_i,
    input dec_evt_t             evt_i,
    input logic                 surv_valid_i,
    input surv_t     [LMAX-1:0] surv_i,
    input spc_fork_t [LMAX-1:0] spc_fork_i,

    // list state
    input logic [    LMAX-1:0][       PM_W-1:0] pm_i,
    input logic [    LMAX-1:0]                  inf_i,
    input logic [    LMAX-1:0][KNOWN_CNT_W-1:0] mismatches_i,
    input logic [PM_ABS_W-1:0]                  offset_i,
    input logic [    ROW_AW:0]                  rows_i,

    // path memory
    output logic                       tb_bank_o,
    output logic                       tb_row_re_o,
    output logic        [  ROW_AW-1:0] tb_row_addr_o,
    input  path_row_t                  tb_row_i,
    output logic                       tb_uword_re_o,
    output logic        [UWORD_AW-1:0] tb_uword_addr_o,
    input  path_uword_t                tb_uword_i,

    // result
    output logic                       res_valid_o,
    input  logic                       res_ready_i,
    output core_res_t                  res_o,
    output logic                       pay_valid_o,
    input  logic                       pay_ready_i,
    output logic      [MEM_DATA_W-1:0] pay_data_o,
    output logic                       pay_last_o,
    output logic                       slot_free_o,
    output logic                       slot_free_idx_o
);

  `include "gw_assert.svh"

  localparam int unsigned SelDelay = COST_SELECT;

  if ((LMAX != gw_cfg_pkg::LMAX) || (NMAX_DEC != gw_cfg_pkg::NMAX_DEC)) begin : g_param_check
    $error("gw_select: parameters must match gw_cfg_pkg");
  end

  if (SelDelay < 4) begin : g_delay_check
    $error("gw_select: the selection pipeline needs at least four cycles");
  end

  // --------------------------------------------------------------------------
  // Job registers
  // --------------------------------------------------------------------------

  slot_params_t [JOB_SLOTS-1:0]             params_q;
  slot_params_t                             params;
  logic                                     job_slot_q;
  logic         [   LIST_W-1:0]             list_q;
  logic         [          2:0]             rnti_count_q;
  logic         [ NUM_RNTI-1:0][RNTI_W-1:0] rnti_q;
  logic                                     decoding_q;
  logic                                     busy_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (slot_wr_valid_i && (slot_wr_i.mem == SLOT_MEM_PARAMS) && (slot_wr_i.slot == 1'(s)) &&
          (slot_wr_i.addr == '0)) begin
        params_q[s] <= slot_wr_i.data[$bits(slot_params_t)-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_slot_q   <= 1'b0;
      list_q       <= LIST_W'(1);
      rnti_count_q <= '0;
      rnti_q       <= '0;
      decoding_q   <= 1'b0;
      busy_q       <= 1'b0;
    end else begin
      if (start_i) begin
        job_slot_q   <= job_i.slot;
        list_q       <= job_i.list_size;
        rnti_count_q <= job_i.rnti_count;
        rnti_q       <= job_i.rnti;
      end
      if (start_i) begin
        decoding_q <= 1'b1;
      end else if (walk_done_i) begin
        decoding_q <= 1'b0;
      end
      if (start_i) begin
        busy_q <= 1'b1;
      end else if (done_o || retry_o) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign params = params_q[job_slot_q];
  assign busy_o = start_i || busy_q;

  // --------------------------------------------------------------------------
  // Information tables, one per job slot
  // --------------------------------------------------------------------------

  info_word_t                 info_wdata;
  info_word_t [JOB_SLOTS-1:0] info_rdata;
  logic                       fetch_re;
  logic       [  INFO_AW-1:0] fetch_addr_q;
  logic                       trace_re;
  logic                       trace_slot;
  logic       [  INFO_AW-1:0] trace_addr;

  always_comb begin
    for (int e = 0; e < INFO_PER_WR; e++) begin
      info_entry_t entry;
      entry                     = slot_wr_i.data[e*INFO_ENTRY_W+:$bits(info_entry_t)];
      info_wdata[e].payload     = entry.payload;
      info_wdata[e].payload_idx = entry.payload_idx;
      info_wdata[e].column      = entry.column[CRC_W-1:0];
    end
  end

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_info
    logic we;
    logic fetch;
    logic trace;

    assign we    = slot_wr_valid_i && (slot_wr_i.mem == SLOT_MEM_INFO) && (slot_wr_i.slot == 1'(s));
    assign fetch = fetch_re && (job_slot_q == 1'(s));
    assign trace = trace_re && (trace_slot == 1'(s));

    gw_ram_1p #(
        .DEPTH(INFO_WORDS),
        .WIDTH($bits(info_word_t))
    ) u_info (
        .clk_i  (clk_i),
        .req_i  (we || fetch || trace),
        .we_i   (we),
        .group_en_i(1'b1),
        .addr_i (we ? slot_wr_i.addr[INFO_AW-1:0] : (fetch ? fetch_addr_q : trace_addr)),
        .wdata_i(info_wdata),
        .rdata_o(info_rdata[s])
    );

    // construction never writes a slot in use, decode and traceback use different slots
    `GW_ASSERT_NEVER(info_port_clash_a, (we && (fetch || trace)) || (fetch && trace), clk_i, rst_ni)
  end

  // --------------------------------------------------------------------------
  // Column read-ahead
  // --------------------------------------------------------------------------

  // Two words are kept ahead of the decided-bit pointer. Known leaves can
  // take an entry in every cycle. A refill lands three cycles after a word
  // empties, while the word behind it still has four entries to give.
  info_word_t [           1:0] ahead_q;
  logic       [           1:0] ahead_cnt_q;
  logic                        fetch_pend_q;
  logic       [           1:0] entry_q;
  logic       [DEC_BITS_W-1:0] decided_q;
  logic                        take;
  logic                        known_take;
  logic                        pop;
  logic       [           1:0] kept;
  logic       [     CRC_W-1:0] column_q;
  logic       [     CRC_W-1:0] column_low_q;
  logic                        spc_q;
  logic                        spc_last_q;

  assign take       = evt_valid_i && evt_i.crc;
  assign known_take = evt_valid_i && evt_i.known;
  assign pop        = take && (entry_q == 2'd3);
  assign fetch_re   = decoding_q && !start_i && ((ahead_cnt_q + 2'(fetch_pend_q)) < 2'd2);
  assign kept       = ahead_cnt_q - 2'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_cnt_q  <= '0;
      fetch_pend_q <= 1'b0;
      fetch_addr_q <= '0;
      entry_q      <= '0;
      decided_q    <= '0;
    end else if (start_i) begin
      ahead_cnt_q  <= '0;
      fetch_pend_q <= 1'b0;
      fetch_addr_q <= '0;
      entry_q      <= '0;
      decided_q    <= '0;
    end else begin
      fetch_pend_q <= fetch_re;
      if (fetch_re) begin
        fetch_addr_q <= fetch_addr_q + 1'b1;
      end
      ahead_cnt_q <= kept + 2'(fetch_pend_q);
      if (take) begin
        entry_q   <= entry_q + 2'd1;
        decided_q <= decided_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      ahead_q[0] <= ahead_q[1];
    end
    if (fetch_pend_q) begin
      if (kept == '0) begin
        ahead_q[0] <= info_rdata[job_slot_q];
      end else begin
        ahead_q[1] <= info_rdata[job_slot_q];
      end
    end
    if (evt_valid_i && (evt_i.kind == DEC_FORK)) begin
      column_q     <= take ? ahead_q[0][entry_q].column : '0;
      column_low_q <= evt_i.node_first ? '0 : column_q;
      spc_q        <= evt_i.spc;
      spc_last_q   <= evt_i.node_last;
    end
  end

  // --------------------------------------------------------------------------
  // Syndromes
  // --------------------------------------------------------------------------

  logic [LMAX-1:0][CRC_W-1:0] syn_q;
  logic [LMAX-1:0][CRC_W-1:0] syn_d;
  logic [LMAX-1:0][CRC_W-1:0] col_p_q;
  logic [LMAX-1:0][CRC_W-1:0] col_p_d;

  // SPC fork k holds the columns of code bits k (low) and k + 1 (high). A
  // slot adds its decided bit x_j when it is final, and x_p at the last fork,
  // from the column of p that it picked up at fork p - 1 or p.
  always_comb begin
    spc_fork_t             from;
    logic                  bit_value;
    logic      [CRC_W-1:0] column_j;
    syn_d     = syn_q;
    col_p_d   = col_p_q;
    from      = '0;
    bit_value = 1'b0;
    column_j  = '0;
    if (start_i) begin
      syn_d = '0;
    end else if (surv_valid_i && spc_q) begin
      for (int r = 0; r < LMAX; r++) begin
        from = spc_fork_i[surv_i[r].parent[PATH_W-1:0]];
        bit_value = surv_i[r].bit_value;
        column_j = from.j_high ? column_q : column_low_q;
        col_p_d[r] = from.p_low ? column_low_q : from.p_high ? column_q :
                     col_p_q[surv_i[r].parent[PATH_W-1:0]];
        syn_d[r] = syn_q[surv_i[r].parent] ^ ((from.hard_j ^ bit_value) ? column_j : '0);
        if (spc_last_q && (from.xp ^ bit_value)) syn_d[r] = syn_d[r] ^ col_p_d[r];
      end
    end else if (surv_valid_i) begin
      for (int r = 0; r < LMAX; r++) begin
        syn_d[r] = syn_q[surv_i[r].parent] ^ (surv_i[r].bit_value ? column_q : '0);
      end
    end else if (known_take) begin
      for (int r = 0; r < LMAX; r++) begin
        syn_d[r] = syn_q[r] ^ (evt_i.known_value ? ahead_q[0][entry_q].column : '0);
      end
    end
  end

  // slot gates
  localparam int unsigned SynBits = 2 * CRC_W;

  logic [LMAX-1:0] slot_live;
  logic [LMAX-1:0] syn_we;
  logic [LMAX-1:0] col_p_we;
  logic [LMAX-1:0] syn_gate_en;
  logic [LMAX-1:0] syn_clk;

  for (genvar r = 0; r < LMAX; r++) begin : g_syn
    logic [CRC_W-1:0] syn_slot_q;
    logic [CRC_W-1:0] col_p_slot_q;

    assign slot_live[r]   = (LIST_W'(r) < list_q);
    assign syn_we[r]      = start_i || (slot_live[r] && (surv_valid_i || known_take));
    assign col_p_we[r]    = slot_live[r] && surv_valid_i && spc_q;
    assign syn_gate_en[r] = syn_we[r] || col_p_we[r];

    gw_clk_gate #(
        .BITS(SynBits)
    ) u_syn_gate (
        .clk_i  (clk_i),
        .en_i   (syn_gate_en[r]),
        .force_i(clk_on_i),
        .clk_o  (syn_clk[r])
    );

    always_ff @(posedge syn_clk[r] or negedge rst_ni) begin
      if (!rst_ni) begin
        syn_slot_q <= '0;
      end else if (syn_we[r]) begin
        syn_slot_q <= syn_d[r];
      end
    end

    always_ff @(posedge syn_clk[r]) begin
      if (col_p_we[r]) begin
        col_p_slot_q <= col_p_d[r];
      end
    end

    assign syn_q[r]   = syn_slot_q;
    assign col_p_q[r] = col_p_slot_q;
  end

  // --------------------------------------------------------------------------
  // Selection pipeline
  // --------------------------------------------------------------------------

  // stage 1: CRC and RNTI match per slot
  logic [    LMAX-1:0][NUM_RNTI-1:0] match;
  logic [    LMAX-1:0][NUM_RNTI-1:0] s1_match_q;
  logic [    LMAX-1:0][    PM_W-1:0] s1_pm_q;
  logic [    LMAX-1:0]               s1_inf_q;
  logic [PM_ABS_W-1:0]               s1_offset_q;

  always_comb begin
    for (int r = 0; r < LMAX; r++) begin
      logic [CRC_MAX_W-1:0] residual;
      residual = CRC_MAX_W'(syn_q[r] ^ params.crc_expected[CRC_W-1:0]);
      match[r] = '0;
      if (params.job_type == JOB_DEC_DCI) begin
        for (int k = 0; k < NUM_RNTI; k++) begin
          match[r][k] = !inf_i[r] && (3'(k) < rnti_count_q) && (residual[CRC_MAX_W-1:RNTI_W] == '0) &&
                        (residual[RNTI_W-1:0] == rnti_q[k]);
        end
      end else begin
        match[r][0] = !inf_i[r] && (syn_q[r] == '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_done_i) begin
      s1_match_q  <= match;
      s1_pm_q     <= pm_i;
      s1_inf_q    <= inf_i;
      s1_offset_q <= offset_i;
    end
  end

  // stage 2: lowest-metric passing slot, or lowest-metric slot when none passes
  logic              s2_found_q;
  logic [SLOT_W-1:0] s2_chosen_q;
  logic [       1:0] s2_rnti_q;
  logic              found;
  logic [SLOT_W-1:0] chosen;
  logic [       1:0] rnti_idx;

  // a tree of pairs keeps the left entry on a tie, so ties go to the lower slot
  always_comb begin
    logic [LMAX-1:0]             passing;
    logic [LMAX-1:0]             eligible;
    logic [LMAX-1:0][  PM_W-1:0] value;
    logic [LMAX-1:0][SLOT_W-1:0] index;
    for (int r = 0; r < LMAX; r++) begin
      passing[r] = (s1_match_q[r] != '0);
    end
    found = (passing != '0);
    for (int r = 0; r < LMAX; r++) begin
      eligible[r] = found ? passing[r] : !s1_inf_q[r];
      value[r]    = s1_pm_q[r];
      index[r]    = SLOT_W'(r);
    end
    for (int width = LMAX / 2; width >= 1; width /= 2) begin
      for (int r = 0; r < width; r++) begin
        if (!eligible[2*r] || (eligible[2*r+1] && (value[2*r+1] < value[2*r]))) begin
          value[r]    = value[2*r+1];
          index[r]    = index[2*r+1];
          eligible[r] = eligible[2*r+1];
        end else begin
          value[r]    = value[2*r];
          index[r]    = index[2*r];
          eligible[r] = eligible[2*r];
        end
      end
    end
    chosen   = index[0];
    rnti_idx = '0;
    for (int k = NUM_RNTI - 1; k >= 0; k--) begin
      if (s1_match_q[chosen][k]) begin
        rnti_idx = 2'(k);
      end
    end
  end

  // stage 3: chosen metric and best other finite slot
  logic [PM_W-1:0] s3_metric_q;
  logic [PM_W-1:0] s3_other_q;
  logic            s3_has_other_q;
  logic [PM_W-1:0] other;
  logic            has_other;

  // minimum over a tree of pairs, an empty entry loses every compare
  always_comb begin
    logic [LMAX-1:0]           live;
    logic [LMAX-1:0][PM_W-1:0] value;
    for (int r = 0; r < LMAX; r++) begin
      live[r]  = !s1_inf_q[r] && (SLOT_W'(r) != s2_chosen_q);
      value[r] = s1_pm_q[r];
    end
    for (int width = LMAX / 2; width >= 1; width /= 2) begin
      for (int r = 0; r < width; r++) begin
        if (!live[2*r] || (live[2*r+1] && (value[2*r+1] < value[2*r]))) begin
          value[r] = value[2*r+1];
          live[r]  = live[2*r+1];
        end else begin
          value[r] = value[2*r];
          live[r]  = live[2*r];
        end
      end
    end
    other     = value[0];
    has_other = live[0];
  end

  // stage 4: absolute metric and gap
  sel_ctx_t              ctx_q;
  logic     [PM_ABS_W:0] abs_sum;
  logic     [ GAP_W-1:0] gap;

  assign abs_sum = {1'b0, s1_offset_q} + (PM_ABS_W + 1)'(s3_metric_q);
  assign gap     = s3_has_other_q ? (GAP_W'(s3_other_q) - GAP_W'(s3_metric_q)) : GAP_NONE;

  logic [SelDelay-2:0] sel_pipe_q;
  logic                done_q;
  logic                retry_q;
  logic                sel_end;

  // The last stage splits into done and retry one cycle ahead, so done_o
  // stays a flop output with the same timing as for a fixed list size.
  assign sel_end = sel_pipe_q[SelDelay-2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_pipe_q <= '0;
      done_q     <= 1'b0;
      retry_q    <= 1'b0;
    end else begin
      sel_pipe_q <= (SelDelay - 1)'({sel_pipe_q, walk_done_i});
      done_q     <= sel_end && (s2_found_q || last_attempt_i);
      retry_q    <= sel_end && !s2_found_q && !last_attempt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_pipe_q[0]) begin
      s2_found_q  <= found;
      s2_chosen_q <= chosen;
      s2_rnti_q   <= rnti_idx;
    end
    if (sel_pipe_q[1]) begin
      s3_metric_q    <= s1_pm_q[s2_chosen_q];
      s3_other_q     <= other;
      s3_has_other_q <= has_other;
    end
    if (sel_pipe_q[2]) begin
      ctx_q.slot       <= job_slot_q;
      ctx_q.status     <= s2_found_q ? ST_OK : ST_CRC_FAIL;
      ctx_q.rnti_idx   <= s2_rnti_q;
      ctx_q.metric     <= abs_sum[PM_ABS_W] ? {PM_ABS_W{1'b1}} : abs_sum[PM_ABS_W-1:0];
      ctx_q.gap        <= gap;
      ctx_q.a_seg      <= params.params.a_seg;
      ctx_q.list_used  <= list_q;
      ctx_q.chosen     <= s2_chosen_q;
      ctx_q.rows       <= rows_i;
      ctx_q.decided    <= decided_q;
      ctx_q.mismatches <= mismatches_i[s2_chosen_q];
    end
  end

  // attempt outcome
  assign done_o  = done_q;
  assign retry_o = retry_q;
  assign pass_o  = (done_q || retry_q) && s2_found_q;

  // --------------------------------------------------------------------------
  // Traceback and result
  // --------------------------------------------------------------------------

  gw_select_trace #(
      .LMAX    (LMAX),
      .NMAX_DEC(NMAX_DEC)
  ) u_trace (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctx_push_i     (done_o),
      .ctx_i          (ctx_q),
      .info_re_o      (trace_re),
      .info_slot_o    (trace_slot),
      .info_addr_o    (trace_addr),
      .info_i         (info_rdata[trace_slot]),
      .tb_bank_o      (tb_bank_o),
      .tb_row_re_o    (tb_row_re_o),
      .tb_row_addr_o  (tb_row_addr_o),
      .tb_row_i       (tb_row_i),
      .tb_uword_re_o  (tb_uword_re_o),
      .tb_uword_addr_o(tb_uword_addr_o),
      .tb_uword_i     (tb_uword_i),
      .res_valid_o    (res_valid_o),
      .res_ready_i    (res_ready_i),
      .res_o          (res_o),
      .pay_valid_o    (pay_valid_o),
      .pay_ready_i    (pay_ready_i),
      .pay_data_o     (pay_data_o),
      .pay_last_o     (pay_last_o),
      .slot_free_o    (slot_free_o),
      .slot_free_idx_o(slot_free_idx_o)
  );

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Attempt tags
  // --------------------------------------------------------------------------

  // Each slot bank records the attempt of its last write on its own gated
  // clock, so a write lost to a gate leaves an old tag for the next read.
  // Attempt 0 is the time from reset to the first start, which no read uses.
  int unsigned     attempt_q;
  int unsigned     attempt_next;
  int unsigned     syn_tag     [LMAX];
  int unsigned     col_p_tag   [LMAX];
  logic [LMAX-1:0] syn_stale;
  logic [LMAX-1:0] col_p_stale;

  assign attempt_next = start_i ? attempt_q + 1 : attempt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attempt_q <= 0;
    end else begin
      attempt_q <= attempt_next;
    end
  end

  for (genvar r = 0; r < LMAX; r++) begin : g_tag
    int unsigned syn_tag_q;
    int unsigned col_p_tag_q;

    always_ff @(posedge syn_clk[r] or negedge rst_ni) begin
      if (!rst_ni) begin
        syn_tag_q   <= 0;
        col_p_tag_q <= 0;
      end else begin
        if (syn_we[r]) syn_tag_q <= attempt_next;
        if (col_p_we[r]) col_p_tag_q <= attempt_next;
      end
    end

    assign syn_tag[r]   = syn_tag_q;
    assign col_p_tag[r] = col_p_tag_q;
  end

  // The column of p is checked where it enters a syndrome, because a slot
  // carries it from fork to fork before it is needed.
  always_comb begin
    for (int r = 0; r < LMAX; r++) begin
      logic      [PATH_W-1:0] parent;
      spc_fork_t              from;
      parent         = surv_i[r].parent[PATH_W-1:0];
      from           = spc_fork_i[parent];
      syn_stale[r]   = 1'b0;
      col_p_stale[r] = 1'b0;
      if (slot_live[r]) begin
        if (surv_valid_i && (syn_tag[parent] != attempt_q)) syn_stale[r] = 1'b1;
        if (known_take && (syn_tag[r] != attempt_q)) syn_stale[r] = 1'b1;
        if (walk_done_i && (syn_tag[r] != attempt_q)) syn_stale[r] = 1'b1;
        if (surv_valid_i && spc_q && spc_last_q && (from.xp ^ surv_i[r].bit_value) && !from.p_low &&
            !from.p_high && (col_p_tag[parent] != attempt_q)) begin
          col_p_stale[r] = 1'b1;
        end
      end
    end
  end

  `GW_ASSERT_NEVER(syn_tag_a, syn_stale != '0, clk_i, rst_ni)
  `GW_ASSERT_NEVER(col_p_tag_a, col_p_stale != '0, clk_i, rst_ni)

  // --------------------------------------------------------------------------
  // Known entries
  // --------------------------------------------------------------------------

  // The table memory leaves out the known flags, because the core takes a
  // known leaf from the node map. A copy kept here checks that every entry
  // is taken by its own kind of leaf, so no fork, and so no shortcut node,
  // consumes a known entry.
  logic [JOB_SLOTS-1:0][INFO_WORDS-1:0][INFO_PER_WR-1:0][1:0] known_copy_q;
  logic [          1:0]                                       known_entry;

  always_ff @(posedge clk_i) begin
    if (slot_wr_valid_i && (slot_wr_i.mem == SLOT_MEM_INFO)) begin
      for (int e = 0; e < INFO_PER_WR; e++) begin
        info_entry_t entry;
        entry = slot_wr_i.data[e*INFO_ENTRY_W+:$bits(info_entry_t)];
        known_copy_q[slot_wr_i.slot][slot_wr_i.addr[INFO_AW-1:0]][e] <= {
          entry.known, entry.known_value
        };
      end
    end
  end

  assign known_entry = known_copy_q[job_slot_q][INFO_AW'(decided_q>>2)][decided_q[1:0]];

  `GW_ASSERT_NEVER(known_entry_a, take && (known_entry[1] != evt_i.known), clk_i, rst_ni)
  `GW_ASSERT_NEVER(known_value_a, known_take && (known_entry[0] != evt_i.known_value), clk_i,
                   rst_ni)
`endif

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // every information-table entry is used exactly once per decode
  `GW_ASSERT_NEVER(decided_count_a, walk_done_i && (decided_q != DEC_BITS_W'(params.info_count)),
                   clk_i, rst_ni)
  `GW_ASSERT_NEVER(column_late_a, take && (ahead_cnt_q == '0), clk_i, rst_ni)
  `GW_ASSERT_NEVER(take_kind_a, take && (evt_i.kind != DEC_FORK) && !evt_i.known, clk_i, rst_ni)
  `GW_ASSERT_NEVER(known_crc_a, known_take && (!evt_i.crc || (evt_i.kind != DEC_PC)), clk_i, rst_ni)
  `GW_ASSERT_NEVER(start_busy_a, start_i && busy_q, clk_i, rst_ni)
  `GW_ASSERT_NEVER(walk_done_idle_a, walk_done_i && !decoding_q, clk_i, rst_ni)
  `GW_ASSERT_NEVER(evt_idle_a, evt_valid_i && !decoding_q, clk_i, rst_ni)
  `GW_ASSERT_NEVER(write_busy_slot_a, slot_wr_valid_i && busy_q && (slot_wr_i.slot == job_slot_q),
                   clk_i, rst_ni)
  // every write of a gated bank has its clock
  `GW_ASSERT_NEVER(syn_gate_a, |(syn_we & ~syn_gate_en), clk_i, rst_ni)
  `GW_ASSERT_NEVER(col_p_gate_a, |(col_p_we & ~syn_gate_en), clk_i, rst_ni)

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      syn_gate_f : assert (!(|(syn_we & ~syn_gate_en)));
      col_p_gate_f : assert (!(|(col_p_we & ~syn_gate_en)));
    end
  end
`endif

  `GW_ASSERT_KNOWN(done_known_a, done_o, clk_i, rst_ni)
  `GW_ASSERT_KNOWN(res_valid_known_a, res_valid_o, clk_i, rst_ni)
  `GW_ASSERT_KNOWN(pay_valid_known_a, pay_valid_o, clk_i, rst_ni)
  `GW_COVER(crc_fail_c, sel_pipe_q[2] && !s2_found_q, clk_i, rst_ni)
  `GW_COVER(two_pending_c, done_o && res_valid_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // The column registers of a fork hold until the next event, so its
  // survivor map must come COST_FORK - 1 cycles after it, with no event and
  // no end of walk in between.
  logic [COST_FORK-2:0] fork_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fork_age_q <= '0;
    end else begin
      fork_age_q <= (COST_FORK - 1)'({fork_age_q, evt_valid_i && (evt_i.kind == DEC_FORK)});
    end
  end

  `GW_ASSERT(surv_after_fork_a, surv_valid_i == fork_age_q[COST_FORK-2], clk_i, rst_ni)
  `GW_ASSERT_NEVER(evt_in_fork_a, evt_valid_i && (fork_age_q != '0), clk_i, rst_ni)
  `GW_ASSERT_NEVER(walk_done_in_fork_a, walk_done_i && (fork_age_q != '0), clk_i, rst_ni)
`endif

endmodule
