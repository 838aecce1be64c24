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
    input  logic [       3:0]                     list_size_i,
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

  logic                         valid1_q;
  logic                         valid2_q;
  logic [        3:0]           list1_q;
  logic [        3:0]           list2_q;
  logic [NumCand-1:0]           inf1_q;
  logic [NumCand-1:0]           inf2_q;
  logic [NumCand-1:0][PM_W-1:0] pm1_q;
  logic [NumCand-1:0][PM_W-1:0] pm2_q;

  assign valid1_q = u_spec.valid1_q;
  assign valid2_q = u_spec.valid2_q;
  assign list1_q  = u_spec.list1_q;
  assign list2_q  = u_spec.list2_q;
  assign inf1_q   = u_spec.inf1_q;
  assign inf2_q   = u_spec.inf2_q;
  assign pm1_q    = u_spec.pm1_q;
  assign pm2_q    = u_spec.pm2_q;

  // stage registers against the input copy
  logic pipe1_ok;
  logic pipe2_ok;

  assign pipe1_ok = (u_sort.s1_list_q == list1_q) && (u_sort.s1_inf_q == inf1_q) &&
                    (u_sort.s1_pm_q == pm1_q);
  assign pipe2_ok = (u_sort.s2_list_q == list2_q) && (u_sort.s2_inf_q == inf2_q) &&
                    (u_sort.s2_pm_q == pm2_q);

  // --------------------------------------------------------------------------
  // Rank lemmas on the stage 1 registers
  // --------------------------------------------------------------------------

  function automatic logic precedes1(input int unsigned a, input int unsigned b);
    if (u_sort.s1_inf_q[a] != u_sort.s1_inf_q[b]) return u_sort.s1_inf_q[b];
    if (u_sort.s1_pm_q[a] != u_sort.s1_pm_q[b]) return u_sort.s1_pm_q[a] < u_sort.s1_pm_q[b];
    return a < b;
  endfunction

  logic compare_ok;
  logic count_ok;
  logic rank_once_ok;
  logic rank_order_ok;
  logic rank_finite_ok;
  logic rank_tail_ok;

  always_comb begin
    logic [CandW:0] finite;
    logic           tail_idle;

    compare_ok     = 1'b1;
    count_ok       = 1'b1;
    rank_once_ok   = 1'b1;
    rank_order_ok  = 1'b1;
    rank_finite_ok = 1'b1;
    rank_tail_ok   = 1'b1;

    finite         = '0;
    tail_idle      = 1'b1;
    for (int unsigned c = 0; c < NumCand; c++) begin
      finite = finite + (CandW + 1)'(!u_sort.s1_inf_q[c]);
      if ((5'(c) >= 5'(2 * u_sort.s1_list_q)) &&
          (!u_sort.s1_inf_q[c] || (u_sort.s1_pm_q[c] != PM_W'(PM_MAX)))) begin
        tail_idle = 1'b0;
      end
    end

    for (int unsigned i = 0; i < NumCand; i++) begin
      int unsigned ahead_count;
      ahead_count = 0;
      for (int unsigned j = 0; j < NumCand; j++) begin
        if (i != j) begin
          if (u_sort.ahead[j][i]) ahead_count++;
          if (u_sort.ahead[i][j] != precedes1(i, j)) compare_ok = 1'b0;
          if (precedes1(i, j) != (u_sort.rank[i] < u_sort.rank[j])) rank_order_ok = 1'b0;
        end
      end
      if (32'(u_sort.rank[i]) != ahead_count) count_ok = 1'b0;
      if ((u_sort.rank[i] < finite) != !u_sort.s1_inf_q[i]) rank_finite_ok = 1'b0;
      if (tail_idle && (5'(i) >= 5'(2 * u_sort.s1_list_q)) &&
          (u_sort.rank[i] < (CandW + 1)'(2 * u_sort.s1_list_q))) begin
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
    if (valid_i) assume ((list_size_i != '0) && (list_size_i <= 4'(LMAX)));
    for (int unsigned c = 0; c < NumCand; c++) begin
      assume (narrow(cand_pm_i[c]));
    end
  end

  // PART selects the whole proof (0) or one step of the full-size
  // decomposition: the comparison matrix (1), the rank count on a free
  // comparison matrix (2) and the rank select on free ranks (3). CHECKS
  // keeps every sorter property (0), all but order and best (1), order (2)
  // or best (3). The induction step of all of them together takes more than
  // twice as long as any one part, so the rank select proof is split.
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
      end
    end

    // Tie the pipeline to the input copy, so that induction closes in one step.
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        sort_pipe_valid : assert (u_sort.s1_valid_q == valid1_q);
        sort_pipe_data1 : assert (!valid1_q || pipe1_ok);
        sort_pipe_data2 : assert (!valid2_q || pipe2_ok);
        sort_pipe_list1 : assert (!valid1_q || ((list1_q != '0) && (list1_q <= 4'(LMAX))));
        sort_pipe_list2 : assert (!valid2_q || ((list2_q != '0) && (list2_q <= 4'(LMAX))));
        for (int unsigned c = 0; c < NumCand; c++) begin
          assert (!valid1_q || narrow(pm1_q[c]));
          assert (!valid2_q || narrow(pm2_q[c]));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (valid_o && (list2_q == 4'(LMAX)) && (inf2_q == '0) && (pm2_q[0] == pm2_q[NumCand-1]));
      cover (valid_o && (list2_q == 4'd1) && (sel_o[0] == CandW'(NumCand - 1)));
    end
  end
`else
  sort_compare_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_sort.s1_valid_q |-> compare_ok)
  else $error("%m: comparison matrix differs from the key order");
  sort_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_sort.s1_valid_q |-> count_ok)
  else $error("%m: rank is not the number of candidates ahead");
  sort_rank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_sort.s1_valid_q |-> rank_once_ok && rank_order_ok && rank_finite_ok && rank_tail_ok)
  else $error("%m: ranks are not a permutation in key order");
  sort_pipe_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_o == valid2_q))
  else $error("%m: sorter valid pipeline out of step");
  sort_pipe_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!valid1_q || pipe1_ok) && (!valid2_q || pipe2_ok))
  else $error("%m: sorter stage registers differ from the input copy");
  sort_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##2 valid_o)
  else $error("%m: sort result not two cycles after its input");
  sort_spurious_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $past(valid_i, 2))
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
