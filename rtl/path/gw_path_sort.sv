// ============================================================================
// gw_path_sort.sv : pipelined candidate sorter, 2 LMAX to LMAX
// ============================================================================

module gw_path_sort
  import gw_pkg::*;
  import gw_path_pkg::*;
#(
    parameter int unsigned LMAX = gw_cfg_pkg::LMAX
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

  `include "gw_assert.svh"

  localparam int unsigned NumCand = 2 * LMAX;
  localparam int unsigned CandW = $clog2(NumCand);
  localparam int unsigned NumPairs = NumCand * (NumCand - 1) / 2;

  function automatic logic [CandW:0] popcount(input logic [NumCand-1:0] value);
    logic [NumCand-1:0][CandW:0] level;
    for (int i = 0; i < NumCand; i++) begin
      level[i] = (CandW + 1)'(value[i]);
    end
    for (int width = NumCand / 2; width >= 1; width /= 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  // position of pair (i, j), i < j, in the upper triangle
  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    return i * NumCand - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: candidate registers
  // --------------------------------------------------------------------------

  logic                         s1_valid_q;
  logic [ LIST_W-1:0]           s1_list_q;
  logic [NumCand-1:0]           s1_inf_q;
  logic [NumCand-1:0][PM_W-1:0] s1_pm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_list_q <= list_size_i;
      s1_inf_q  <= cand_inf_i;
      s1_pm_q   <= cand_pm_i;
    end
  end

  // --------------------------------------------------------------------------
  // All-pairs comparison
  // --------------------------------------------------------------------------

  // ahead[i][j] is set when candidate i sorts before candidate j by the key
  // (infinite flag, metric, index). Only pairs i < j are compared.
  logic [NumCand-1:0][NumCand-1:0] ahead;

  always_comb begin
    ahead = '0;
    for (int i = 0; i < NumCand; i++) begin
      for (int j = i + 1; j < NumCand; j++) begin
        if (s1_inf_q[i] != s1_inf_q[j]) begin
          ahead[i][j] = s1_inf_q[j];
        end else begin
          ahead[i][j] = (s1_pm_q[i] <= s1_pm_q[j]);
        end
        ahead[j][i] = !ahead[i][j];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Comparison registers
  // --------------------------------------------------------------------------

  // With a fork cost of 4 the comparison matrix is registered before the rank
  // count. Only the upper triangle is held, the lower one is its complement.
  logic                            rank_valid;
  logic [ LIST_W-1:0]              rank_list;
  logic [NumCand-1:0]              rank_inf;
  logic [NumCand-1:0][   PM_W-1:0] rank_pm;
  logic [NumCand-1:0][NumCand-1:0] rank_ahead;

  if (COST_FORK == 4) begin : g_cmp_stage
    logic                          cmp_valid_q;
    logic [  LIST_W-1:0]           cmp_list_q;
    logic [ NumCand-1:0]           cmp_inf_q;
    logic [ NumCand-1:0][PM_W-1:0] cmp_pm_q;
    logic [NumPairs-1:0]           cmp_ahead_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmp_valid_q <= 1'b0;
      end else begin
        cmp_valid_q <= s1_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (s1_valid_q) begin
        cmp_list_q <= s1_list_q;
        cmp_inf_q  <= s1_inf_q;
        cmp_pm_q   <= s1_pm_q;
        for (int i = 0; i < NumCand; i++) begin
          for (int j = i + 1; j < NumCand; j++) begin
            cmp_ahead_q[pair_index(i, j)] <= ahead[i][j];
          end
        end
      end
    end

    always_comb begin
      rank_ahead = '0;
      for (int i = 0; i < NumCand; i++) begin
        for (int j = i + 1; j < NumCand; j++) begin
          rank_ahead[i][j] = cmp_ahead_q[pair_index(i, j)];
          rank_ahead[j][i] = !cmp_ahead_q[pair_index(i, j)];
        end
      end
    end

    assign rank_valid = cmp_valid_q;
    assign rank_list  = cmp_list_q;
    assign rank_inf   = cmp_inf_q;
    assign rank_pm    = cmp_pm_q;
  end else begin : g_cmp_comb
    assign rank_valid = s1_valid_q;
    assign rank_list  = s1_list_q;
    assign rank_inf   = s1_inf_q;
    assign rank_pm    = s1_pm_q;
    assign rank_ahead = ahead;
  end

  // --------------------------------------------------------------------------
  // Rank count and rank select
  // --------------------------------------------------------------------------

  logic [NumCand-1:0][    CandW:0] rank;
  logic [   LMAX-1:0][NumCand-1:0] pick;
  logic [   LMAX-1:0][  CandW-1:0] sel_d;

  // rank is the number of candidates ahead, counted by an adder tree
  always_comb begin
    for (int i = 0; i < NumCand; i++) begin
      logic [NumCand-1:0] beaten_by;
      for (int j = 0; j < NumCand; j++) begin
        beaten_by[j] = (j != i) && rank_ahead[j][i];
      end
      rank[i] = popcount(beaten_by);
    end
  end

  // slots at or above the list size keep their own state
  always_comb begin
    for (int r = 0; r < LMAX; r++) begin
      sel_d[r] = CandW'(2 * r);
      for (int i = 0; i < NumCand; i++) begin
        pick[r][i] = (rank[i] == (CandW + 1)'(r));
      end
      if (LIST_W'(r) < rank_list) begin
        for (int i = 0; i < NumCand; i++) begin
          if (pick[r][i]) sel_d[r] = CandW'(i);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Survivor registers and metric select
  // --------------------------------------------------------------------------

  logic                          s2_valid_q;
  logic [ LIST_W-1:0]            s2_list_q;
  logic [   LMAX-1:0][CandW-1:0] s2_sel_q;
  logic [NumCand-1:0]            s2_inf_q;
  logic [NumCand-1:0][ PM_W-1:0] s2_pm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= rank_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_valid) begin
      s2_list_q <= rank_list;
      s2_sel_q  <= sel_d;
      s2_inf_q  <= rank_inf;
      s2_pm_q   <= rank_pm;
    end
  end

  always_comb begin
    for (int r = 0; r < LMAX; r++) begin
      sel_o[r] = s2_sel_q[r];
      sel_pm_o[r] = s2_pm_q[s2_sel_q[r]];
      if (LIST_W'(r) < s2_list_q) begin
        sel_inf_o[r] = s2_inf_q[s2_sel_q[r]];
      end else begin
        sel_inf_o[r] = 1'b1;
      end
    end
  end

  assign valid_o = s2_valid_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // every rank is held by exactly one candidate
  logic [NumCand-1:0][NumCand-1:0] rank_hit;
  always_comb begin
    for (int r = 0; r < NumCand; r++) begin
      for (int i = 0; i < NumCand; i++) begin
        rank_hit[r][i] = (rank[i] == (CandW + 1)'(r));
      end
    end
  end

  for (genvar r = 0; r < NumCand; r++) begin : g_rank_check
    `GW_ASSERT(rank_unique_a, rank_valid |-> $onehot(rank_hit[r]), clk_i, rst_ni)
  end

  // a candidate survives in at most one slot
  logic [NumCand-1:0][LMAX-1:0] taken;
  always_comb begin
    for (int i = 0; i < NumCand; i++) begin
      for (int r = 0; r < LMAX; r++) begin
        taken[i][r] = (LIST_W'(r) < s2_list_q) && (s2_sel_q[r] == CandW'(i));
      end
    end
  end

  for (genvar i = 0; i < NumCand; i++) begin : g_taken_check
    `GW_ASSERT_ONEHOT0(cand_once_a, taken[i] & {LMAX{s2_valid_q}}, clk_i, rst_ni)
  end

  `GW_ASSERT(list_size_a, valid_i |-> (list_size_i != '0) && (list_size_i <= LIST_W'(LMAX)), clk_i,
             rst_ni)
  `GW_ASSERT(latency_a, valid_i |-> ##(COST_FORK-1) valid_o, clk_i, rst_ni)
`endif

  // The rank and selection trees halve. The comparison stage exists only at a
  // fork cost of 4, and the 32-candidate rank select needs it.
  if ((LMAX > 16) || (LMAX != (1 << $clog2(LMAX)))) begin : g_size_check
    $error("gw_path_sort: LMAX must be 1, 2, 4, 8 or 16");
  end
  if ((COST_FORK != 3) && (COST_FORK != 4)) begin : g_cost_check
    $error("gw_path_sort: COST_FORK must be 3 or 4");
  end
  if ((LMAX == 16) && (COST_FORK != 4)) begin : g_pipe_check
    $error("gw_path_sort: LMAX 16 needs COST_FORK 4");
  end

endmodule
