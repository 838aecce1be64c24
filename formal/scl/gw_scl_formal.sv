// ============================================================================
// gw_scl_formal.sv : LLR page pointer proof harness
// ============================================================================

module gw_scl_formal
  import gw_pkg::*;
  import gw_scl_pkg::*;
#(
    parameter int unsigned N_LOG2_MIN = 5,
    parameter int unsigned N_LOG2_MAX = 9,
    parameter int unsigned RATE1_MAX  = 2,
    parameter bit          WALK       = 1'b1
) (
    input logic                             clk_i,
    input logic                             start_i,
    input core_job_t                        job_i,
    input logic      [          NLOG_W-1:0] n_log2_i,
    input logic                             split_i,
    input op_kind_e                         node_kind_i,
    input leaf_e                            leaf_type_i,
    input op_t                              free_op_i,
    input logic      [gw_cfg_pkg::LMAX-1:0] pc_bit_i,
    input surv_t     [gw_cfg_pkg::LMAX-1:0] surv_i
);

  localparam int unsigned LMAX = gw_cfg_pkg::LMAX;
  localparam int unsigned NLOG_MAX = $clog2(gw_cfg_pkg::NMAX_DEC);
  localparam int unsigned PAGE_W = $clog2(LMAX);
  localparam int unsigned REG_TOP = $clog2(gw_cfg_pkg::LANES);

  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------

  logic                                        evt_valid;
  dec_evt_t                                    evt;
  logic      [LMAX-1:0][             PM_W-1:0] pen0;
  logic      [LMAX-1:0][             PM_W-1:0] pen1;
  logic      [LMAX-1:0]                        mismatch;
  logic                                        walk_done;
  logic                                        busy;
  logic                                        surv_valid;
  logic      [LMAX-1:0][gw_cfg_pkg::LANES-1:0] spc_x;
  spc_fork_t [LMAX-1:0]                        spc_fork;

  gw_scl u_scl (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .clk_on_i       (1'b0),
      .slot_wr_valid_i(1'b0),
      .slot_wr_i      ('0),
      .llr_wr_valid_i (1'b0),
      .llr_wr_i       ('0),
      .start_i        (start_i),
      .job_i          (job_i),
      .evt_valid_o    (evt_valid),
      .evt_o          (evt),
      .pen0_o         (pen0),
      .pen1_o         (pen1),
      .mismatch_o     (mismatch),
      .pc_bit_i       (pc_bit_i),
      .surv_valid_i   (surv_valid),
      .surv_i         (surv_i),
      .spc_x_o        (spc_x),
      .spc_fork_o     (spc_fork),
      .walk_done_o    (walk_done),
      .busy_o         (busy)
  );

  gw_scl_page_check #(
      .LMAX      (LMAX),
      .STAGES    (NLOG_MAX),
      .PAGE_W    (PAGE_W),
      .READS     (WALK),
      .PTR_ASSUME(WALK)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (start_i),
      .live_i         (u_scl.slot_en_q),
      .surv_valid_i   (surv_valid),
      .surv_i         (surv_i),
      .ptr_i          (u_scl.ptr_q),
      .own_valid_i    (u_scl.own_stage_valid),
      .own_stage_i    (u_scl.own_stage),
      .wr_valid_i     (u_scl.wr_valid),
      .wr_stage_i     (u_scl.wr_stage),
      .ram_rd_valid_i (u_scl.pipe_b_q.valid && !u_scl.pipe_b_q.chan),
      .ram_rd_stage_i (u_scl.pipe_b_q.stage),
      .reg_rd_valid_i (u_scl.reg_op),
      .reg_rd_stage_i (u_scl.cur_op.stage),
      .node_rd_valid_i(u_scl.cur_valid && u_scl.cur_node_op && (u_scl.cur_cnt == '0)),
      .node_rd_stage_i(u_scl.cur_op.stage)
  );

  // the path manager answers every fork in the cycle the datapath expects
  assign surv_valid = u_scl.surv_expected;

  // --------------------------------------------------------------------------
  // Walk model
  // --------------------------------------------------------------------------

  // The sby script cuts the walker outputs loose, and this depth-first walk
  // takes their place. level_q is the stage of the next node, and right_q[k]
  // is set while the open node of stage k works on its right child. The root
  // F is issued by the datapath itself.
  logic              walking_q;
  logic [NLOG_W-1:0] n_log2_q;
  logic [NLOG_W-1:0] level_q;
  logic [      15:0] right_q;
  op_t               op;
  logic              ascend;
  logic              open;
  logic [NLOG_W-1:0] up;

  always_comb begin
    ascend = 1'b0;
    open   = 1'b0;
    up     = '0;
    for (int k = 15; k >= 1; k--) begin
      if ((k > int'(level_q)) && (k <= int'(n_log2_q)) && !right_q[k]) begin
        open = 1'b1;
        up   = NLOG_W'(k);
      end
    end

    op           = '0;
    op.leaf_type = leaf_type_i;
    if (split_i && (level_q != '0)) begin
      op.kind  = OP_F;
      op.stage = level_q;
    end else begin
      ascend   = 1'b1;
      op.kind  = (level_q == '0) ? OP_LEAF : node_kind_i;
      op.stage = level_q;
    end
  end

  // a node operation is followed by the G of the lowest open left branch
  logic              pending_g_q;
  logic              pending_end_q;
  logic [NLOG_W-1:0] pending_stage_q;
  op_t               next_op;

  always_comb begin
    next_op = op;
    if (pending_g_q) begin
      next_op       = '0;
      next_op.stage = pending_stage_q;
      next_op.kind  = pending_end_q ? OP_END : OP_G;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      walking_q   <= 1'b0;
      pending_g_q <= 1'b0;
      right_q     <= '0;
    end else if (start_i) begin
      walking_q   <= 1'b1;
      n_log2_q    <= n_log2_i;
      level_q     <= n_log2_i - NLOG_W'(1);
      right_q     <= '0;
      pending_g_q <= 1'b0;
    end else if (u_scl.next_pop) begin
      if (pending_g_q) begin
        pending_g_q <= 1'b0;
        if (pending_end_q) begin
          walking_q <= 1'b0;
        end else begin
          right_q[pending_stage_q] <= 1'b1;
          level_q                  <= pending_stage_q - NLOG_W'(1);
        end
      end else if (ascend) begin
        pending_g_q     <= 1'b1;
        pending_end_q   <= !open;
        pending_stage_q <= up;
        for (int k = 0; k < 16; k++) begin
          if (k < int'(up)) right_q[k] <= 1'b0;
        end
      end else begin
        right_q[level_q] <= 1'b0;
        level_q          <= level_q - NLOG_W'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  always_comb begin
    assume (u_scl.next_valid);
    assume (u_scl.start_n_log2 == n_log2_i);
    if (start_i) begin
      assume (rst_n && !u_scl.active_q);
      assume ((n_log2_i >= NLOG_W'(N_LOG2_MIN)) && (n_log2_i <= NLOG_W'(N_LOG2_MAX)));
      assume ((job_i.list_size != '0) && (32'(job_i.list_size) <= LMAX));
    end

    // the path manager gives every live slot a live parent
    if (surv_valid) begin
      for (int unsigned s = 0; s < LMAX; s++) begin
        if (u_scl.slot_en_q[s]) assume (u_scl.slot_en_q[surv_i[s].parent]);
      end
    end
  end

  if (WALK) begin : g_walk
    always_comb begin
      assume (u_scl.next_op == next_op);
      if (start_i) assume (!walking_q);
      if (!pending_g_q && ascend && (level_q != '0)) begin
        assume ((node_kind_i == OP_RATE0) || (node_kind_i == OP_REP) || (node_kind_i == OP_RATE1) ||
                (node_kind_i == OP_SPC));
        assume (32'(level_q) <= REG_TOP);
        if ((node_kind_i == OP_RATE1) || (node_kind_i == OP_SPC))
          assume (32'(level_q) <= RATE1_MAX);
        if (node_kind_i == OP_SPC) assume (level_q >= NLOG_W'(2));
      end
    end
  end else begin : g_free
    // any operation the walker may issue, in any order
    always_comb begin
      assume (u_scl.next_op == free_op_i);
      case (free_op_i.kind)
        OP_F, OP_G: assume ((free_op_i.stage != '0) && (free_op_i.stage <= u_scl.n_log2_q));
        OP_LEAF: assume (free_op_i.stage == '0);
        OP_RATE0, OP_REP:
        assume ((free_op_i.stage != '0) && (32'(free_op_i.stage) <= REG_TOP) &&
                (free_op_i.stage < u_scl.n_log2_q));
        OP_RATE1:
        assume ((free_op_i.stage != '0) && (32'(free_op_i.stage) <= RATE1_MAX) &&
                (free_op_i.stage < u_scl.n_log2_q));
        OP_SPC:
        assume ((free_op_i.stage >= NLOG_W'(2)) && (32'(free_op_i.stage) <= RATE1_MAX) &&
                (free_op_i.stage < u_scl.n_log2_q));
        OP_END: ;
        default: assume (1'b0);
      endcase
    end

    // executor state the induction needs, tied to the operation in flight
    logic [NLOG_W-1:0] own;

    assign own = u_scl.cur_op.stage - NLOG_W'(1);

    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        if (u_scl.active_q) begin
          assert ((u_scl.n_log2_q >= NLOG_W'(N_LOG2_MIN)) &&
                  (u_scl.n_log2_q <= NLOG_W'(N_LOG2_MAX)));
          assert (u_scl.cnt_q < u_scl.cur_cost);
          case (u_scl.op_q.kind)
            OP_F, OP_G: assert ((u_scl.op_q.stage != '0) && (u_scl.op_q.stage <= u_scl.n_log2_q));
            OP_LEAF: assert (u_scl.op_q.stage == '0);
            OP_RATE0, OP_REP:
            assert ((u_scl.op_q.stage != '0) && (32'(u_scl.op_q.stage) <= REG_TOP) &&
                    (u_scl.op_q.stage < u_scl.n_log2_q));
            OP_RATE1:
            assert ((u_scl.op_q.stage != '0) && (32'(u_scl.op_q.stage) <= RATE1_MAX) &&
                    (u_scl.op_q.stage < u_scl.n_log2_q));
            OP_SPC:
            assert ((u_scl.op_q.stage >= NLOG_W'(2)) && (32'(u_scl.op_q.stage) <= RATE1_MAX) &&
                    (u_scl.op_q.stage < u_scl.n_log2_q));
            OP_END: ;
            default: assert (1'b0);
          endcase
        end
        if (u_scl.pipe_b_q.valid) begin
          assert (u_scl.cur_valid && u_scl.cur_fg && u_scl.cur_ram);
          assert (u_scl.pipe_b_q.stage == u_scl.cur_op.stage);
          assert (u_scl.pipe_b_q.chan == u_scl.cur_chan);
          assert (u_scl.cur_cnt == 8'(u_scl.pipe_b_q.row) + 8'd1);
        end
        if (u_scl.pipe_c_q.valid) begin
          assert (u_scl.cur_valid && u_scl.cur_fg && u_scl.cur_ram);
          assert (u_scl.pipe_c_q.stage == u_scl.cur_op.stage);
          assert (u_scl.cur_cnt == 8'(u_scl.pipe_c_q.row) + 8'd2);
        end
        assert ((u_scl.issue_sram_q || u_scl.issue_chan_q) ==
                (u_scl.cur_valid && u_scl.cur_fg && u_scl.cur_ram && (u_scl.cur_cnt < 8'(u_scl.cur_rows))));
        assert (!u_scl.issue_chan_q || u_scl.cur_chan);
        assert (!u_scl.issue_sram_q || !u_scl.cur_chan);
        for (int unsigned t = 0; t < NLOG_MAX; t++) begin
          if (u_check.pending_q[t]) begin
            assert (u_scl.cur_valid && u_scl.cur_fg && u_scl.cur_ram && (own == NLOG_W'(t)));
            assert ((u_scl.cur_cnt == 8'd1) || (u_scl.cur_cnt == 8'd2));
          end
        end
        // the root F resets its pointers from count 1, after the start cycle
        if (u_scl.cur_valid && u_scl.cur_fg && (u_scl.cur_op.node == NODE_W'(1)) &&
            (u_scl.cur_cnt == 8'd1) && (u_check.done_q[own] || u_check.pending_q[own])) begin
          for (int unsigned s = 0; s < LMAX; s++) begin
            if (u_scl.slot_en_q[s]) assert (u_scl.ptr_q[s][own] == PAGE_W'(s));
          end
        end
        if (u_scl.cur_valid && u_scl.cur_fg && (u_scl.cur_cnt != '0) &&
            !((u_scl.cur_op.node == NODE_W'(1)) && (u_scl.cur_cnt == 8'd1))) begin
          for (int unsigned s = 0; s < LMAX; s++) begin
            if (u_scl.slot_en_q[s]) assert (u_scl.ptr_q[s][own] == PAGE_W'(s));
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Walk invariants
  // --------------------------------------------------------------------------

  // The operation in flight is the one that led the walk to its state. An F
  // or G at level_q + 1 writes the stage of the next node, and a node
  // operation at level_q runs while its G or the end waits. Every stage above
  // level_q is complete, and so is level_q once its node operation runs.
  if (WALK) begin : g_walk_lemmas
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        assert (!walking_q || u_scl.active_q);
        assert (walking_q || !pending_g_q);
        assert (walking_q || !u_scl.active_q || (u_scl.op_q.kind == OP_END));
        if (walking_q) begin
          assert (n_log2_q == u_scl.n_log2_q);
          assert ((n_log2_q >= NLOG_W'(N_LOG2_MIN)) && (n_log2_q <= NLOG_W'(N_LOG2_MAX)));
          assert (level_q < n_log2_q);
          for (int k = 1; k < 16; k++) begin
            if ((k <= int'(level_q)) || (k > int'(n_log2_q))) assert (!right_q[k]);
          end
          if (!pending_g_q) begin
            assert ((u_scl.op_q.kind == OP_F) || (u_scl.op_q.kind == OP_G));
            assert (u_scl.op_q.stage == level_q + NLOG_W'(1));
            assert ((u_scl.op_q.node == NODE_W'(1)) ==
                    ((u_scl.op_q.kind == OP_F) && (u_scl.op_q.stage == n_log2_q)));
          end else begin
            assert (u_scl.cur_node_op && (u_scl.op_q.stage == level_q));
            assert ((u_scl.op_q.kind == OP_LEAF) == (level_q == '0));
            assert (u_scl.op_q.node != NODE_W'(1));
            if (!pending_end_q) begin
              assert ((pending_stage_q > level_q) && (pending_stage_q <= n_log2_q));
              assert (!right_q[pending_stage_q]);
            end
            for (int k = 1; k < 16; k++) begin
              if ((k > int'(level_q)) && (k <= int'(n_log2_q))) begin
                if (pending_end_q) begin
                  assert (right_q[k]);
                end else if (k < int'(pending_stage_q)) begin
                  assert (!right_q[k]);
                end
              end
            end
            if (u_scl.cnt_q == '0) begin
              for (int unsigned s = 0; s < LMAX; s++) begin
                if (u_scl.slot_en_q[s]) assert (u_check.held_q[s][s][level_q]);
              end
            end
          end
          for (int unsigned t = 0; t < NLOG_MAX; t++) begin
            if ((NLOG_W'(t) > level_q) && (NLOG_W'(t) < n_log2_q)) begin
              assert (u_check.done_q[t] && !u_check.pending_q[t]);
            end
            if (pending_g_q && (NLOG_W'(t) == level_q)) begin
              assert (u_check.done_q[t] && !u_check.pending_q[t]);
            end
          end
        end
        if (u_scl.active_q) assert (u_scl.cnt_q < u_scl.cur_cost);
        if (u_scl.pipe_b_q.valid) begin
          assert (u_scl.cur_valid && u_scl.cur_fg && u_scl.cur_ram);
          assert (u_scl.pipe_b_q.stage == u_scl.cur_op.stage);
          assert (u_scl.pipe_b_q.chan == u_scl.cur_chan);
          assert (u_scl.cur_cnt == 8'(u_scl.pipe_b_q.row) + 8'd1);
        end
        if (u_scl.pipe_c_q.valid) begin
          assert (u_scl.cur_valid && u_scl.cur_fg && u_scl.cur_ram);
          assert (u_scl.pipe_c_q.stage == u_scl.cur_op.stage);
          assert (u_scl.cur_cnt == 8'(u_scl.pipe_c_q.row) + 8'd2);
        end
        assert ((u_scl.issue_sram_q || u_scl.issue_chan_q) ==
                (u_scl.cur_valid && u_scl.cur_fg && u_scl.cur_ram && (u_scl.cur_cnt < 8'(u_scl.cur_rows))));
        assert (!u_scl.issue_chan_q || u_scl.cur_chan);
        assert (!u_scl.issue_sram_q || !u_scl.cur_chan);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      cover (u_check.ram_rd_valid_i);
      cover (u_check.ram_rd_valid_i && u_check.held_q[1][0][u_check.ram_rd_stage_i]);
      cover (u_check.reg_rd_valid_i && (u_scl.cur_op.kind == OP_G) &&
             (u_scl.ptr_q[2][u_scl.cur_op.stage] != 3'd2));
    end
  end

endmodule
