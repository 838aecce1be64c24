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
    input  logic [LIST_W-1:0]                     list_size_i,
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
  localparam int unsigned Stages = COST_FORK - 1;
  localparam int unsigned Last = Stages - 1;

  // --------------------------------------------------------------------------
  // Input copy aligned with the output
  // --------------------------------------------------------------------------

  // Entry k holds the sorter input of k + 1 cycles before.
  logic [ Stages-1:0]                        valid_q;
  logic [ Stages-1:0][ LIST_W-1:0]           list_q;
  logic [ Stages-1:0][NumCand-1:0]           inf_q;
  logic [ Stages-1:0][NumCand-1:0][PM_W-1:0] pm_q;
  logic [ LIST_W-1:0]                        list_last;
  logic [NumCand-1:0]                        inf_last;
  logic [NumCand-1:0][   PM_W-1:0]           pm_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      list_q[0] <= list_size_i;
      inf_q[0]  <= cand_inf_i;
      pm_q[0]   <= cand_pm_i;
    end
    for (int unsigned k = 1; k < Stages; k++) begin
      if (valid_q[k-1]) begin
        list_q[k] <= list_q[k-1];
        inf_q[k]  <= inf_q[k-1];
        pm_q[k]   <= pm_q[k-1];
      end
    end
  end

  assign list_last = list_q[Last];
  assign inf_last  = inf_q[Last];
  assign pm_last   = pm_q[Last];

  // --------------------------------------------------------------------------
  // Reference order
  // --------------------------------------------------------------------------

  // key (infinite flag, metric, candidate index), strictly before
  function automatic logic precedes(input int unsigned a, input int unsigned b);
    if (inf_last[a] != inf_last[b]) return inf_last[b];
    if (pm_last[a] != pm_last[b]) return pm_last[a] < pm_last[b];
    return a < b;
  endfunction

  // Every check is kept per output slot, and per candidate for best, so a
  // proof can take a range of them. Each output is the AND over its vector.
  logic [NumCand-1:0] chosen;
  logic [ LIST_W-1:0] last;
  logic [    CandW:0] finite;
  logic               tail_idle;
  logic [   LMAX-1:0] distinct_slot;
  logic [   LMAX-1:0] order_slot;
  logic [   LMAX-1:0] fields_slot;
  logic [   LMAX-1:0] idle_slot;
  logic [   LMAX-1:0] finite_slot;
  logic [   LMAX-1:0] tail_slot;
  logic [NumCand-1:0] best_cand;

  always_comb begin
    chosen        = '0;
    last          = list_last - LIST_W'(1);
    distinct_slot = '1;
    order_slot    = '1;
    fields_slot   = '1;
    idle_slot     = '1;
    finite_slot   = '1;
    tail_slot     = '1;

    // candidates past twice the list size all idle and last by the key
    finite        = '0;
    tail_idle     = 1'b1;
    for (int unsigned c = 0; c < NumCand; c++) begin
      finite = finite + (CandW + 1)'(!inf_last[c]);
      if (((CandW + 1)'(c) >= (CandW + 1)'(2 * list_last)) &&
          (!inf_last[c] || (pm_last[c] != PM_W'(PM_MAX)))) begin
        tail_idle = 1'b0;
      end
    end

    for (int unsigned r = 0; r < LMAX; r++) begin
      if (LIST_W'(r) < list_last) begin
        chosen[sel_o[r]] = 1'b1;
        if (sel_inf_o[r] != inf_last[sel_o[r]]) fields_slot[r] = 1'b0;
        if (sel_pm_o[r] != pm_last[sel_o[r]]) fields_slot[r] = 1'b0;
        if (sel_inf_o[r] != ((CandW + 1)'(r) >= finite)) finite_slot[r] = 1'b0;
        if (tail_idle && ((CandW + 1)'(sel_o[r]) >= (CandW + 1)'(2 * list_last))) begin
          tail_slot[r] = 1'b0;
        end
        for (int unsigned s = r + 1; s < LMAX; s++) begin
          if ((LIST_W'(s) < list_last) && (sel_o[r] == sel_o[s])) distinct_slot[r] = 1'b0;
          if ((LIST_W'(s) < list_last) && !precedes(32'(sel_o[r]), 32'(sel_o[s]))) begin
            order_slot[r] = 1'b0;
          end
        end
      end else begin
        if (sel_o[r] != CandW'(2 * r)) idle_slot[r] = 1'b0;
        if (!sel_inf_o[r]) idle_slot[r] = 1'b0;
        if (sel_pm_o[r] != pm_last[2*r]) idle_slot[r] = 1'b0;
      end
    end

    // every dropped candidate sorts behind the last survivor
    for (int unsigned c = 0; c < NumCand; c++) begin
      best_cand[c] = chosen[c] || precedes(32'(sel_o[last[CandW-2:0]]), c);
    end
  end

  assign distinct_ok_o = &distinct_slot;
  assign order_ok_o    = &order_slot;
  assign best_ok_o     = &best_cand;
  assign fields_ok_o   = &fields_slot;
  assign idle_ok_o     = &idle_slot;
  assign finite_ok_o   = &finite_slot;
  assign tail_ok_o     = &tail_slot;
  assign latency_ok_o  = (valid_o == valid_q[Last]);

endmodule
