// ============================================================================
// gw_path_sort_formal.sv : sorter rank-select proof harness
// ============================================================================

module gw_path_sort_formal
  import gw_pkg::*;
#(
    parameter int unsigned LMAX     = 4,
    parameter int unsigned PART     = 0,
    parameter int unsigned METRIC_W = PM_W,
    parameter int unsigned CHECKS   = 0
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  logic [LIST_W-1:0]                     list_size_i,
    input  logic [2*LMAX-1:0]                     cand_inf_i,
    input  logic [2*LMAX-1:0][          PM_W-1:0] cand_pm_i,
    output logic                                  valid_o,
    output logic [  LMAX-1:0][$clog2(2*LMAX)-1:0] sel_o,
    output logic [  LMAX-1:0]                     sel_inf_o,
    output logic [  LMAX-1:0][          PM_W-1:0] sel_pm_o
);

  localparam int unsigned NumCand = 2 * LMAX;
  localparam int unsigned CandW = $clog2(NumCand);

  gw_path_sort #(
      .LMAX(LMAX)
  ) u_sort (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .list_size_i(list_size_i),
      .cand_inf_i (cand_inf_i),
      .cand_pm_i  (cand_pm_i),
      .valid_o    (valid_o),
      .sel_o      (sel_o),
      .sel_inf_o  (sel_inf_o),
      .sel_pm_o   (sel_pm_o)
  );

  // --------------------------------------------------------------------------
  // Contract
  // --------------------------------------------------------------------------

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
  ) u_spec (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_i),
      .list_size_i  (list_size_i),
      .cand_inf_i   (cand_inf_i),
      .cand_pm_i    (cand_pm_i),
      .valid_o      (valid_o),
      .sel_o        (sel_o),
      .sel_inf_o    (sel_inf_o),
      .sel_pm_o     (sel_pm_o),
      .latency_ok_o (latency_ok),
      .distinct_ok_o(distinct_ok),
      .order_ok_o   (order_ok),
      .best_ok_o    (best_ok),
      .fields_ok_o  (fields_ok),
      .idle_ok_o    (idle_ok),
      .finite_ok_o  (finite_ok),
      .tail_ok_o    (tail_ok)
  );

  localparam int unsigned Stages = COST_FORK - 1;
  localparam int unsigned Last = Stages - 1;

  logic [Stages-1:0]                        valid_q;
  logic [Stages-1:0][ LIST_W-1:0]           list_q;
  logic [Stages-1:0][NumCand-1:0]           inf_q;
  logic [Stages-1:0][NumCand-1:0][PM_W-1:0] pm_q;

  assign valid_q = u_spec.valid_q;
  assign list_q  = u_spec.list_q;
  assign inf_q   = u_spec.inf_q;
  assign pm_q    = u_spec.pm_q;

  // stage registers against the input copy, the rank stage reads the
  // candidate registers or, at a fork cost of 4, the comparison registers
  logic cand_ok;
  logic rank_ok;
  logic surv_ok;

  assign cand_ok = (u_sort.s1_list_q == list_q[0]) && (u_sort.s1_inf_q == inf_q[0]) &&
                   (u_sort.s1_pm_q == pm_q[0]);
  assign rank_ok = (u_sort.rank_list == list_q[Stages-2]) &&
                   (u_sort.rank_inf == inf_q[Stages-2]) && (u_sort.rank_pm == pm_q[Stages-2]);
  assign surv_ok = (u_sort.s2_list_q == list_q[Last]) && (u_sort.s2_inf_q == inf_q[Last]) &&
                   (u_sort.s2_pm_q == pm_q[Last]);

  // --------------------------------------------------------------------------
  // Rank lemmas
  // --------------------------------------------------------------------------

  function automatic logic precedes_cand(input int unsigned a, input int unsigned b);
    if (u_sort.s1_inf_q[a] != u_sort.s1_inf_q[b]) return u_sort.s1_inf_q[b];
    if (u_sort.s1_pm_q[a] != u_sort.s1_pm_q[b]) return u_sort.s1_pm_q[a] < u_sort.s1_pm_q[b];
    return a < b;
  endfunction

  function automatic logic precedes_rank(input int unsigned a, input int unsigned b);
    if (u_sort.rank_inf[a] != u_sort.rank_inf[b]) return u_sort.rank_inf[b];
    if (u_sort.rank_pm[a] != u_sort.rank_pm[b]) return u_sort.rank_pm[a] < u_sort.rank_pm[b];
    return a < b;
  endfunction

  logic compare_ok;
  logic rank_compare_ok;
  logic count_ok;
  logic rank_once_ok;
  logic rank_order_ok;
  logic rank_finite_ok;
  logic rank_tail_ok;

  always_comb begin
    logic [CandW:0] finite;
    logic           tail_idle;

    compare_ok      = 1'b1;
    rank_compare_ok = 1'b1;
    count_ok        = 1'b1;
    rank_once_ok    = 1'b1;
    rank_order_ok   = 1'b1;
    rank_finite_ok  = 1'b1;
    rank_tail_ok    = 1'b1;

    finite          = '0;
    tail_idle       = 1'b1;
    for (int unsigned c = 0; c < NumCand; c++) begin
      finite = finite + (CandW + 1)'(!u_sort.rank_inf[c]);
      if (((CandW + 1)'(c) >= (CandW + 1)'(2 * u_sort.rank_list)) &&
          (!u_sort.rank_inf[c] || (u_sort.rank_pm[c] != PM_W'(PM_MAX)))) begin
        tail_idle = 1'b0;
      end
    end

    for (int unsigned i = 0; i < NumCand; i++) begin
      logic [CandW:0] ahead_count;
      ahead_count = '0;
      for (int unsigned j = 0; j < NumCand; j++) begin
        if (i != j) begin
          ahead_count = ahead_count + (CandW + 1)'(u_sort.rank_ahead[j][i]);
          if (u_sort.ahead[i][j] != precedes_cand(i, j)) compare_ok = 1'b0;
          if (u_sort.rank_ahead[i][j] != precedes_rank(i, j)) rank_compare_ok = 1'b0;
          if (precedes_rank(i, j) != (u_sort.rank[i] < u_sort.rank[j])) rank_order_ok = 1'b0;
        end
      end
      if (u_sort.rank[i] != ahead_count) count_ok = 1'b0;
      if ((u_sort.rank[i] < finite) != !u_sort.rank_inf[i]) rank_finite_ok = 1'b0;
      if (tail_idle && ((CandW + 1)'(i) >= (CandW + 1)'(2 * u_sort.rank_list)) &&
          (u_sort.rank[i] < (CandW + 1)'(2 * u_sort.rank_list))) begin
        rank_tail_ok = 1'b0;
      end
    end

    for (int unsigned r = 0; r < NumCand; r++) begin
      logic [NumCand-1:0] holder;
      for (int unsigned i = 0; i < NumCand; i++) begin
        holder[i] = (u_sort.rank[i] == (CandW + 1)'(r));
      end
      if ((holder == '0) || ((holder & (holder - 1'b1)) != '0)) rank_once_ok = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Order and best in parts
  // --------------------------------------------------------------------------

  // The key is a strict total order, so survivors in order between
  // neighbouring slots are in order between any two, and best holds when it
  // holds for each half of the candidates.
  function automatic logic precedes_out(input int unsigned a, input int unsigned b);
    if (inf_q[Last][a] != inf_q[Last][b]) return inf_q[Last][b];
    if (pm_q[Last][a] != pm_q[Last][b]) return pm_q[Last][a] < pm_q[Last][b];
    return a < b;
  endfunction

  logic [   LMAX-1:0] order_next_ok;
  logic [NumCand-1:0] best_each_ok;

  always_comb begin
    logic [NumCand-1:0] chosen;
    logic [ LIST_W-1:0] last;
    chosen        = '0;
    last          = list_q[Last] - LIST_W'(1);
    order_next_ok = '1;
    for (int unsigned r = 0; r < LMAX; r++) begin
      if (LIST_W'(r) < list_q[Last]) chosen[sel_o[r]] = 1'b1;
      if ((r + 1 < LMAX) && (LIST_W'(r + 1) < list_q[Last]) && !precedes_out(
              32'(sel_o[r]), 32'(sel_o[(r+1)%LMAX])
          )) begin
        order_next_ok[r] = 1'b0;
      end
    end
    for (int unsigned c = 0; c < NumCand; c++) begin
      best_each_ok[c] = chosen[c] || precedes_out(32'(sel_o[last[CandW-2:0]]), c);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

`ifdef FORMAL
  // A narrowed metric keeps 2^METRIC_W - 1 small values and the maximum.
  function automatic logic narrow(input logic [PM_W-1:0] metric);
    return (METRIC_W >= PM_W) || (metric < PM_W'((1 << METRIC_W) - 1)) || (metric == PM_W'(PM_MAX));
  endfunction

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (valid_i) assume ((list_size_i != '0) && (list_size_i <= LIST_W'(LMAX)));
    for (int unsigned c = 0; c < NumCand; c++) begin
      assume (narrow(cand_pm_i[c]));
    end
  end

  // PART selects the whole proof (0) or one step of the full-size
  // decomposition: the comparison matrix (1), the rank count on a free
  // comparison matrix (2) and the rank select on free ranks (3). CHECKS
  // keeps every sorter property (0), all but order and best (1), order (2)
  // or best (3). The induction step of all of them together takes more than
  // twice as long as any one part, so the rank select proof is split. At
  // LMAX 16 order and best are split once more, into the neighbouring pairs
  // of the lower (4) and upper (7) half of the slots and the lower (5) and
  // upper (6) half of the candidates.
  if (PART == 1) begin : g_compare
    always_ff @(posedge clk_i) begin
      if (rst_ni) sort_compare : assert (compare_ok);
    end
  end else if (PART == 2) begin : g_count
    always_ff @(posedge clk_i) begin
      if (rst_ni) sort_count : assert (count_ok);
    end
  end else begin : g_select
    if (PART == 3) begin : g_rank_free
      always_comb begin
        assume (rank_once_ok);
        assume (rank_order_ok);
        assume (rank_finite_ok);
        assume (rank_tail_ok);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        if (CHECKS <= 1) begin
          sort_latency : assert (latency_ok);
          sort_distinct : assert (!valid_o || distinct_ok);
          sort_fields : assert (!valid_o || fields_ok);
          sort_idle : assert (!valid_o || idle_ok);
          sort_finite : assert (!valid_o || finite_ok);
          sort_tail : assert (!valid_o || tail_ok);
        end
        if ((CHECKS == 0) || (CHECKS == 2)) sort_order : assert (!valid_o || order_ok);
        if ((CHECKS == 0) || (CHECKS == 3)) sort_best : assert (!valid_o || best_ok);
        if (CHECKS == 4) sort_order_low : assert (!valid_o || (&order_next_ok[LMAX/2-1:0]));
        if (CHECKS == 7) sort_order_high : assert (!valid_o || (&order_next_ok[LMAX-1:LMAX/2]));
        if (CHECKS == 5) sort_best_low : assert (!valid_o || (&best_each_ok[NumCand/2-1:0]));
        if (CHECKS == 6) sort_best_high : assert (!valid_o || (&best_each_ok[NumCand-1:NumCand/2]));
      end
    end

    // Tie the pipeline to the input copy, so that induction closes in one step.
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        sort_pipe_valid :
        assert ((u_sort.s1_valid_q == valid_q[0]) && (u_sort.rank_valid == valid_q[Stages-2]));
        sort_pipe_cand : assert (!valid_q[0] || cand_ok);
        sort_pipe_rank : assert (!valid_q[Stages-2] || rank_ok);
        sort_pipe_surv : assert (!valid_q[Last] || surv_ok);
        // the registered comparison matrix, read only when the ranks are not cut
        if ((PART == 0) && (Stages > 2)) begin
          sort_pipe_ahead : assert (!valid_q[Stages-2] || rank_compare_ok);
        end
        for (int unsigned k = 0; k < Stages; k++) begin
          assert (!valid_q[k] || ((list_q[k] != '0) && (list_q[k] <= LIST_W'(LMAX))));
          for (int unsigned c = 0; c < NumCand; c++) begin
            assert (!valid_q[k] || narrow(pm_q[k][c]));
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (valid_o && (list_q[Last] == LIST_W'(LMAX)) && (inf_q[Last] == '0) &&
             (pm_q[Last][0] == pm_q[Last][NumCand-1]));
      cover (valid_o && (list_q[Last] == LIST_W'(1)) && (sel_o[0] == CandW'(NumCand - 1)));
    end
  end
`else
  sort_compare_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_sort.s1_valid_q |-> compare_ok)
  else $error("%m: comparison matrix differs from the key order");
  sort_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_sort.rank_valid |-> count_ok)
  else $error("%m: rank is not the number of candidates ahead");
  sort_rank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_sort.rank_valid |-> rank_compare_ok && rank_once_ok && rank_order_ok && rank_finite_ok &&
    rank_tail_ok)
  else $error("%m: ranks are not a permutation in key order");
  sort_pipe_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_o == valid_q[Last]))
  else $error("%m: sorter valid pipeline out of step");
  sort_pipe_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!valid_q[0] || cand_ok) && (!valid_q[Stages-2] || rank_ok) && (!valid_q[Last] || surv_ok))
  else $error("%m: sorter stage registers differ from the input copy");
  sort_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##Stages valid_o)
  else $error("%m: sort result not COST_FORK - 1 cycles after its input");
  sort_spurious_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $past(valid_i, Stages))
  else $error("%m: sort result without input");
  sort_distinct_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> distinct_ok)
  else $error("%m: candidate selected twice");
  sort_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> order_ok)
  else $error("%m: survivors out of key order");
  sort_best_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> best_ok)
  else $error("%m: a better candidate was dropped");
  sort_order_next_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> (&order_next_ok))
  else $error("%m: neighbouring survivors out of key order");
  sort_best_each_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> (&best_each_ok))
  else $error("%m: a dropped candidate sorts before the last survivor");
  sort_fields_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> fields_ok)
  else $error("%m: selected flag or metric differs from its candidate");
  sort_finite_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> finite_ok && tail_ok)
  else $error("%m: finite survivors are not the finite candidates, or a tail candidate survived");
  sort_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> idle_ok)
  else $error("%m: slot beyond the list size changed");
`endif

endmodule
