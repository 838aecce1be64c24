// ============================================================================
// gw_path_sort_formal.sv : sorter rank-select proof harness
// ============================================================================

module gw_path_sort_formal
  import gw_pkg::*;
#(
    parameter int unsigned LMAX = 4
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
  // Input copy aligned with the output
  // --------------------------------------------------------------------------

  logic                         valid1_q;
  logic                         valid2_q;
  logic [        3:0]           list1_q;
  logic [        3:0]           list2_q;
  logic [NumCand-1:0]           inf1_q;
  logic [NumCand-1:0]           inf2_q;
  logic [NumCand-1:0][PM_W-1:0] pm1_q;
  logic [NumCand-1:0][PM_W-1:0] pm2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
    end else begin
      valid1_q <= valid_i;
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      list1_q <= list_size_i;
      inf1_q  <= cand_inf_i;
      pm1_q   <= cand_pm_i;
    end
    if (valid1_q) begin
      list2_q <= list1_q;
      inf2_q  <= inf1_q;
      pm2_q   <= pm1_q;
    end
  end

  // --------------------------------------------------------------------------
  // Reference order
  // --------------------------------------------------------------------------

  // key (infinite flag, metric, candidate index), strictly before
  function automatic logic precedes(input int unsigned a, input int unsigned b);
    if (inf2_q[a] != inf2_q[b]) return inf2_q[b];
    if (pm2_q[a] != pm2_q[b]) return pm2_q[a] < pm2_q[b];
    return a < b;
  endfunction

  logic [NumCand-1:0] chosen;
  logic [        3:0] last;
  logic               distinct_ok;
  logic               order_ok;
  logic               best_ok;
  logic               fields_ok;
  logic               idle_ok;

  always_comb begin
    chosen      = '0;
    last        = list2_q - 4'd1;
    distinct_ok = 1'b1;
    order_ok    = 1'b1;
    best_ok     = 1'b1;
    fields_ok   = 1'b1;
    idle_ok     = 1'b1;

    // the modulo only keeps the index of the last slot in range, r + 1 < L guards it
    for (int unsigned r = 0; r < LMAX; r++) begin
      if (4'(r) < list2_q) begin
        chosen[sel_o[r]] = 1'b1;
        if ((4'(r + 1) < list2_q) && !precedes(32'(sel_o[r]), 32'(sel_o[(r+1)%LMAX]))) begin
          order_ok = 1'b0;
        end
        if (sel_inf_o[r] != inf2_q[sel_o[r]]) fields_ok = 1'b0;
        if (sel_pm_o[r] != pm2_q[sel_o[r]]) fields_ok = 1'b0;
        for (int unsigned s = r + 1; s < LMAX; s++) begin
          if ((4'(s) < list2_q) && (sel_o[r] == sel_o[s])) distinct_ok = 1'b0;
        end
      end else begin
        if (sel_o[r] != CandW'(2 * r)) idle_ok = 1'b0;
        if (!sel_inf_o[r]) idle_ok = 1'b0;
        if (sel_pm_o[r] != pm2_q[2*r]) idle_ok = 1'b0;
      end
    end

    // every dropped candidate sorts behind the last survivor
    for (int unsigned c = 0; c < NumCand; c++) begin
      if (!chosen[c] && !precedes(32'(sel_o[last[CandW-2:0]]), c)) best_ok = 1'b0;
    end
  end

  // stage registers against the input copy
  logic pipe1_ok;
  logic pipe2_ok;

  assign pipe1_ok = (u_sort.s1_list_q == list1_q) && (u_sort.s1_inf_q == inf1_q) &&
                    (u_sort.s1_pm_q == pm1_q);
  assign pipe2_ok = (u_sort.s2_list_q == list2_q) && (u_sort.s2_inf_q == inf2_q) &&
                    (u_sort.s2_pm_q == pm2_q);

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (valid_i) assume ((list_size_i != '0) && (list_size_i <= 4'(LMAX)));
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      sort_latency : assert (valid_o == valid2_q);
      sort_distinct : assert (!valid_o || distinct_ok);
      sort_order : assert (!valid_o || order_ok);
      sort_best : assert (!valid_o || best_ok);
      sort_fields : assert (!valid_o || fields_ok);
      sort_idle : assert (!valid_o || idle_ok);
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
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (valid_o && (list2_q == 4'(LMAX)) && (inf2_q == '0) && (pm2_q[0] == pm2_q[NumCand-1]));
      cover (valid_o && (list2_q == 4'd1) && (sel_o[0] == CandW'(NumCand - 1)));
    end
  end
`else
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
  sort_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> idle_ok)
  else $error("%m: slot beyond the list size changed");
`endif

endmodule
