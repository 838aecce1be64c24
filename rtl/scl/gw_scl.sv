// ============================================================================
// gw_scl.sv : SCL datapath of one decoder core
// ============================================================================

module gw_scl
  import gw_pkg::*;
  import gw_scl_pkg::*;
#(
    parameter int unsigned LANES    = gw_cfg_pkg::LANES,
    parameter int unsigned LMAX     = gw_cfg_pkg::LMAX,
    parameter int unsigned NMAX_DEC = gw_cfg_pkg::NMAX_DEC
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_on_i,

    input logic     slot_wr_valid_i,
    input slot_wr_t slot_wr_i,
    input logic     llr_wr_valid_i,
    input llr_wr_t  llr_wr_i,

    input logic      start_i,
    input core_job_t job_i,

    output logic                            evt_valid_o,
    output dec_evt_t                        evt_o,
    output logic      [LMAX-1:0][ PM_W-1:0] pen0_o,
    output logic      [LMAX-1:0][ PM_W-1:0] pen1_o,
    output logic      [LMAX-1:0]            mismatch_o,
    input  logic      [LMAX-1:0]            pc_bit_i,
    input  logic                            surv_valid_i,
    input  surv_t     [LMAX-1:0]            surv_i,
    output logic      [LMAX-1:0][LANES-1:0] spc_x_o,
    output spc_fork_t [LMAX-1:0]            spc_fork_o,

    output logic walk_done_o,
    output logic busy_o
);

  `include "gw_assert.svh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES_LOG2 = $clog2(LANES);
  localparam int unsigned NLOG_MAX = $clog2(NMAX_DEC);
  localparam int unsigned PAGE_W = (LMAX > 1) ? $clog2(LMAX) : 1;
  localparam int unsigned REG_TOP = (LANES_LOG2 < NLOG_MAX - 1) ? LANES_LOG2 : NLOG_MAX - 1;
  localparam int unsigned NUM_REG = REG_TOP + 1;

  // a Rate-1 node of a whole lane vector is the longest operation
  localparam int unsigned CNT_MAX = COST_FORK * LANES + COST_RATE1_TAIL;
  localparam int unsigned CNT_W = (CNT_MAX < 256) ? 8 : $clog2(CNT_MAX + 1);

  // fork phases: event, staging of the next fork, survivor map
  localparam int unsigned PHASE_W = $clog2(COST_FORK);
  localparam logic [PHASE_W-1:0] PHASE_EVENT = '0;
  localparam logic [PHASE_W-1:0] PHASE_PREP = PHASE_W'(COST_FORK - 2);
  localparam logic [PHASE_W-1:0] PHASE_SURV = PHASE_W'(COST_FORK - 1);

  typedef logic [LMAX-1:0][LANES-1:0][LLR_W-1:0] bank_t;

  // ---------------------------------------------------------------------------
  // Slots of the running attempt
  // ---------------------------------------------------------------------------

  logic [LMAX-1:0] slot_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_en_q <= '0;
    end else if (start_i) begin
      for (int unsigned slot = 0; slot < LMAX; slot++) begin
        slot_en_q[slot] <= (LIST_W'(slot) < job_i.list_size);
      end
    end
  end

`ifndef SYNTHESIS
  // Every slot bank records the attempt of its last write, and a live slot
  // must find the running attempt there. The count starts once and never
  // resets, so a tag written before a core reset cannot match.
  int unsigned       attempt_q;
  logic [LIST_W-1:0] list_q;
  logic [  LMAX-1:0] live;

  initial attempt_q = 0;

  always @(posedge clk_i) begin
    if (start_i) begin
      attempt_q <= attempt_q + 1;
      list_q    <= job_i.list_size;
    end
  end

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_live
    assign live[slot] = (LIST_W'(slot) < list_q);
  end
`endif

  // ---------------------------------------------------------------------------
  // Walker
  // ---------------------------------------------------------------------------

  logic              next_valid;
  op_t               next_op;
  logic              next_pop;
  logic [NLOG_W-1:0] start_n_log2;

  gw_scl_walk #(
      .LANES   (LANES),
      .NMAX_DEC(NMAX_DEC)
  ) u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slot_wr_valid_i(slot_wr_valid_i),
      .slot_wr_i      (slot_wr_i),
      .start_i        (start_i),
      .start_slot_i   (job_i.slot),
      .start_n_log2_o (start_n_log2),
      .op_valid_o     (next_valid),
      .op_o           (next_op),
      .op_pop_i       (next_pop)
  );

  // ---------------------------------------------------------------------------
  // Executor
  // ---------------------------------------------------------------------------

  // The root F issues its first read from the job inputs in the start cycle
  // and runs from the executor registers after that, at count 1.
  logic               active_q;
  op_t                op_q;
  logic [  CNT_W-1:0] cnt_q;
  logic [PHASE_W-1:0] phase_q;
  logic [ NLOG_W-1:0] n_log2_q;
  logic               half_q;

  logic               cur_valid;
  op_t                cur_op;
  logic [  CNT_W-1:0] cur_cnt;
  logic [ NLOG_W-1:0] cur_n_log2;
  logic               cur_half;
  logic               cur_last;
  logic [  CNT_W-1:0] cur_cost;
  logic [ NLOG_W-1:0] cur_rows;
  logic               cur_fg;
  logic               cur_chan;
  logic               cur_ram;
  logic               cur_node_op;
  op_t                root_op;

  always_comb begin
    root_op       = '0;
    root_op.kind  = OP_F;
    root_op.stage = start_n_log2;
    root_op.node  = NODE_W'(1);
  end

  assign cur_valid = active_q;
  assign cur_op = op_q;
  assign cur_cnt = cnt_q;
  assign cur_n_log2 = n_log2_q;
  assign cur_half = half_q;

  assign cur_fg = (cur_op.kind == OP_F) || (cur_op.kind == OP_G);
  assign cur_chan = (cur_op.stage == cur_n_log2);
  assign cur_ram = cur_chan || (32'(cur_op.stage) > LANES_LOG2);
  assign cur_rows    = (32'(cur_op.stage) > LANES_LOG2) ?
                       NLOG_W'(1) << (cur_op.stage - NLOG_W'(LANES_LOG2 + 1)) : NLOG_W'(1);
  assign cur_node_op = (cur_op.kind == OP_LEAF) || (cur_op.kind == OP_RATE0) ||
                       (cur_op.kind == OP_REP) || (cur_op.kind == OP_RATE1) ||
                       (cur_op.kind == OP_SPC);

  // cost table
  always_comb begin
    case (cur_op.kind)
      OP_F, OP_G: cur_cost = cur_ram ? CNT_W'(cur_rows) + CNT_W'(COST_READ_LAT) : CNT_W'(1);
      OP_LEAF: cur_cost = (cur_op.leaf_type == LEAF_INFO) ? CNT_W'(COST_FORK) : CNT_W'(COST_LEAF);
      OP_RATE0: cur_cost = CNT_W'(COST_RATE0);
      OP_REP: cur_cost = CNT_W'(COST_REP_SUM + COST_FORK);
      OP_RATE1:
      cur_cost = CNT_W'(COST_FORK) * (CNT_W'(1) << cur_op.stage) + CNT_W'(COST_RATE1_TAIL);
      OP_SPC:
      cur_cost = CNT_W'(COST_FORK) * ((CNT_W'(1) << cur_op.stage) - CNT_W'(1)) + CNT_W'(COST_SPC_ENTRY);
      default: cur_cost = CNT_W'(1);
    endcase
  end

  assign cur_last = cur_valid && (cur_cnt == cur_cost - CNT_W'(1));
  assign next_pop = cur_last && (cur_op.kind != OP_END);

  // SPC forks start after the four entry cycles, whatever the fork length
  logic phase_restart;

  assign phase_restart = (cur_cnt == '0) || (phase_q == PHASE_SURV) ||
                         ((cur_op.kind == OP_SPC) && (cur_cnt == CNT_W'(COST_SPC_ENTRY - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      op_q     <= '0;
      cnt_q    <= '0;
      phase_q  <= '0;
      n_log2_q <= '0;
      half_q   <= 1'b0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        op_q     <= root_op;
        cnt_q    <= CNT_W'(1);
        n_log2_q <= start_n_log2;
        half_q   <= job_i.half;
      end else if (cur_valid) begin
        if (cur_op.kind == OP_END) begin
          active_q <= 1'b0;
        end else begin
          active_q <= 1'b1;
        end
        if (cur_last) begin
          op_q    <= next_op;
          cnt_q   <= '0;
          phase_q <= '0;
        end else begin
          op_q    <= cur_op;
          cnt_q   <= cur_cnt + CNT_W'(1);
          phase_q <= phase_restart ? PHASE_EVENT : phase_q + PHASE_W'(1);
        end
      end
    end
  end

  assign walk_done_o = active_q && (op_q.kind == OP_END);
  assign busy_o      = start_i || active_q;

  // ---------------------------------------------------------------------------
  // LLR pointers
  // ---------------------------------------------------------------------------

  // ptr_q[slot][stage] is the page that holds the slot's LLRs of that stage.
  // A slot that writes a stage writes its own page, and a fork copies the
  // parent's pointers.
  logic [  LMAX-1:0][NLOG_MAX-1:0][PAGE_W-1:0] ptr_q;
  logic                                        own_stage_valid;
  logic [NLOG_W-1:0]                           own_stage;

  assign own_stage_valid = cur_valid && cur_fg && ((cur_cnt == '0) || (cur_op.node == NODE_W'(1)));
  assign own_stage       = cur_op.stage - NLOG_W'(1);

`ifndef SYNTHESIS
  logic [LMAX-1:0][NLOG_MAX-1:0][31:0] ptr_tag;
`endif

  logic [LMAX-1:0] ptr_copy_en;
  logic [LMAX-1:0] ptr_own_en;
  logic [LMAX-1:0] ptr_gate_en;

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_ptr
    logic                            ptr_clk;
    logic [NLOG_MAX-1:0][PAGE_W-1:0] slot_ptr_q;

    assign ptr_copy_en[slot] = surv_valid_i && slot_en_q[slot];
    assign ptr_own_en[slot]  = own_stage_valid && slot_en_q[slot];
    assign ptr_gate_en[slot] = ptr_copy_en[slot] || ptr_own_en[slot];

    gw_clk_gate #(
        .BITS(NLOG_MAX * PAGE_W)
    ) u_gate (
        .clk_i  (clk_i),
        .en_i   (ptr_gate_en[slot]),
        .force_i(clk_on_i),
        .clk_o  (ptr_clk)
    );

    always_ff @(posedge ptr_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned stage = 0; stage < NLOG_MAX; stage++) begin
          slot_ptr_q[stage] <= PAGE_W'(slot);
        end
      end else if (ptr_copy_en[slot]) begin
        slot_ptr_q <= ptr_q[PAGE_W'(surv_i[slot].parent)];
      end else if (ptr_own_en[slot]) begin
        slot_ptr_q[own_stage] <= PAGE_W'(slot);
      end
    end

    assign ptr_q[slot] = slot_ptr_q;

`ifndef SYNTHESIS
    // a survivor copy carries the tags of the parent's pointers
    logic [NLOG_MAX-1:0][31:0] slot_tag_q;

    always @(posedge ptr_clk) begin
      if (ptr_copy_en[slot]) begin
        slot_tag_q <= ptr_tag[PAGE_W'(surv_i[slot].parent)];
      end else if (ptr_own_en[slot]) begin
        slot_tag_q[own_stage] <= attempt_q;
      end
    end

    assign ptr_tag[slot] = slot_tag_q;
`endif
  end

  // ---------------------------------------------------------------------------
  // Read pipeline for channel and SRAM sources
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic              valid;
    logic              g_op;
    logic              chan;
    logic [NLOG_W-1:0] stage;
    logic [NLOG_W-1:0] row;
    logic [NODE_W-1:0] node;
  } pipe_t;

  pipe_t issue;
  pipe_t pipe_b_q;
  pipe_t pipe_c_q;

  // The read of the next cycle is decided from the executor's next state,
  // so the memory enables come from flops rather than from the cost table
  // and the operation decode.
  logic  issue_d;
  logic  issue_chan_d;
  logic  issue_sram_q;
  logic  issue_chan_q;
  logic  next_fg;
  logic  next_chan;
  logic  next_ram;

  assign next_fg   = (next_op.kind == OP_F) || (next_op.kind == OP_G);
  assign next_chan = (next_op.stage == cur_n_log2);
  assign next_ram  = next_chan || (32'(next_op.stage) > LANES_LOG2);

  always_comb begin
    issue_d      = 1'b0;
    issue_chan_d = 1'b0;
    if (start_i) begin
      issue_d      = (32'(start_n_log2) > LANES_LOG2 + 1);
      issue_chan_d = 1'b1;
    end else if (next_pop) begin
      issue_d      = next_fg && next_ram;
      issue_chan_d = next_chan;
    end else if (cur_valid && !cur_last) begin
      issue_d      = cur_fg && cur_ram && (cur_cnt + CNT_W'(1) < CNT_W'(cur_rows));
      issue_chan_d = cur_chan;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_sram_q <= 1'b0;
      issue_chan_q <= 1'b0;
    end else begin
      issue_sram_q <= issue_d && !issue_chan_d;
      issue_chan_q <= issue_d && issue_chan_d;
    end
  end

  always_comb begin
    issue       = '0;
    issue.valid = start_i || issue_sram_q || issue_chan_q;
    issue.g_op  = !start_i && (cur_op.kind == OP_G);
    issue.chan  = start_i || issue_chan_q;
    issue.stage = start_i ? start_n_log2 : cur_op.stage;
    issue.row   = start_i ? '0 : NLOG_W'(cur_cnt);
    issue.node  = start_i ? NODE_W'(1) : cur_op.node;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_b_q <= '0;
      pipe_c_q <= '0;
    end else begin
      pipe_b_q <= issue;
      pipe_c_q <= pipe_b_q;
    end
  end

  // channel buffer
  logic [LANES-1:0][LLR_W-1:0] chan_a;
  logic [LANES-1:0][LLR_W-1:0] chan_b;

  gw_scl_chan #(
      .LANES   (LANES),
      .NMAX_DEC(NMAX_DEC)
  ) u_chan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .llr_wr_valid_i(llr_wr_valid_i),
      .llr_wr_i      (llr_wr_i),
      .rd_valid_i    (start_i || issue_chan_q),
      .rd_half_i     (start_i ? job_i.half : cur_half),
      .rd_n_log2_i   (start_i ? start_n_log2 : cur_n_log2),
      .rd_row_i      (issue.row),
      .a_o           (chan_a),
      .b_o           (chan_b)
  );

  // stage memories
  bank_t              sram_lower;
  bank_t              sram_upper;
  logic               wr_valid;
  logic  [NLOG_W-1:0] wr_stage;
  logic  [NLOG_W-1:0] wr_row;
  logic               wr_sram;
  bank_t              lane_out;

  // The memories take their requests one cycle ahead and register them, so
  // the macro enables come from flops. The write is that of pipe_b_q and the
  // read that of the executor's next state.
  logic              rd_next_valid;
  logic [NLOG_W-1:0] rd_next_stage;
  logic [NLOG_W-1:0] rd_next_row;
  logic              wr_next_valid;
  logic [NLOG_W-1:0] wr_next_stage;

  assign rd_next_valid = issue_d && !issue_chan_d;
  assign rd_next_stage = next_pop ? next_op.stage : cur_op.stage;
  assign rd_next_row   = next_pop ? '0 : NLOG_W'(cur_cnt + CNT_W'(1));
  assign wr_next_valid = pipe_b_q.valid && (32'(pipe_b_q.stage) > LANES_LOG2 + 1);
  assign wr_next_stage = pipe_b_q.stage - NLOG_W'(1);

  gw_scl_sram #(
      .LANES   (LANES),
      .LMAX    (LMAX),
      .NMAX_DEC(NMAX_DEC)
  ) u_sram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .slot_en_i (slot_en_q),
      .clk_on_i  (clk_on_i),
      .rd_valid_i(rd_next_valid),
      .rd_stage_i(rd_next_stage),
      .rd_row_i  (rd_next_row),
      .wr_valid_i(wr_next_valid),
      .wr_stage_i(wr_next_stage),
      .wr_row_i  (pipe_b_q.row),
      .wr_data_i (lane_out),
      .lower_o   (sram_lower),
      .upper_o   (sram_upper)
  );

  // ---------------------------------------------------------------------------
  // Page crossbar after the read
  // ---------------------------------------------------------------------------

  // A lane group is live when its first lane is inside the operation, which
  // leaves groups idle only at the channel stage of N = 32 and 64.
  localparam int unsigned OPND_LANES  = 8;
  localparam int unsigned OPND_GROUPS = LANES / OPND_LANES;
  localparam int unsigned OPND_BITS   = OPND_LANES * (2 * LLR_W + 1);

  function automatic logic [OPND_GROUPS-1:0] groups_of(input logic [NLOG_W-1:0] stage);
    for (int unsigned group = 0; group < OPND_GROUPS; group++) begin
      groups_of[group] = (group * OPND_LANES < (32'(1) << stage) / 2);
    end
  endfunction

  bank_t                                         opnd_a_q;
  bank_t                                         opnd_b_q;
  bank_t                                         opnd_a_d;
  bank_t                                         opnd_b_d;
  logic  [       LMAX-1:0][      LANES-1:0]      beta_q;
  logic  [       LMAX-1:0][      LANES-1:0]      beta_row;
  logic  [OPND_GROUPS-1:0]                       opnd_live;
  logic  [       LMAX-1:0][OPND_GROUPS-1:0]      opnd_en;
  logic  [       LMAX-1:0][OPND_GROUPS-1:0]      opnd_gate_en;
`ifndef SYNTHESIS
  logic  [       LMAX-1:0][OPND_GROUPS-1:0][31:0] opnd_tag;
`endif

  always_comb begin
    for (int unsigned slot = 0; slot < LMAX; slot++) begin
      if (pipe_b_q.chan) begin
        opnd_a_d[slot] = chan_a;
        opnd_b_d[slot] = chan_b;
      end else begin
        opnd_a_d[slot] = sram_lower[ptr_q[slot][pipe_b_q.stage]];
        opnd_b_d[slot] = sram_upper[ptr_q[slot][pipe_b_q.stage]];
      end
    end
  end

  assign opnd_live = groups_of(pipe_b_q.stage);

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_opnd
    for (genvar group = 0; group < OPND_GROUPS; group++) begin : g_group
      localparam int unsigned LOW = group * OPND_LANES;

      logic                             opnd_clk;
      logic [OPND_LANES-1:0][LLR_W-1:0] group_a_q;
      logic [OPND_LANES-1:0][LLR_W-1:0] group_b_q;
      logic [OPND_LANES-1:0]            group_beta_q;

      assign opnd_en[slot][group]      = pipe_b_q.valid && slot_en_q[slot] && opnd_live[group];
      assign opnd_gate_en[slot][group] = opnd_en[slot][group];

      gw_clk_gate #(
          .BITS(OPND_BITS)
      ) u_gate (
          .clk_i  (clk_i),
          .en_i   (opnd_gate_en[slot][group]),
          .force_i(clk_on_i),
          .clk_o  (opnd_clk)
      );

      always_ff @(posedge opnd_clk) begin
        if (opnd_en[slot][group]) begin
          group_a_q    <= opnd_a_d[slot][LOW+:OPND_LANES];
          group_b_q    <= opnd_b_d[slot][LOW+:OPND_LANES];
          group_beta_q <= beta_row[slot][LOW+:OPND_LANES];
        end
      end

      assign opnd_a_q[slot][LOW+:OPND_LANES] = group_a_q;
      assign opnd_b_q[slot][LOW+:OPND_LANES] = group_b_q;
      assign beta_q[slot][LOW+:OPND_LANES]   = group_beta_q;

`ifndef SYNTHESIS
      logic [31:0] group_tag_q;

      always @(posedge opnd_clk) begin
        if (opnd_en[slot][group]) group_tag_q <= attempt_q;
      end

      assign opnd_tag[slot][group] = group_tag_q;
`endif
    end
  end

  // ---------------------------------------------------------------------------
  // Small-stage registers, lanes and write-back
  // ---------------------------------------------------------------------------

  logic                           reg_op;
  logic  [  LMAX-1:0][PAGE_W-1:0] reg_page;
  bank_t                          reg_a;
  bank_t                          reg_b;
  bank_t                          node_llr_q;
  bank_t                          lane_a;
  bank_t                          lane_b;
  logic  [  LMAX-1:0][ LANES-1:0] lane_beta;
  logic                           lane_g;
  logic  [NLOG_W-1:0]             sum_stage;
  logic  [NLOG_W-1:0]             sum_row;

  assign reg_op = cur_valid && cur_fg && !cur_ram;

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_page
    assign reg_page[slot] = ptr_q[slot][cur_op.stage];
  end

  gw_scl_regs #(
      .LANES  (LANES),
      .LMAX   (LMAX),
      .NUM_REG(NUM_REG)
  ) u_regs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .slot_en_i (slot_en_q),
      .clk_on_i  (clk_on_i),
      .wr_valid_i(wr_valid && !wr_sram),
      .wr_stage_i(wr_stage),
      .wr_data_i (lane_out),
      .rd_valid_i(reg_op),
      .rd_stage_i(cur_op.stage),
      .rd_page_i (reg_page),
      .a_o       (reg_a),
      .b_o       (reg_b)
  );

  // partial sums are read at the crossbar stage of a RAM source, or at once
  assign sum_stage = (pipe_b_q.valid ? pipe_b_q.stage : cur_op.stage) - NLOG_W'(1);
  assign sum_row   = pipe_b_q.valid ? pipe_b_q.row : '0;

  // a G operand read at the crossbar stage, or from the stage registers
  logic sum_used;

  assign sum_used = (pipe_b_q.valid && pipe_b_q.g_op) || (reg_op && (cur_op.kind == OP_G));

  assign lane_g    = pipe_c_q.valid ? pipe_c_q.g_op : (cur_op.kind == OP_G);

  // Lane inputs of idle slots and lane groups, and of every lane outside F
  // and G, are held at zero so the adders do not toggle. The two selects
  // replace the source mux and add no logic level.
  logic [OPND_GROUPS-1:0] pipe_live;
  logic [OPND_GROUPS-1:0] reg_live;

  assign pipe_live = pipe_c_q.valid ? groups_of(pipe_c_q.stage) : '0;
  assign reg_live  = reg_op ? groups_of(cur_op.stage) : '0;

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_hold
    for (genvar group = 0; group < OPND_GROUPS; group++) begin : g_group
      localparam int unsigned LOW = group * OPND_LANES;

      logic pipe_sel;
      logic reg_sel;

      assign pipe_sel = slot_en_q[slot] && pipe_live[group];
      assign reg_sel  = slot_en_q[slot] && reg_live[group];

      for (genvar lane = LOW; lane < LOW + OPND_LANES; lane++) begin : g_lane
        assign lane_a[slot][lane] = ({LLR_W{pipe_sel}} & opnd_a_q[slot][lane]) |
                                    ({LLR_W{reg_sel}} & reg_a[slot][lane]);
        assign lane_b[slot][lane] = ({LLR_W{pipe_sel}} & opnd_b_q[slot][lane]) |
                                    ({LLR_W{reg_sel}} & reg_b[slot][lane]);
        assign lane_beta[slot][lane] = (pipe_sel && beta_q[slot][lane]) ||
                                       (reg_sel && beta_row[slot][lane]);
      end
    end
  end

  gw_scl_lanes #(
      .LANES(LANES),
      .LMAX (LMAX)
  ) u_lanes (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(wr_valid),
      .g_op_i (lane_g),
      .a_i    (lane_a),
      .b_i    (lane_b),
      .beta_i (lane_beta),
      .out_o  (lane_out)
  );

  assign wr_valid = pipe_c_q.valid || reg_op;
  assign wr_stage = (pipe_c_q.valid ? pipe_c_q.stage : cur_op.stage) - NLOG_W'(1);
  assign wr_row   = pipe_c_q.valid ? pipe_c_q.row : '0;
  assign wr_sram  = (32'(wr_stage) > LANES_LOG2);

  // ---------------------------------------------------------------------------
  // Node units and partial sums
  // ---------------------------------------------------------------------------

  logic                       node_done;
  logic [LMAX-1:0][LANES-1:0] node_beta;
  logic [LMAX-1:0][LANES-1:0] unit_beta;
  logic [LMAX-1:0][ PM_W-1:0] unit_pen0;
  logic [LMAX-1:0][ PM_W-1:0] unit_pen1;
  logic [LMAX-1:0][ PM_W-1:0] spc_charge;
  logic [LMAX-1:0][ PM_W-1:0] spc_pen1;
  logic                       is_leaf;
  logic                       is_rate0;
  logic                       is_rep;
  logic                       is_rate1;
  logic                       is_spc;
  logic                       spc_fork;
  logic                       spc_charge_cycle;

  assign is_leaf  = cur_valid && (cur_op.kind == OP_LEAF);
  assign is_rate0 = cur_valid && (cur_op.kind == OP_RATE0);
  assign is_rep   = cur_valid && (cur_op.kind == OP_REP);
  assign is_rate1 = cur_valid && (cur_op.kind == OP_RATE1);
  assign is_spc   = cur_valid && (cur_op.kind == OP_SPC);
  assign spc_fork = is_spc && (cur_cnt > CNT_W'(COST_SPC_ENTRY - 1));

  gw_scl_node #(
      .LANES(LANES),
      .LMAX (LMAX)
  ) u_node (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_en_i   (slot_en_q),
      .clk_on_i    (clk_on_i),
      .start_i     (start_i),
      .kind_i      (cur_op.kind),
      .leaf_type_i (cur_op.leaf_type),
      .leaf_value_i(cur_op.leaf_value),
      .node_llr_i  (node_llr_q),
      .sum_load_i  ((is_rate0 || is_rep) && (cur_cnt == '0)),
      .sum_hold_i  (is_rep && (cur_cnt == CNT_W'(1))),
      .r1_first_i  (is_rate1 && (cur_cnt == '0)),
      .r1_elem_i   (is_rate1 && (cur_cnt != '0) && (phase_q == PHASE_PREP)),
      .pen_sum_i   (is_rate0),
      .pen_fork_i  (is_rep || is_rate1),
      .pc_bit_i    (pc_bit_i),
      .surv_valid_i(surv_valid_i),
      .surv_i      (surv_i),
      .pen0_o      (unit_pen0),
      .pen1_o      (unit_pen1),
      .mismatch_o  (mismatch_o),
      .beta_o      (unit_beta)
  );

  // SPC entry takes four cycles, the minimum tree then the parity charge
  gw_scl_spc #(
      .LANES(LANES),
      .LMAX (LMAX)
  ) u_spc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .slot_en_i (slot_en_q),
      .clk_on_i  (clk_on_i),
      .start_i   (start_i),
      .node_llr_i(node_llr_q),
      .stage_i   (cur_op.stage),
      .tree_a_i  (is_spc && (cur_cnt == CNT_W'(0))),
      .tree_b_i  (is_spc && (cur_cnt == CNT_W'(1))),
      .tree_c_i  (is_spc && (cur_cnt == CNT_W'(2))),
      .entry_i   (spc_charge_cycle),
      .prep_i    (spc_fork && (phase_q == PHASE_PREP)),
      .step_i    (surv_valid_i && is_spc),
      .surv_i    (surv_i),
      .charge_o  (spc_charge),
      .pen1_o    (spc_pen1),
      .x_o       (spc_x_o),
      .fork_o    (spc_fork_o)
  );

  assign spc_charge_cycle = is_spc && (cur_cnt == CNT_W'(COST_SPC_ENTRY - 1));
  assign pen0_o           = !is_spc ? unit_pen0 : spc_charge_cycle ? spc_charge : '0;
  assign pen1_o           = !is_spc ? unit_pen1 : spc_charge_cycle ? '0 : spc_pen1;
  assign node_beta        = is_spc ? spc_x_o : unit_beta;

  assign node_done        = cur_last && cur_node_op;

  gw_scl_psum #(
      .LANES   (LANES),
      .LMAX    (LMAX),
      .NMAX_DEC(NMAX_DEC)
  ) u_psum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_en_i   (slot_en_q),
      .clk_on_i    (clk_on_i),
      .start_i     (start_i),
      .surv_valid_i(surv_valid_i),
      .surv_i      (surv_i),
      .done_valid_i(node_done),
      .done_stage_i(cur_op.stage),
      .done_node_i (cur_op.node),
      .done_beta_i (node_beta),
      .rd_stage_i  (sum_stage),
      .rd_row_i    (sum_row),
      .rd_used_i   (sum_used),
      .rd_o        (beta_row)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  logic surv_expected;

  always_comb begin
    evt_valid_o      = 1'b0;
    evt_o            = '0;
    evt_o.stage      = 3'(cur_op.stage);
    evt_o.leaf       = cur_op.leaf;
    evt_o.rotate     = 7'(1 << cur_op.stage);
    evt_o.node_first = 1'b1;
    evt_o.node_last  = 1'b1;
    surv_expected    = 1'b0;

    case (cur_op.kind)
      OP_LEAF: begin
        evt_valid_o = is_leaf && (cur_cnt == '0);
        case (cur_op.leaf_type)
          LEAF_INFO: begin
            evt_o.kind = DEC_FORK;
            evt_o.crc  = 1'b1;
          end
          LEAF_PC: evt_o.kind = DEC_PC;
          LEAF_KNOWN: begin
            evt_o.kind        = DEC_PC;
            evt_o.known       = 1'b1;
            evt_o.known_value = cur_op.leaf_value;
            evt_o.crc         = 1'b1;
          end
          default: evt_o.kind = DEC_FROZEN;
        endcase
        surv_expected = is_leaf && (cur_op.leaf_type == LEAF_INFO) &&
                        (cur_cnt == CNT_W'(COST_FORK - 1));
      end
      OP_RATE0: begin
        evt_valid_o = is_rate0 && (cur_cnt == CNT_W'(1));
        evt_o.kind  = DEC_RATE0;
      end
      OP_REP: begin
        evt_valid_o   = is_rep && (cur_cnt == CNT_W'(COST_REP_SUM));
        evt_o.kind    = DEC_FORK;
        evt_o.crc     = 1'b1;
        surv_expected = is_rep && (cur_cnt == CNT_W'(COST_REP_SUM + COST_FORK - 1));
      end
      OP_RATE1: begin
        evt_valid_o      = is_rate1 && (cur_cnt != '0) && (phase_q == PHASE_EVENT);
        evt_o.kind       = DEC_FORK;
        evt_o.crc        = 1'b1;
        evt_o.node_first = (cur_cnt == CNT_W'(1));
        evt_o.node_last  = (cur_cnt == cur_cost - CNT_W'(COST_FORK));
        surv_expected    = is_rate1 && (cur_cnt != '0) && (phase_q == PHASE_SURV);
      end

      // the parity charge, then m - 1 forks
      OP_SPC: begin
        if (spc_charge_cycle) begin
          evt_valid_o  = is_spc;
          evt_o.kind   = DEC_RATE0;
          evt_o.rotate = '0;
        end else begin
          evt_valid_o      = spc_fork && (phase_q == PHASE_EVENT);
          evt_o.kind       = DEC_FORK;
          evt_o.crc        = 1'b1;
          evt_o.spc        = 1'b1;
          evt_o.node_first = (cur_cnt == CNT_W'(COST_SPC_ENTRY));
          evt_o.node_last  = (cur_cnt == cur_cost - CNT_W'(COST_FORK));
        end
        surv_expected = spc_fork && (phase_q == PHASE_SURV);
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Node LLR copy
  // ---------------------------------------------------------------------------

  // Node LLRs are taken from the lanes as they are written. Every node
  // operation follows the F or G that writes its stage in one row, and no
  // write comes while it runs, so the copy equals the stage register.
  logic [LANES-1:0] wr_mask;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_mask
    assign wr_mask[lane] = (32'(lane) < (32'(1) << wr_stage));
  end

  // The zeros above the node length feed the Rate-0 and repetition sums, so
  // the copy is gated per slot and never per lane group.
  logic [LMAX-1:0] node_en;
  logic [LMAX-1:0] node_gate_en;
`ifndef SYNTHESIS
  logic [LMAX-1:0][31:0] node_tag;
`endif

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_node_llr
    logic                        node_clk;
    logic [LANES-1:0][LLR_W-1:0] slot_llr_q;

    assign node_en[slot]      = wr_valid && !wr_sram && slot_en_q[slot];
    assign node_gate_en[slot] = node_en[slot];

    gw_clk_gate #(
        .BITS(LANES * LLR_W)
    ) u_gate (
        .clk_i  (clk_i),
        .en_i   (node_gate_en[slot]),
        .force_i(clk_on_i),
        .clk_o  (node_clk)
    );

    always_ff @(posedge node_clk) begin
      if (node_en[slot]) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          slot_llr_q[lane] <= wr_mask[lane] ? lane_out[slot][lane] : '0;
        end
      end
    end

    assign node_llr_q[slot] = slot_llr_q;

`ifndef SYNTHESIS
    logic [31:0] slot_tag_q;

    always @(posedge node_clk) begin
      if (node_en[slot]) slot_tag_q <= attempt_q;
    end

    assign node_tag[slot] = slot_tag_q;
`endif
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `GW_ASSERT(op_cost_a, (cur_valid && cur_fg) |-> (16'(cur_cost) == op_cost(cur_op.stage,
                                                                            cur_n_log2, LANES)),
             clk_i, rst_ni)
  `GW_ASSERT_NEVER(queue_starved_a, next_pop && !next_valid, clk_i, rst_ni)
  `GW_ASSERT_NEVER(start_busy_a, start_i && active_q, clk_i, rst_ni)
  `GW_ASSERT_NEVER(start_sram_a, start_i && (rd_next_valid || wr_next_valid), clk_i, rst_ni)
  `GW_ASSERT(surv_when_expected_a, surv_valid_i == surv_expected, clk_i, rst_ni)
  `GW_ASSERT_NEVER(write_clash_a, pipe_c_q.valid && reg_op, clk_i, rst_ni)
  `GW_ASSERT(sum_read_a, (wr_valid && lane_g) |-> (pipe_c_q.valid ? $past(sum_used) : sum_used),
             clk_i, rst_ni)
  `GW_ASSERT(
      issue_early_a,
      (issue_sram_q || issue_chan_q) == (cur_valid && cur_fg && cur_ram && (cur_cnt < CNT_W'(cur_rows))),
      clk_i, rst_ni)
  `GW_ASSERT(issue_chan_a, (issue_sram_q || issue_chan_q) |-> (issue_chan_q == cur_chan), clk_i,
             rst_ni)
  `GW_ASSERT(start_n_log2_a,
             start_i |-> ((start_n_log2 >= NLOG_W'(5)) && (32'(start_n_log2) <= NLOG_MAX)), clk_i,
             rst_ni)
  `GW_ASSERT_KNOWN(evt_valid_known_a, evt_valid_o, clk_i, rst_ni)

  // idle slots are never written, so only live penalties must be known
  for (genvar slot = 0; slot < LMAX; slot++) begin : g_pen_check
    `GW_ASSERT(pen_known_a,
               (evt_valid_o && slot_en_q[slot]) |-> !$isunknown({pen0_o[slot], pen1_o[slot]}), clk_i,
               rst_ni)
  end

  // clock gates
  `GW_ASSERT_NEVER(ptr_gate_a, |((ptr_copy_en | ptr_own_en) & ~ptr_gate_en), clk_i, rst_ni)
  `GW_ASSERT_NEVER(opnd_gate_a, |(opnd_en & ~opnd_gate_en), clk_i, rst_ni)
  `GW_ASSERT_NEVER(node_gate_a, |(node_en & ~node_gate_en), clk_i, rst_ni)

`ifdef FORMAL
  always_comb begin
    ptr_gate_f : assert (!(|((ptr_copy_en | ptr_own_en) & ~ptr_gate_en)));
    opnd_gate_f : assert (!(|(opnd_en & ~opnd_gate_en)));
    node_gate_f : assert (!(|(node_en & ~node_gate_en)));
  end
`endif

  // an event, a staging and a survivor cycle per fork
  if (COST_FORK < 3) begin : g_fork_check
    $error("gw_scl: COST_FORK must be at least 3");
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Early memory requests
  // ---------------------------------------------------------------------------

  // same-cycle write decode, as a reference
  logic              sram_wr_valid;
  logic [NLOG_W-1:0] sram_wr_stage;

  assign sram_wr_valid = pipe_c_q.valid && (32'(pipe_c_q.stage) > LANES_LOG2 + 1);
  assign sram_wr_stage = pipe_c_q.stage - NLOG_W'(1);

  `GW_ASSERT(sram_rd_early_a, u_sram.rd_valid_q == issue_sram_q, clk_i, rst_ni)
  `GW_ASSERT(
      sram_rd_addr_a,
      issue_sram_q |-> ((u_sram.rd_stage_q == cur_op.stage) && (u_sram.rd_row_q == NLOG_W'(cur_cnt))),
      clk_i, rst_ni)
  `GW_ASSERT(sram_wr_early_a, u_sram.wr_valid_q == sram_wr_valid, clk_i, rst_ni)
  `GW_ASSERT(
      sram_wr_addr_a,
      sram_wr_valid |-> ((u_sram.wr_stage_q == sram_wr_stage) && (u_sram.wr_row_q == pipe_c_q.row)),
      clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Page tags
  // ---------------------------------------------------------------------------

  // Every page location records the attempt and the tree node whose LLRs it
  // holds, keyed by its physical register stage or memory address. Reads
  // through a pointer must find the node the walker expects there, written
  // in the running attempt. Only live pages are written and checked.
  localparam int unsigned TAG_ROWS = (NMAX_DEC / LANES > 2) ? NMAX_DEC / LANES : 2;

  typedef struct packed {
    logic [31:0] attempt;
    logic [31:0] node;
  } tag_t;

  tag_t reg_tag_q[NUM_REG][LMAX];
  tag_t ram_tag_q[      2][   2] [TAG_ROWS][LMAX];
  logic tag_ok;
  logic slot_tag_ok;

  always_ff @(posedge clk_i) begin
    tag_t value;
    value.attempt = attempt_q;
    value.node    = pipe_c_q.valid ? 2 * 32'(pipe_c_q.node) + 32'(pipe_c_q.g_op)
                                   : 2 * 32'(cur_op.node) + 32'(cur_op.kind == OP_G);
    if (wr_valid) begin
      for (int unsigned page = 0; page < LMAX; page++) begin
        if (!slot_en_q[page]) continue;
        if (wr_sram) begin
          ram_tag_q[u_sram.cur_wr_group][u_sram.cur_wr_bank][int'(u_sram.cur_wr_addr)][page] <= value;
        end else begin
          reg_tag_q[int'(wr_stage)][page] <= value;
        end
      end
    end
  end

  always_comb begin
    tag_t want;
    want.attempt = attempt_q;
    want.node    = 32'(cur_op.node);
    tag_ok       = 1'b1;
    if (issue.valid && !issue.chan) begin
      for (int unsigned slot = 0; slot < LMAX; slot++) begin
        for (int unsigned bank = 0; bank < 2; bank++) begin
          if (live[slot] &&
              (ram_tag_q[u_sram.cur_rd_group][bank][int'(u_sram.cur_rd_addr)][ptr_q[slot][issue.stage]] !=
               {attempt_q, 32'(issue.node)})) begin
            tag_ok = 1'b0;
          end
        end
      end
    end
    if (reg_op) begin
      for (int unsigned slot = 0; slot < LMAX; slot++) begin
        if (live[slot] && (reg_tag_q[int'(cur_op.stage)][reg_page[slot]] != want)) tag_ok = 1'b0;
      end
    end
    if (cur_valid && cur_node_op && (cur_cnt == '0)) begin
      for (int unsigned slot = 0; slot < LMAX; slot++) begin
        if (live[slot] && (reg_tag_q[int'(cur_op.stage)][slot] != want)) tag_ok = 1'b0;
      end
    end
  end

  // pointers, crossbar operands and node LLR copy
  always_comb begin
    slot_tag_ok = 1'b1;
    for (int unsigned slot = 0; slot < LMAX; slot++) begin
      if (live[slot]) begin
        if (pipe_b_q.valid && !pipe_b_q.chan && (ptr_tag[slot][pipe_b_q.stage] != attempt_q)) slot_tag_ok = 1'b0;
        if (reg_op && (ptr_tag[slot][cur_op.stage] != attempt_q)) slot_tag_ok = 1'b0;
        if (cur_valid && cur_node_op && (node_tag[slot] != attempt_q)) slot_tag_ok = 1'b0;
        for (int unsigned group = 0; group < OPND_GROUPS; group++) begin
          if (pipe_live[group] && (opnd_tag[slot][group] != attempt_q)) slot_tag_ok = 1'b0;
        end
      end
    end
  end

  `GW_ASSERT(page_tag_a, tag_ok, clk_i, rst_ni)
  `GW_ASSERT(slot_tag_a, slot_tag_ok, clk_i, rst_ni)
`endif

endmodule
