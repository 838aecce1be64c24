// ============================================================================
// gw_path.sv : path metrics, survivor map and path memory
// ============================================================================

module gw_path
  import gw_pkg::*;
  import gw_path_pkg::*;
#(
    parameter int unsigned LMAX     = gw_cfg_pkg::LMAX,
    parameter int unsigned NMAX_DEC = gw_cfg_pkg::NMAX_DEC
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_on_i,

    // job start
    input logic      start_i,
    input core_job_t job_i,

    // walker events
    input  logic                          evt_valid_i,
    input  dec_evt_t                      evt_i,
    input  logic     [LMAX-1:0][PM_W-1:0] pen0_i,
    input  logic     [LMAX-1:0][PM_W-1:0] pen1_i,
    input  logic     [LMAX-1:0]           mismatch_i,
    output logic     [LMAX-1:0]           pc_bit_o,

    // code bits of an SPC node at its last survivor map
    input logic [LMAX-1:0][NODE_LEAVES-1:0] spc_x_i,

    // survivor map
    output logic             surv_valid_o,
    output surv_t [LMAX-1:0] surv_o,

    // list state for selection
    output logic [    LMAX-1:0][       PM_W-1:0] pm_o,
    output logic [    LMAX-1:0]                  inf_o,
    output logic [    LMAX-1:0][KNOWN_CNT_W-1:0] mismatches_o,
    output logic [PM_ABS_W-1:0]                  offset_o,
    output logic [    ROW_AW:0]                  rows_o,

    // traceback read port
    input  logic                       tb_bank_i,
    input  logic                       tb_row_re_i,
    input  logic        [  ROW_AW-1:0] tb_row_addr_i,
    output path_row_t                  tb_row_o,
    input  logic                       tb_uword_re_i,
    input  logic        [UWORD_AW-1:0] tb_uword_addr_i,
    output path_uword_t                tb_uword_o
);

  `include "gw_assert.svh"

  localparam int unsigned NumCand = 2 * LMAX;
  localparam int unsigned CandW = $clog2(NumCand);
  localparam int unsigned ForkStages = COST_FORK - 1;

  if ((LMAX != gw_cfg_pkg::LMAX) || (NMAX_DEC != gw_cfg_pkg::NMAX_DEC)) begin : g_param_check
    $error("gw_path: parameters must match gw_cfg_pkg");
  end

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function automatic logic [PM_W-1:0] pm_add(input logic [PM_W-1:0] a, input logic [PM_W-1:0] b);
    logic [PM_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[PM_W] ? PM_W'(PM_MAX) : sum[PM_W-1:0];
  endfunction

  // rotation count modulo 5 by folding the powers of two
  function automatic logic [2:0] mod5(input logic [6:0] value);
    logic [4:0] fold;
    fold = 5'(value[0]) + 5'(value[4])
         + (5'(value[1]) << 1) + (5'(value[5]) << 1)
         + (5'(value[2]) << 2) + (5'(value[6]) << 2)
         + 5'(value[3]) * 5'd3;
    if (fold >= 5'd15) begin
      fold = fold - 5'd15;
    end else if (fold >= 5'd10) begin
      fold = fold - 5'd10;
    end else if (fold >= 5'd5) begin
      fold = fold - 5'd5;
    end
    return fold[2:0];
  endfunction

  // y_i takes y_(i+k mod 5)
  function automatic logic [PC_W-1:0] pc_rotate(input logic [PC_W-1:0] value,
                                                input logic [2:0] count);
    case (count)
      3'd1:    return {value[0], value[4:1]};
      3'd2:    return {value[1:0], value[4:2]};
      3'd3:    return {value[2:0], value[4:3]};
      3'd4:    return {value[3:0], value[4]};
      default: return value;
    endcase
  endfunction

  // row j of G_64: u_i depends on x_j for every i whose bits lie inside j
  function automatic logic [NODE_LEAVES-1:0] g_row(input logic [NODE_IDX_W-1:0] idx);
    logic [NODE_LEAVES-1:0] row;
    for (int i = 0; i < NODE_LEAVES; i++) begin
      row[i] = ((NODE_IDX_W'(i) & ~idx) == '0);
    end
    return row;
  endfunction

  // u = x G_64, each position takes the XOR over the positions that contain it
  function automatic logic [NODE_LEAVES-1:0] polar(input logic [NODE_LEAVES-1:0] x);
    logic [NODE_LEAVES-1:0] value;
    value = x;
    for (int span = 1; span < NODE_LEAVES; span = span << 1) begin
      for (int i = 0; i < NODE_LEAVES; i++) begin
        if ((i & span) == 0) value[i] = value[i] ^ value[i+span];
      end
    end
    return value;
  endfunction

  function automatic logic [3:0] uwords_of(input logic [2:0] stage);
    return (stage <= 3'd3) ? 4'd1 : 4'((1 << stage) / UWORD_BITS);
  endfunction

  // --------------------------------------------------------------------------
  // Job registers
  // --------------------------------------------------------------------------

  logic [LIST_W-1:0] list_q;
  logic              bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= LIST_W'(1);
    end else if (start_i) begin
      list_q <= job_i.list_size;
    end
  end

  always_ff @(posedge clk_i) if (start_i) bank_q <= job_i.slot;

  // --------------------------------------------------------------------------
  // Candidates and sorter
  // --------------------------------------------------------------------------

  logic [    LMAX-1:0][PM_W-1:0] pm_q;
  logic [    LMAX-1:0]           inf_q;
  logic [PM_ABS_W-1:0]           offset_q;
  logic [    LMAX-1:0][PC_W-1:0] pc_q;

  logic                          fork_valid;
  logic                          step_valid;
  logic                          known_step;
  logic [ NumCand-1:0]           cand_inf;
  logic [ NumCand-1:0][PM_W-1:0] cand_pm;

  assign fork_valid = evt_valid_i && (evt_i.kind == DEC_FORK);
  assign step_valid = evt_valid_i && (evt_i.kind != DEC_FORK);
  assign known_step = step_valid && evt_i.known;

  // Slots past the list size take the largest metric, so the index order puts
  // them behind every infinite candidate of a slot in the list.
  always_comb begin
    for (int p = 0; p < LMAX; p++) begin
      cand_inf[2*p]   = inf_q[p];
      cand_inf[2*p+1] = inf_q[p];
      if (LIST_W'(p) < list_q) begin
        cand_pm[2*p]   = pm_add(pm_q[p], pen0_i[p]);
        cand_pm[2*p+1] = pm_add(pm_q[p], pen1_i[p]);
      end else begin
        cand_pm[2*p]   = PM_W'(PM_MAX);
        cand_pm[2*p+1] = PM_W'(PM_MAX);
      end
    end
  end

  logic                       sort_valid;
  logic [LMAX-1:0][CandW-1:0] sort_sel;
  logic [LMAX-1:0]            sort_inf;
  logic [LMAX-1:0][ PM_W-1:0] sort_pm;

  gw_path_sort #(
      .LMAX(LMAX)
  ) u_sort (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (fork_valid),
      .list_size_i(list_q),
      .cand_inf_i (cand_inf),
      .cand_pm_i  (cand_pm),
      .valid_o    (sort_valid),
      .sel_o      (sort_sel),
      .sel_inf_o  (sort_inf),
      .sel_pm_o   (sort_pm)
  );

  // fork event fields follow the sorter, one stage per cycle of its latency
  logic     [ForkStages-1:0]                 fork_q;
  dec_evt_t [ForkStages-1:0]                 evt_q;
  logic     [ForkStages-1:0][NODE_IDX_W-1:0] xidx_pipe_q;
  dec_evt_t                                  evt_last;
  logic     [NODE_IDX_W-1:0]                 xidx_last;
  logic     [NODE_IDX_W-1:0]                 xidx_q;
  logic     [NODE_IDX_W-1:0]                 xidx;

  assign xidx      = evt_i.node_first ? '0 : xidx_q;
  assign evt_last  = evt_q[ForkStages-1];
  assign xidx_last = xidx_pipe_q[ForkStages-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fork_q <= '0;
      xidx_q <= '0;
    end else begin
      fork_q[0] <= fork_valid;
      for (int s = 1; s < ForkStages; s++) begin
        fork_q[s] <= fork_q[s-1];
      end
      if (fork_valid) begin
        xidx_q <= xidx + NODE_IDX_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fork_valid) begin
      evt_q[0]       <= evt_i;
      xidx_pipe_q[0] <= xidx;
    end
    for (int s = 1; s < ForkStages; s++) begin
      if (fork_q[s-1]) begin
        evt_q[s]       <= evt_q[s-1];
        xidx_pipe_q[s] <= xidx_pipe_q[s-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Survivor map
  // --------------------------------------------------------------------------

  always_comb begin
    for (int r = 0; r < LMAX; r++) begin
      surv_o[r].parent    = SLOT_W'(sort_sel[r] >> 1);
      surv_o[r].bit_value = sort_sel[r][0];
    end
  end

  assign surv_valid_o = sort_valid;

  // --------------------------------------------------------------------------
  // Slot clock gates
  // --------------------------------------------------------------------------

  localparam int unsigned SlotBits = PM_W + 1 + PC_W + KNOWN_CNT_W + NODE_LEAVES + SLOT_W + 1;
  localparam int unsigned UstageBits = NODE_LEAVES;

  logic            node_end;
  logic [LMAX-1:0] slot_live;
  logic [LMAX-1:0] metric_we;
  logic [LMAX-1:0] count_we;
  logic [LMAX-1:0] node_we;
  logic [LMAX-1:0] ustage_we;
  logic [LMAX-1:0] slot_gate_en;
  logic [LMAX-1:0] ustage_gate_en;
  logic [LMAX-1:0] slot_clk;
  logic [LMAX-1:0] ustage_clk;

  assign node_end = sort_valid && evt_last.node_last;

  // The start writes every slot, so slots past the list size keep the start
  // values (infinite) until the next start.
  for (genvar p = 0; p < LMAX; p++) begin : g_gate
    assign slot_live[p]      = (LIST_W'(p) < list_q);
    assign metric_we[p]      = start_i || (slot_live[p] && (sort_valid || step_valid));
    assign count_we[p]       = start_i || (slot_live[p] && (sort_valid || known_step));
    assign node_we[p]        = slot_live[p] && sort_valid;
    assign ustage_we[p]      = slot_live[p] && node_end;
    assign slot_gate_en[p]   = metric_we[p] || count_we[p] || node_we[p];
    assign ustage_gate_en[p] = ustage_we[p];

    gw_clk_gate #(
        .BITS(SlotBits)
    ) u_slot_gate (
        .clk_i  (clk_i),
        .en_i   (slot_gate_en[p]),
        .force_i(clk_on_i),
        .clk_o  (slot_clk[p])
    );

    gw_clk_gate #(
        .BITS(UstageBits)
    ) u_ustage_gate (
        .clk_i  (clk_i),
        .en_i   (ustage_gate_en[p]),
        .force_i(clk_on_i),
        .clk_o  (ustage_clk[p])
    );
  end

  // --------------------------------------------------------------------------
  // Metrics, normalization and PC registers
  // --------------------------------------------------------------------------

  logic [    LMAX-1:0][PM_W-1:0] pm_d;
  logic [    LMAX-1:0]           inf_d;
  logic [PM_ABS_W-1:0]           offset_d;
  logic [    LMAX-1:0][PC_W-1:0] pc_d;
  logic [         2:0]           step_rotate;
  logic [         2:0]           fork_rotate;
  logic                          fork_leaf;
  logic [  PM_ABS_W:0]           offset_sum;

  assign step_rotate = mod5(evt_i.rotate);
  assign fork_leaf   = (evt_last.stage == '0) || evt_last.node_first;
  assign fork_rotate = fork_leaf ? mod5(evt_last.rotate) : 3'd0;
  assign offset_sum  = {1'b0, offset_q} + (PM_ABS_W + 1)'(sort_pm[0]);

  always_comb begin
    pm_d     = pm_q;
    inf_d    = inf_q;
    offset_d = offset_q;
    pc_d     = pc_q;

    if (start_i) begin
      pm_d     = '0;
      inf_d    = {{(LMAX - 1) {1'b1}}, 1'b0};
      offset_d = '0;
      pc_d     = '0;
    end else if (sort_valid) begin
      offset_d = offset_sum[PM_ABS_W] ? {PM_ABS_W{1'b1}} : offset_sum[PM_ABS_W-1:0];
      for (int r = 0; r < LMAX; r++) begin
        inf_d[r] = sort_inf[r];
        pm_d[r]  = sort_inf[r] ? sort_pm[r] : sort_pm[r] - sort_pm[0];
        pc_d[r]  = pc_rotate(pc_q[surv_o[r].parent], fork_rotate);
        if (evt_last.stage == '0) begin
          pc_d[r][0] = pc_d[r][0] ^ surv_o[r].bit_value;
        end
      end
    end else if (step_valid) begin
      // Infinite slots keep their metric, it still orders their candidates.
      // A known leaf brings its charge in both penalties.
      for (int p = 0; p < LMAX; p++) begin
        pc_d[p] = pc_rotate(pc_q[p], step_rotate);
        if (evt_i.known) begin
          pc_d[p][0] = pc_d[p][0] ^ evt_i.known_value;
        end
        if (inf_q[p]) begin
          pm_d[p] = pm_q[p];
        end else if ((evt_i.kind == DEC_PC) && pc_bit_o[p]) begin
          pm_d[p] = pm_add(pm_q[p], pen1_i[p]);
        end else begin
          pm_d[p] = pm_add(pm_q[p], pen0_i[p]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
    end else begin
      offset_q <= offset_d;
    end
  end

  for (genvar p = 0; p < LMAX; p++) begin : g_metric
    logic [PM_W-1:0] pm_slot_q;
    logic            inf_slot_q;
    logic [PC_W-1:0] pc_slot_q;

    always_ff @(posedge slot_clk[p] or negedge rst_ni) begin
      if (!rst_ni) begin
        pm_slot_q  <= '0;
        inf_slot_q <= (p != 0);
        pc_slot_q  <= '0;
      end else if (metric_we[p]) begin
        pm_slot_q  <= pm_d[p];
        inf_slot_q <= inf_d[p];
        pc_slot_q  <= pc_d[p];
      end
    end

    assign pm_q[p]  = pm_slot_q;
    assign inf_q[p] = inf_slot_q;
    assign pc_q[p]  = pc_slot_q;
  end

  // --------------------------------------------------------------------------
  // Known-bit mismatch counts
  // --------------------------------------------------------------------------

  // The counts have their own data enable in the slot bank and no path into
  // the metrics, so the known leaves add no logic to the metric update.
  logic [LMAX-1:0][KNOWN_CNT_W-1:0] count_q;
  logic [LMAX-1:0][KNOWN_CNT_W-1:0] count_d;

  always_comb begin
    count_d = count_q;
    if (start_i) begin
      count_d = '0;
    end else if (sort_valid) begin
      for (int r = 0; r < LMAX; r++) begin
        count_d[r] = count_q[surv_o[r].parent];
      end
    end else if (known_step) begin
      for (int p = 0; p < LMAX; p++) begin
        count_d[p] = count_q[p] + KNOWN_CNT_W'(mismatch_i[p]);
      end
    end
  end

  for (genvar p = 0; p < LMAX; p++) begin : g_count
    logic [KNOWN_CNT_W-1:0] count_slot_q;

    always_ff @(posedge slot_clk[p] or negedge rst_ni) begin
      if (!rst_ni) begin
        count_slot_q <= '0;
      end else if (count_we[p]) begin
        count_slot_q <= count_d[p];
      end
    end

    assign count_q[p] = count_slot_q;
  end

  assign mismatches_o = count_q;

  // u value of a PC leaf issued now, after its one rotation
  always_comb begin
    for (int p = 0; p < LMAX; p++) begin
      pc_bit_o[p] = pc_q[p][1];
    end
  end

  assign pm_o     = pm_q;
  assign inf_o    = inf_q;
  assign offset_o = offset_q;

  // --------------------------------------------------------------------------
  // Decision node state
  // --------------------------------------------------------------------------

  logic [       LMAX-1:0][NODE_LEAVES-1:0] u_q;
  logic [       LMAX-1:0][NODE_LEAVES-1:0] u_d;
  logic [       LMAX-1:0][     SLOT_W-1:0] entry_q;
  logic [       LMAX-1:0][     SLOT_W-1:0] entry_d;
  logic [       LMAX-1:0]                  ubit_q;
  logic [       LMAX-1:0][NODE_LEAVES-1:0] ustage_q;
  logic [NODE_LEAVES-1:0]                  xmask;

  assign xmask = g_row(xidx_last);

  always_comb begin
    for (int r = 0; r < LMAX; r++) begin
      u_d[r] = evt_last.node_first ? '0 : u_q[surv_o[r].parent];
      if (surv_o[r].bit_value) begin
        u_d[r] = u_d[r] ^ xmask;
      end
      entry_d[r] = evt_last.node_first ? surv_o[r].parent : entry_q[surv_o[r].parent];
    end
  end

  for (genvar r = 0; r < LMAX; r++) begin : g_node
    logic [NODE_LEAVES-1:0] u_slot_q;
    logic [     SLOT_W-1:0] entry_slot_q;
    logic                   ubit_slot_q;
    logic [NODE_LEAVES-1:0] ustage_slot_q;

    always_ff @(posedge slot_clk[r]) begin
      if (node_we[r]) begin
        u_slot_q     <= u_d[r];
        entry_slot_q <= entry_d[r];
        ubit_slot_q  <= surv_o[r].bit_value;
      end
    end

    // An SPC node keeps its code bits here and is transformed on the way out.
    always_ff @(posedge ustage_clk[r]) begin
      if (ustage_we[r]) begin
        ustage_slot_q <= evt_last.spc ? spc_x_i[r] : u_d[r];
      end
    end

    assign u_q[r]      = u_slot_q;
    assign entry_q[r]  = entry_slot_q;
    assign ubit_q[r]   = ubit_slot_q;
    assign ustage_q[r] = ustage_slot_q;
  end

  // --------------------------------------------------------------------------
  // Path memory writer
  // --------------------------------------------------------------------------

  logic                                      row_wr_q;
  logic                                      row_known_q;
  logic                                      row_value_q;
  logic                                      row_rate1_q;
  logic                                      row_spc_q;
  logic        [       2:0]                  row_stage_q;
  logic        [  ROW_AW:0]                  row_cnt_q;
  logic        [UWORD_AW:0]                  uaddr_q;
  logic        [       3:0]                  ud_left_q;
  logic        [       2:0]                  ud_word_q;
  logic                                      node_rate1;
  logic                                      uword_wr;
  path_row_t                                 row_wdata;
  path_uword_t                               uword_wdata;

  assign node_rate1 = (evt_last.stage != '0) && !(evt_last.node_first && evt_last.node_last);
  assign uword_wr   = (ud_left_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_wr_q    <= 1'b0;
      row_known_q <= 1'b0;
      row_cnt_q   <= '0;
      uaddr_q     <= '0;
      ud_left_q   <= '0;
      ud_word_q   <= '0;
    end else begin
      row_wr_q    <= node_end || known_step;
      row_known_q <= known_step;
      if (start_i) begin
        row_cnt_q <= '0;
      end else if (row_wr_q) begin
        row_cnt_q <= row_cnt_q + 1'b1;
      end
      if (start_i) begin
        uaddr_q <= '0;
      end else if (uword_wr) begin
        uaddr_q <= uaddr_q + 1'b1;
      end
      if (node_end && node_rate1) begin
        ud_left_q <= uwords_of(evt_last.stage);
        ud_word_q <= '0;
      end else if (uword_wr) begin
        ud_left_q <= ud_left_q - 4'd1;
        ud_word_q <= ud_word_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_end) begin
      row_rate1_q <= node_rate1;
      row_spc_q   <= evt_last.spc;
      row_stage_q <= evt_last.stage;
    end else if (known_step) begin
      row_rate1_q <= 1'b0;
      row_spc_q   <= 1'b0;
      row_stage_q <= '0;
      row_value_q <= evt_i.known_value;
    end
  end

  // a known leaf keeps every slot on its own path with the known bit
  logic [LMAX-1:0][SLOT_W-1:0] own_slot;

  for (genvar r = 0; r < LMAX; r++) begin : g_own
    assign own_slot[r] = SLOT_W'(r);
  end

  always_comb begin
    row_wdata.rate1  = row_rate1_q;
    row_wdata.spc    = row_spc_q;
    row_wdata.stage  = row_stage_q;
    row_wdata.ubase  = uaddr_q[UWORD_AW-1:0];
    row_wdata.parent = row_known_q ? own_slot : entry_q;
    row_wdata.ubit   = row_known_q ? {LMAX{row_value_q}} : ubit_q;
  end

  // One transform per slot, outside a loop, keeps elaboration unrolling small.
  for (genvar r = 0; r < LMAX; r++) begin : g_uword
    logic [NODE_LEAVES-1:0] ubits;

    assign ubits          = row_spc_q ? polar(ustage_q[r]) : ustage_q[r];
    assign uword_wdata[r] = ubits[ud_word_q*UWORD_BITS+:UWORD_BITS];
  end

  assign rows_o = row_cnt_q;

  // --------------------------------------------------------------------------
  // Path memory banks, one per job slot
  // --------------------------------------------------------------------------

  // The bank register has no reset because every write follows the start
  // that sets it.

  logic                        row_rd_bank_q;
  logic                        uword_rd_bank_q;
  path_row_t   [JOB_SLOTS-1:0] row_rdata;
  path_uword_t [JOB_SLOTS-1:0] uword_rdata;

  for (genvar b = 0; b < JOB_SLOTS; b++) begin : g_bank
    logic row_we;
    logic row_re;
    logic uw_we;
    logic uw_re;

    assign row_we = row_wr_q && (bank_q == 1'(b));
    assign row_re = tb_row_re_i && (tb_bank_i == 1'(b));
    assign uw_we  = uword_wr && (bank_q == 1'(b));
    assign uw_re  = tb_uword_re_i && (tb_bank_i == 1'(b));

    gw_ram_1p #(
        .DEPTH(ROWS),
        .WIDTH($bits(path_row_t))
    ) u_rows (
        .clk_i  (clk_i),
        .req_i  (row_we || row_re),
        .we_i   (row_we),
        .group_en_i(1'b1),
        .addr_i (row_we ? row_cnt_q[ROW_AW-1:0] : tb_row_addr_i),
        .wdata_i(row_wdata),
        .rdata_o(row_rdata[b])
    );

    gw_ram_1p #(
        .DEPTH(UWORDS),
        .WIDTH($bits(path_uword_t))
    ) u_uwords (
        .clk_i  (clk_i),
        .req_i  (uw_we || uw_re),
        .we_i   (uw_we),
        .group_en_i(1'b1),
        .addr_i (uw_we ? uaddr_q[UWORD_AW-1:0] : tb_uword_addr_i),
        .wdata_i(uword_wdata),
        .rdata_o(uword_rdata[b])
    );

    `GW_ASSERT_NEVER(row_port_clash_a, row_we && row_re, clk_i, rst_ni)
    `GW_ASSERT_NEVER(uword_port_clash_a, uw_we && uw_re, clk_i, rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_rd_bank_q   <= 1'b0;
      uword_rd_bank_q <= 1'b0;
    end else begin
      if (tb_row_re_i) row_rd_bank_q <= tb_bank_i;
      if (tb_uword_re_i) uword_rd_bank_q <= tb_bank_i;
    end
  end

  assign tb_row_o   = row_rdata[row_rd_bank_q];
  assign tb_uword_o = uword_rdata[uword_rd_bank_q];

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Attempt tags
  // --------------------------------------------------------------------------

  // Each slot bank records the attempt of its last write on its own gated
  // clock, so a write lost to a gate leaves an old tag for the next read.
  // Attempt 0 is the time from reset to the first start, which no read uses.
  int unsigned     attempt_q;
  int unsigned     attempt_next;
  int unsigned     metric_tag  [LMAX];
  int unsigned     count_tag   [LMAX];
  int unsigned     node_tag    [LMAX];
  int unsigned     ustage_tag  [LMAX];
  logic [LMAX-1:0] metric_stale;
  logic [LMAX-1:0] count_stale;
  logic [LMAX-1:0] node_stale;
  logic [LMAX-1:0] ustage_stale;

  assign attempt_next = start_i ? attempt_q + 1 : attempt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attempt_q <= 0;
    end else begin
      attempt_q <= attempt_next;
    end
  end

  for (genvar p = 0; p < LMAX; p++) begin : g_tag
    int unsigned metric_tag_q;
    int unsigned count_tag_q;
    int unsigned node_tag_q;
    int unsigned ustage_tag_q;

    always_ff @(posedge slot_clk[p] or negedge rst_ni) begin
      if (!rst_ni) begin
        metric_tag_q <= 0;
        count_tag_q  <= 0;
        node_tag_q   <= 0;
      end else begin
        if (metric_we[p]) metric_tag_q <= attempt_next;
        if (count_we[p]) count_tag_q <= attempt_next;
        if (node_we[p]) node_tag_q <= attempt_next;
      end
    end

    always_ff @(posedge ustage_clk[p] or negedge rst_ni) begin
      if (!rst_ni) begin
        ustage_tag_q <= 0;
      end else if (ustage_we[p]) begin
        ustage_tag_q <= attempt_next;
      end
    end

    assign metric_tag[p] = metric_tag_q;
    assign count_tag[p]  = count_tag_q;
    assign node_tag[p]   = node_tag_q;
    assign ustage_tag[p] = ustage_tag_q;
  end

  // reads by live slots, a parent of a live slot is live
  always_comb begin
    for (int r = 0; r < LMAX; r++) begin
      logic [PATH_W-1:0] parent;
      parent          = surv_o[r].parent[PATH_W-1:0];
      metric_stale[r] = 1'b0;
      count_stale[r]  = 1'b0;
      node_stale[r]   = 1'b0;
      ustage_stale[r] = 1'b0;
      if (slot_live[r]) begin
        if ((fork_valid || step_valid) && (metric_tag[r] != attempt_q)) metric_stale[r] = 1'b1;
        if (sort_valid && (metric_tag[parent] != attempt_q)) metric_stale[r] = 1'b1;
        if (known_step && (count_tag[r] != attempt_q)) count_stale[r] = 1'b1;
        if (sort_valid && (count_tag[parent] != attempt_q)) count_stale[r] = 1'b1;
        if (sort_valid && !evt_last.node_first && (node_tag[parent] != attempt_q)) begin
          node_stale[r] = 1'b1;
        end
        if (row_wr_q && !row_known_q && (node_tag[r] != attempt_q)) node_stale[r] = 1'b1;
        if (uword_wr && (ustage_tag[r] != attempt_q)) ustage_stale[r] = 1'b1;
      end
    end
  end

  `GW_ASSERT_NEVER(metric_tag_a, metric_stale != '0, clk_i, rst_ni)
  `GW_ASSERT_NEVER(count_tag_a, count_stale != '0, clk_i, rst_ni)
  `GW_ASSERT_NEVER(node_tag_a, node_stale != '0, clk_i, rst_ni)
  `GW_ASSERT_NEVER(ustage_tag_a, ustage_stale != '0, clk_i, rst_ni)
`endif

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // the walker leaves COST_FORK - 1 idle cycles after every fork
  `GW_ASSERT_NEVER(evt_in_fork_a, evt_valid_i && (fork_q != '0), clk_i, rst_ni)
  `GW_ASSERT_NEVER(start_in_job_a, start_i && ((fork_q != '0) || row_wr_q || uword_wr), clk_i,
                   rst_ni)
  `GW_ASSERT(surv_latency_a, fork_valid |-> ##ForkStages sort_valid, clk_i, rst_ni)
  `GW_ASSERT_NEVER(evt_at_start_a, start_i && evt_valid_i, clk_i, rst_ni)

  // a known leaf is a PC-style step with its charge in both penalties
  `GW_ASSERT_NEVER(known_kind_a, evt_valid_i && evt_i.known && (evt_i.kind != DEC_PC), clk_i,
                   rst_ni)
  for (genvar p = 0; p < LMAX; p++) begin : g_known_pen
    `GW_ASSERT_NEVER(known_pen_a, known_step && slot_live[p] && (pen0_i[p] != pen1_i[p]), clk_i,
                     rst_ni)
    `GW_ASSERT_NEVER(count_range_a, count_q[p] > KNOWN_CNT_W'(KNOWN_W), clk_i, rst_ni)
  end

  // slot invariants
  `GW_ASSERT(norm_zero_a, sort_valid |=> (pm_q[0] == '0), clk_i, rst_ni)
  `GW_ASSERT(best_finite_a, !inf_q[0], clk_i, rst_ni)
  for (genvar r = 0; r + 1 < LMAX; r++) begin : g_inf_top
    `GW_ASSERT(inf_top_a, inf_q[r] |-> inf_q[r+1], clk_i, rst_ni)
  end
  for (genvar r = 0; r < LMAX; r++) begin : g_inf_list
    `GW_ASSERT(inf_beyond_list_a, (LIST_W'(r) >= list_q) |-> inf_q[r], clk_i, rst_ni)
  end

  // path memory fits and rows are written once
  `GW_ASSERT_NEVER(row_overflow_a, row_wr_q && (row_cnt_q >= (ROW_AW + 1)'(ROWS)), clk_i, rst_ni)
  `GW_ASSERT_NEVER(uword_overflow_a, uword_wr && (uaddr_q >= (UWORD_AW + 1)'(UWORDS)), clk_i,
                   rst_ni)
  `GW_ASSERT_NEVER(row_clash_a, node_end && known_step, clk_i, rst_ni)
  `GW_ASSERT_NEVER(uword_drain_clash_a, node_end && node_rate1 && (ud_left_q > 4'd1), clk_i, rst_ni)
  `GW_ASSERT_NEVER(spc_single_a, fork_valid && evt_i.spc && evt_i.node_first && evt_i.node_last,
                   clk_i, rst_ni)

  // every SPC code word has even weight, so u_0 of the node is zero
  for (genvar r = 0; r < LMAX; r++) begin : g_spc_even
    `GW_ASSERT_NEVER(spc_even_a, node_end && evt_last.spc && !inf_d[r] && ^spc_x_i[r], clk_i,
                     rst_ni)
  end

  // every write of a gated bank has its clock
  `GW_ASSERT_NEVER(metric_gate_a, |(metric_we & ~slot_gate_en), clk_i, rst_ni)
  `GW_ASSERT_NEVER(count_gate_a, |(count_we & ~slot_gate_en), clk_i, rst_ni)
  `GW_ASSERT_NEVER(node_gate_a, |(node_we & ~slot_gate_en), clk_i, rst_ni)
  `GW_ASSERT_NEVER(ustage_gate_a, |(ustage_we & ~ustage_gate_en), clk_i, rst_ni)

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      metric_gate_f : assert (!(|(metric_we & ~slot_gate_en)));
      count_gate_f : assert (!(|(count_we & ~slot_gate_en)));
      node_gate_f : assert (!(|(node_we & ~slot_gate_en)));
      ustage_gate_f : assert (!(|(ustage_we & ~ustage_gate_en)));
    end
  end
`endif

  `GW_ASSERT_KNOWN(surv_valid_known_a, surv_valid_o, clk_i, rst_ni)
  `GW_ASSERT_KNOWN(surv_known_a, surv_valid_o ? surv_o : '0, clk_i, rst_ni)
  `GW_ASSERT_KNOWN(pc_bit_known_a, pc_bit_o, clk_i, rst_ni)

endmodule
