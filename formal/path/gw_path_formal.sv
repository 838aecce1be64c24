// ============================================================================
// gw_path_formal.sv : path manager proof harness
// ============================================================================

module gw_path_formal
  import gw_pkg::*;
  import gw_path_pkg::*;
  import gw_cfg_pkg::LMAX;
#(
    parameter int unsigned PENALTY_W = PM_W,
    parameter int unsigned LIST_MAX  = LMAX,
    parameter bit          SORT_CUT  = 1'b0,
    parameter bit          SLOTS     = 1'b1,
    parameter bit          METRIC    = 1'b1
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  start_i,
    input core_job_t                             job_i,
    input logic                                  evt_valid_i,
    input dec_evt_t                              evt_i,
    input logic      [LMAX-1:0][       PM_W-1:0] pen0_i,
    input logic      [LMAX-1:0][       PM_W-1:0] pen1_i,
    input logic      [LMAX-1:0]                  mismatch_i,
    input logic      [LMAX-1:0][NODE_LEAVES-1:0] spc_x_i
);

  localparam int unsigned Stages = COST_FORK - 1;

  logic                                        surv_valid;
  surv_t       [    LMAX-1:0]                  surv;
  logic        [    LMAX-1:0]                  pc_bit;
  logic        [    LMAX-1:0][       PM_W-1:0] pm;
  logic        [    LMAX-1:0]                  infinite;
  logic        [    LMAX-1:0][KNOWN_CNT_W-1:0] mismatches;
  logic        [PM_ABS_W-1:0]                  offset;
  logic        [    ROW_AW:0]                  rows;
  path_row_t                                   tb_row;
  path_uword_t                                 tb_uword;

  // the traceback port is idle, the path memory is outside these proofs
  gw_path u_path (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_on_i       (1'b0),
      .start_i        (start_i),
      .job_i          (job_i),
      .evt_valid_i    (evt_valid_i),
      .evt_i          (evt_i),
      .pen0_i         (pen0_i),
      .pen1_i         (pen1_i),
      .mismatch_i     (mismatch_i),
      .pc_bit_o       (pc_bit),
      .spc_x_i        (spc_x_i),
      .surv_valid_o   (surv_valid),
      .surv_o         (surv),
      .pm_o           (pm),
      .inf_o          (infinite),
      .mismatches_o   (mismatches),
      .offset_o       (offset),
      .rows_o         (rows),
      .tb_bank_i      (1'b0),
      .tb_row_re_i    (1'b0),
      .tb_row_addr_i  ('0),
      .tb_row_o       (tb_row),
      .tb_uword_re_i  (1'b0),
      .tb_uword_addr_i('0),
      .tb_uword_o     (tb_uword)
  );

  gw_path_check #(
      .LMAX  (LMAX),
      .SLOTS (SLOTS),
      .METRIC(METRIC)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .job_i       (job_i),
      .evt_valid_i (evt_valid_i),
      .evt_i       (evt_i),
      .pen0_i      (pen0_i),
      .pen1_i      (pen1_i),
      .surv_valid_o(surv_valid),
      .surv_o      (surv),
      .pm_o        (pm),
      .inf_o       (infinite)
  );

  // --------------------------------------------------------------------------
  // Walker and job rules
  // --------------------------------------------------------------------------

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (!(start_i && evt_valid_i));
    assume (!(evt_valid_i && (u_check.fork_q[Stages-1:0] != '0)));
    assume (!(start_i && (u_check.fork_q[Stages-1:0] != '0)));
    if (start_i) assume ((job_i.list_size != '0) && (job_i.list_size <= LIST_W'(LIST_MAX)));
    for (int unsigned p = 0; p < LMAX; p++) begin
      assume (pen0_i[p] < (PM_W + 1)'(1 << PENALTY_W));
      assume (pen1_i[p] < (PM_W + 1)'(1 << PENALTY_W));
    end
  end

  // --------------------------------------------------------------------------
  // Sorter contract
  // --------------------------------------------------------------------------

  // With SORT_CUT the sby script cuts the sorter outputs loose, and the
  // contract that the sorter proofs establish for any input takes their
  // place.
  logic latency_ok;
  logic distinct_ok;
  logic order_ok;
  logic best_ok;
  logic fields_ok;
  logic idle_ok;
  logic finite_ok;
  logic tail_ok;

  gw_path_sort_spec #(
      .LMAX(LMAX)
  ) u_sort_spec (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (u_path.fork_valid),
      .list_size_i  (u_path.list_q),
      .cand_inf_i   (u_path.cand_inf),
      .cand_pm_i    (u_path.cand_pm),
      .valid_o      (u_path.sort_valid),
      .sel_o        (u_path.sort_sel),
      .sel_inf_o    (u_path.sort_inf),
      .sel_pm_o     (u_path.sort_pm),
      .latency_ok_o (latency_ok),
      .distinct_ok_o(distinct_ok),
      .order_ok_o   (order_ok),
      .best_ok_o    (best_ok),
      .fields_ok_o  (fields_ok),
      .idle_ok_o    (idle_ok),
      .finite_ok_o  (finite_ok),
      .tail_ok_o    (tail_ok)
  );

  if (SORT_CUT) begin : g_sort_cut
    always_comb begin
      if (rst_ni) begin
        assume (latency_ok);
        if (u_path.sort_valid) begin
          assume (distinct_ok);
          assume (fields_ok);
          assume (idle_ok);
          assume (finite_ok);
          assume (tail_ok);
          if (METRIC) begin
            assume (order_ok);
            assume (best_ok);
          end
        end
      end else begin
        assume (!u_path.sort_valid);
      end
    end

    // the contract's input copy is the checker's fork history
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        for (int unsigned k = 0; k < Stages; k++) begin
          assert (u_sort_spec.valid_q[k] == u_check.fork_q[k]);
          assert (!u_check.fork_q[k] || (u_sort_spec.list_q[k] == u_check.list_hist_q[k]));
          for (int unsigned c = 0; c < 2 * LMAX; c++) begin
            if (u_check.fork_q[k]) assert (u_sort_spec.inf_q[k][c] == !u_check.live_q[k][c/2]);
            if (u_check.fork_q[k] && (LIST_W'(c / 2) < u_check.list_hist_q[k])) begin
              assert (u_sort_spec.pm_q[k][c] == u_check.cand_q[k][c]);
            end
          end
        end
        for (int unsigned c = 0; c < 2 * LMAX; c++) begin
          if (u_check.fork_q[Stages] && (LIST_W'(c / 2) < u_check.list_hist_q[Stages])) begin
            assert (u_sort_spec.pm_q[Stages-1][c] == u_check.cand_q[Stages][c]);
          end
        end
      end
    end
  end else begin : g_sort_whole
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assert (u_path.u_sort.s1_valid_q == u_path.fork_q[0]);
        assert (u_path.u_sort.rank_valid == u_path.fork_q[Stages-2]);
        assert (u_path.u_sort.s2_valid_q == u_path.fork_q[Stages-1]);
        assert (!u_check.fork_q[0] || (u_path.u_sort.s1_list_q == u_check.list_hist_q[0]));
        assert (!u_check.fork_q[Stages-2] ||
                (u_path.u_sort.rank_list == u_check.list_hist_q[Stages-2]));
        assert (!u_check.fork_q[Stages-1] ||
                (u_path.u_sort.s2_list_q == u_check.list_hist_q[Stages-1]));
        for (int unsigned c = 0; c < 2 * LMAX; c++) begin
          if (u_check.fork_q[0]) assert (u_path.u_sort.s1_inf_q[c] == !u_check.live_q[0][c/2]);
          if (u_check.fork_q[Stages-2]) begin
            assert (u_path.u_sort.rank_inf[c] == !u_check.live_q[Stages-2][c/2]);
          end
          if (u_check.fork_q[Stages-1]) begin
            assert (u_path.u_sort.s2_inf_q[c] == !u_check.live_q[Stages-1][c/2]);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Induction lemmas
  // --------------------------------------------------------------------------

  // Tie the checker history to the pipeline it shadows, so that induction
  // needs no unrolling past one fork.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (u_check.list_q == u_path.list_q);
      assert (u_check.fork_q[Stages-1:0] == u_path.fork_q);
      assert ((u_path.list_q != '0) && (u_path.list_q <= LIST_W'(LIST_MAX)));
      for (int unsigned k = 0; k < Stages; k++) begin
        assert (!u_check.fork_q[k] || (u_check.list_hist_q[k] == u_check.list_q));
      end
      // the finite slots copied at a fork are a prefix of the list
      for (int unsigned k = 0; k <= Stages; k++) begin
        if (u_check.fork_q[k]) assert (u_check.live_q[k][0]);
        for (int unsigned p = 0; p + 1 < LMAX; p++) begin
          if (u_check.fork_q[k]) assert (u_check.live_q[k][p] || !u_check.live_q[k][p+1]);
        end
        for (int unsigned p = 0; p < LMAX; p++) begin
          if (u_check.fork_q[k]) begin
            assert (!u_check.live_q[k][p] || (LIST_W'(p) < u_check.list_hist_q[k]));
          end
        end
      end
    end
  end

endmodule
