// ============================================================================
// gw_path_sort_formal.sv : sorter rank-select proof harness
// ============================================================================

module gw_path_sort_formal
  import gw_pkg::*;
#(
    parameter int unsigned LMAX     = 4,
    parameter int unsigned PART     = 0,
    parameter int unsigned METRIC_W = PM_W,
    parameter int unsigned CHECKS   = 0,
    parameter int unsigned FIRST    = 0,
    parameter int unsigned LAST     = 2 * LMAX - 1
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

  // key (infinite flag, metric, candidate index), a strictly before b
  function automatic logic precedes_key(input logic inf_a, input logic inf_b,
                                        input logic [PM_W-1:0] pm_a, input logic [PM_W-1:0] pm_b,
                                        input logic index_below);
    if (inf_a != inf_b) return inf_b;
    if (pm_a != pm_b) return pm_a < pm_b;
    return index_below;
  endfunction

  // The lemmas are built from one signal per pair and per rank in generate
  // loops, because a single process holding all of them took the Yosys proc
  // passes about two minutes at LMAX 16.
  logic [NumCand-1:0][NumCand-1:0] compare_bad;
  logic [NumCand-1:0][NumCand-1:0] rank_compare_bad;
  logic [NumCand-1:0][NumCand-1:0] rank_order_bad;
  logic [NumCand-1:0]              count_bad;
  logic [NumCand-1:0]              rank_once_bad;
  logic [NumCand-1:0]              rank_finite_bad;
  logic [NumCand-1:0]              rank_tail_bad;
  logic [NumCand-1:0]              tail_cand;
  logic [NumCand-1:0]              tail_busy;
  logic [    CandW:0]              finite;

  always_comb begin
    finite = '0;
    for (int unsigned c = 0; c < NumCand; c++) begin
      finite = finite + (CandW + 1)'(!u_sort.rank_inf[c]);
    end
  end

  for (genvar i = 0; i < NumCand; i++) begin : g_cand
    logic [NumCand-1:0] holder;
    logic [   CandW:0] ahead_count;

    for (genvar j = 0; j < NumCand; j++) begin : g_pair
      if (i == j) begin : g_self
        assign compare_bad[i][j]      = 1'b0;
        assign rank_compare_bad[i][j] = 1'b0;
        assign rank_order_bad[i][j]   = 1'b0;
      end else begin : g_other
        logic cand_before;
        logic rank_before;

        assign cand_before = precedes_key(
            u_sort.s1_inf_q[i], u_sort.s1_inf_q[j], u_sort.s1_pm_q[i], u_sort.s1_pm_q[j], i < j
        );
        assign rank_before = precedes_key(
            u_sort.rank_inf[i], u_sort.rank_inf[j], u_sort.rank_pm[i], u_sort.rank_pm[j], i < j
        );
        assign compare_bad[i][j] = (u_sort.ahead[i][j] != cand_before);
        assign rank_compare_bad[i][j] = (u_sort.rank_ahead[i][j] != rank_before);
        // pairs with j below i follow, since the key order is strict and total
        // and the ranks are distinct
        assign rank_order_bad[i][j] = (i < j) && (rank_before != (u_sort.rank[i] < u_sort.rank[j]));
      end

      // candidate j holds rank i
      assign holder[j] = (u_sort.rank[j] == (CandW + 1)'(i));
    end

    always_comb begin
      ahead_count = '0;
      for (int unsigned j = 0; j < NumCand; j++) begin
        if (j != i) ahead_count = ahead_count + (CandW + 1)'(u_sort.rank_ahead[j][i]);
      end
    end

    assign count_bad[i] = (u_sort.rank[i] != ahead_count);
    assign rank_once_bad[i] = (holder == '0) || ((holder & (holder - 1'b1)) != '0);
    assign rank_finite_bad[i] = ((u_sort.rank[i] < finite) != !u_sort.rank_inf[i]);

    // candidates from 2L up, which must all be idle and last by the key
    assign tail_cand[i] = ((CandW + 1)'(i) >= (CandW + 1)'(2 * u_sort.rank_list));
    assign tail_busy[i] = tail_cand[i] && (!u_sort.rank_inf[i] ||
                                           (u_sort.rank_pm[i] != PM_W'(PM_MAX)));
    assign rank_tail_bad[i] = (tail_busy == '0) && tail_cand[i] &&
        (u_sort.rank[i] < (CandW + 1)'(2 * u_sort.rank_list));
  end

  logic compare_ok;
  logic rank_compare_ok;
  logic count_ok;
  logic rank_once_ok;
  logic rank_order_ok;
  logic rank_finite_ok;
  logic rank_tail_ok;

  assign compare_ok      = (compare_bad == '0);
  assign rank_compare_ok = (rank_compare_bad == '0);
  assign count_ok        = (count_bad == '0);
  assign rank_once_ok    = (rank_once_bad == '0);
  assign rank_order_ok   = (rank_order_bad == '0);
  assign rank_finite_ok  = (rank_finite_bad == '0);
  assign rank_tail_ok    = (rank_tail_bad == '0);

  // --------------------------------------------------------------------------
  // Checks over a lane range
  // --------------------------------------------------------------------------

  // The key is a strict total order, so survivors in order between
  // neighbouring slots are in order between any two.
  function automatic logic precedes_out(input int unsigned a, input int unsigned b);
    if (inf_q[Last][a] != inf_q[Last][b]) return inf_q[Last][b];
    if (pm_q[Last][a] != pm_q[Last][b]) return pm_q[Last][a] < pm_q[Last][b];
    return a < b;
  endfunction

  logic [LMAX-1:0] order_next_ok;

  always_comb begin
    order_next_ok = '1;
    for (int unsigned r = 0; r + 1 < LMAX; r++) begin
      if ((LIST_W'(r + 1) < list_q[Last]) && !precedes_out(32'(sel_o[r]), 32'(sel_o[r+1]))) begin
        order_next_ok[r] = 1'b0;
      end
    end
  end

  // slots FIRST to LAST, or candidates FIRST to LAST for best
  logic distinct_part;
  logic fields_part;
  logic idle_part;
  logic finite_part;
  logic tail_part;
  logic order_part;
  logic order_next_part;
  logic best_part;

  always_comb begin
    distinct_part   = 1'b1;
    fields_part     = 1'b1;
    idle_part       = 1'b1;
    finite_part     = 1'b1;
    tail_part       = 1'b1;
    order_part      = 1'b1;
    order_next_part = 1'b1;
    best_part       = 1'b1;
    for (int unsigned r = FIRST; (r <= LAST) && (r < LMAX); r++) begin
      distinct_part   = distinct_part && u_spec.distinct_slot[r];
      fields_part     = fields_part && u_spec.fields_slot[r];
      idle_part       = idle_part && u_spec.idle_slot[r];
      finite_part     = finite_part && u_spec.finite_slot[r];
      tail_part       = tail_part && u_spec.tail_slot[r];
      order_part      = order_part && u_spec.order_slot[r];
      order_next_part = order_next_part && order_next_ok[r];
    end
    for (int unsigned c = FIRST; (c <= LAST) && (c < NumCand); c++) begin
      best_part = best_part && u_spec.best_cand[c];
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
  // keeps every sorter property (0), all but order and best (1), order (2),
  // best (3) or order between neighbouring slots (4). FIRST and LAST narrow
  // the checks to a range of slots, or of candidates for best, so that the
  // 32-to-16 rank select can be proven in parts.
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

    // The checks are combinational, so each one reads the cycle it is checked
    // in. A clocked check reads the cycle before and costs the induction one
    // more unrolled step of the rank select.
    always_comb begin
      if (rst_ni) begin
        if (CHECKS <= 1) begin
          sort_latency : assert (latency_ok);
          sort_distinct : assert (!valid_o || distinct_part);
          sort_fields : assert (!valid_o || fields_part);
          sort_idle : assert (!valid_o || idle_part);
          sort_finite : assert (!valid_o || finite_part);
          sort_tail : assert (!valid_o || tail_part);
        end
        if ((CHECKS == 0) || (CHECKS == 2)) sort_order : assert (!valid_o || order_part);
        if ((CHECKS == 0) || (CHECKS == 3)) sort_best : assert (!valid_o || best_part);
        if (CHECKS == 4) sort_order_next : assert (!valid_o || order_next_part);
      end
    end

    // Tie the pipeline to the input copy, so that induction closes in one step.
    always_comb begin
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
