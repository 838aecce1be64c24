// ============================================================================
// gw_path_sort_spec.sv : sorter contract against a delayed input copy
// ============================================================================

module gw_path_sort_spec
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
    input  logic                                  valid_o,
    input  logic [  LMAX-1:0][$clog2(2*LMAX)-1:0] sel_o,
    input  logic [  LMAX-1:0]                     sel_inf_o,
    input  logic [  LMAX-1:0][          PM_W-1:0] sel_pm_o,
    output logic                                  latency_ok_o,
    output logic                                  distinct_ok_o,
    output logic                                  order_ok_o,
    output logic                                  best_ok_o,
    output logic                                  fields_ok_o,
    output logic                                  idle_ok_o,
    output logic                                  finite_ok_o,
    output logic                                  tail_ok_o
);

  localparam int unsigned NumCand = 2 * LMAX;
  localparam int unsigned CandW = $clog2(NumCand);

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
  logic [    CandW:0] finite;
  logic               tail_idle;

  always_comb begin
    chosen        = '0;
    last          = list2_q - 4'd1;
    distinct_ok_o = 1'b1;
    order_ok_o    = 1'b1;
    best_ok_o     = 1'b1;
    fields_ok_o   = 1'b1;
    idle_ok_o     = 1'b1;
    finite_ok_o   = 1'b1;
    tail_ok_o     = 1'b1;

    // candidates past twice the list size all idle and last by the key
    finite        = '0;
    tail_idle     = 1'b1;
    for (int unsigned c = 0; c < NumCand; c++) begin
      finite = finite + (CandW + 1)'(!inf2_q[c]);
      if ((5'(c) >= 5'(2 * list2_q)) && (!inf2_q[c] || (pm2_q[c] != PM_W'(PM_MAX)))) begin
        tail_idle = 1'b0;
      end
    end

    for (int unsigned r = 0; r < LMAX; r++) begin
      if (4'(r) < list2_q) begin
        chosen[sel_o[r]] = 1'b1;
        if (sel_inf_o[r] != inf2_q[sel_o[r]]) fields_ok_o = 1'b0;
        if (sel_pm_o[r] != pm2_q[sel_o[r]]) fields_ok_o = 1'b0;
        if (sel_inf_o[r] != ((CandW + 1)'(r) >= finite)) finite_ok_o = 1'b0;
        if (tail_idle && (5'(sel_o[r]) >= 5'(2 * list2_q))) tail_ok_o = 1'b0;
        for (int unsigned s = r + 1; s < LMAX; s++) begin
          if ((4'(s) < list2_q) && (sel_o[r] == sel_o[s])) distinct_ok_o = 1'b0;
          if ((4'(s) < list2_q) && !precedes(32'(sel_o[r]), 32'(sel_o[s]))) order_ok_o = 1'b0;
        end
      end else begin
        if (sel_o[r] != CandW'(2 * r)) idle_ok_o = 1'b0;
        if (!sel_inf_o[r]) idle_ok_o = 1'b0;
        if (sel_pm_o[r] != pm2_q[2*r]) idle_ok_o = 1'b0;
      end
    end

    // every dropped candidate sorts behind the last survivor
    for (int unsigned c = 0; c < NumCand; c++) begin
      if (!chosen[c] && !precedes(32'(sel_o[last[CandW-2:0]]), c)) best_ok_o = 1'b0;
    end
  end

  assign latency_ok_o = (valid_o == valid2_q);

endmodule
