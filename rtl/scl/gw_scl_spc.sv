// ============================================================================
// gw_scl_spc.sv : single-parity-check node penalties and code bits
// ============================================================================

module gw_scl_spc
  import gw_pkg::*;
#(
    parameter  int unsigned LANES  = 64,
    parameter  int unsigned LMAX   = 8,
    localparam int unsigned PAGE_W = (LMAX > 1) ? $clog2(LMAX) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // slots of the running attempt, and CTRL bit 5
    input logic [LMAX-1:0] slot_en_i,
    input logic            clk_on_i,

    input logic [  LMAX-1:0][LANES-1:0][LLR_W-1:0] node_llr_i,
    input logic [NLOG_W-1:0]                       stage_i,

    // entry cycles, then the middle and survivor cycle of every fork
    input logic tree_a_i,
    input logic tree_b_i,
    input logic tree_c_i,
    input logic entry_i,
    input logic prep_i,
    input logic step_i,

    input surv_t [LMAX-1:0] surv_i,

    output logic      [LMAX-1:0][ PM_W-1:0] charge_o,
    output logic      [LMAX-1:0][ PM_W-1:0] pen1_o,
    output logic      [LMAX-1:0][LANES-1:0] x_o,
    output spc_fork_t [LMAX-1:0]            fork_o
);

  `include "gw_assert.svh"

  localparam int unsigned MAG_W = LLR_W - 1;
  localparam int unsigned IDX_W = $clog2(LANES);
  localparam int unsigned A_OUT = (LANES >= 4) ? LANES / 4 : 1;
  localparam int unsigned B_OUT = (A_OUT >= 4) ? A_OUT / 4 : 1;

  typedef struct packed {
    logic [MAG_W-1:0] mag;
    logic             sign;
    logic [IDX_W-1:0] idx;
  } cand_t;

  // magnitude and sign of one LLR
  typedef struct packed {
    logic             sign;
    logic [MAG_W-1:0] mag;
  } elem_t;

  function automatic elem_t split(input logic [LLR_W-1:0] value);
    elem_t elem;
    elem.sign = value[LLR_W-1];
    elem.mag  = value[LLR_W-1] ? MAG_W'(-value) : MAG_W'(value);
    return elem;
  endfunction

  // the higher position wins only when strictly smaller, so ties go low
  function automatic cand_t pick(input cand_t low, input cand_t high);
    return (high.mag < low.mag) ? high : low;
  endfunction

  function automatic logic [PM_W-1:0] spc_pen(input logic [MAG_W-1:0] mag_j,
                                              input logic [MAG_W-1:0] mag_p, input logic minus);
    return minus ? PM_W'(mag_j) - PM_W'(mag_p) : PM_W'(mag_j) + PM_W'(mag_p);
  endfunction

  // --------------------------------------------------------------------------
  // Minimum tree, four to one per entry cycle
  // --------------------------------------------------------------------------

  logic  [ LMAX-1:0][LANES-1:0] hard;
  logic  [LANES-1:0]            live;
  cand_t [ LMAX-1:0][A_OUT-1:0] tree_a_q;
  cand_t [ LMAX-1:0][B_OUT-1:0] tree_b_q;
  logic  [ LMAX-1:0]            odd_a_q;
  logic  [ LMAX-1:0]            odd_b_q;
  logic  [ LMAX-1:0]            odd_q;
  logic  [ LMAX-1:0][IDX_W-1:0] pos_q;
  logic  [ LMAX-1:0][MAG_W-1:0] mag_p_q;
  logic  [ LMAX-1:0]            hard_p_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_live
    assign live[lane] = 32'(lane) < (32'(1) << stage_i);
  end

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_tree
    cand_t [A_OUT-1:0] tree_a;
    cand_t [B_OUT-1:0] tree_b;
    cand_t             tree_c;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_hard
      assign hard[slot][lane] = node_llr_i[slot][lane][LLR_W-1];
    end

    always_comb begin
      cand_t [LANES-1:0] level;
      elem_t             elem;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        elem             = split(node_llr_i[slot][lane]);
        level[lane].mag  = live[lane] ? elem.mag : {MAG_W{1'b1}};
        level[lane].sign = elem.sign;
        level[lane].idx  = IDX_W'(lane);
      end
      for (int unsigned width = LANES / 2; width >= A_OUT; width /= 2) begin
        for (int unsigned lane = 0; lane < width; lane++) begin
          level[lane] = pick(level[2*lane], level[2*lane+1]);
        end
      end
      tree_a = level[A_OUT-1:0];
    end

    always_comb begin
      cand_t [A_OUT-1:0] level;
      level = tree_a_q[slot];
      for (int unsigned width = A_OUT / 2; width >= B_OUT; width /= 2) begin
        for (int unsigned lane = 0; lane < width; lane++) begin
          level[lane] = pick(level[2*lane], level[2*lane+1]);
        end
      end
      tree_b = level[B_OUT-1:0];
    end

    always_comb begin
      cand_t [B_OUT-1:0] level;
      level = tree_b_q[slot];
      for (int unsigned width = B_OUT / 2; width >= 1; width /= 2) begin
        for (int unsigned lane = 0; lane < width; lane++) begin
          level[lane] = pick(level[2*lane], level[2*lane+1]);
        end
      end
      tree_c = level[0];
    end

    always_ff @(posedge clk_i) begin
      if (tree_a_i) begin
        tree_a_q[slot] <= tree_a;
        odd_a_q[slot]  <= ^hard[slot];
      end
      if (tree_b_i) begin
        tree_b_q[slot] <= tree_b;
        odd_b_q[slot]  <= odd_a_q[slot];
      end
      if (tree_c_i) begin
        pos_q[slot]    <= tree_c.idx;
        mag_p_q[slot]  <= tree_c.mag;
        hard_p_q[slot] <= tree_c.sign;
        odd_q[slot]    <= odd_b_q[slot];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Path state, copied with the survivor map
  // --------------------------------------------------------------------------

  // Every slot names the page that holds its ancestor's node LLRs, its parity
  // position p with abs(alpha_p), the current x_p, whether x_p differs from
  // its hard decision, and its code bits.
  logic      [LMAX-1:0][PAGE_W-1:0] src_q;
  logic      [LMAX-1:0][ IDX_W-1:0] p_q;
  logic      [LMAX-1:0][ MAG_W-1:0] mag_q;
  logic      [LMAX-1:0]             flip_q;
  logic      [LMAX-1:0]             xp_q;
  logic      [LMAX-1:0][ LANES-1:0] x_q;
  logic      [LMAX-1:0][ LANES-1:0] x_d;
  logic      [LMAX-1:0][  PM_W-1:0] pen1_q;

  // fork k and its window alpha_k to alpha_(k+2) of every page
  logic      [ IDX_W:0]             k_q;
  logic      [ IDX_W:0]             load_q;
  elem_t     [LMAX-1:0][       2:0] window_q;

  // per parent slot, staged in the middle cycle of the fork
  logic      [LMAX-1:0][ LANES-1:0] mask_q;
  logic      [LMAX-1:0][  PM_W-1:0] keep_pen_q;
  logic      [LMAX-1:0][  PM_W-1:0] flip_pen_q;
  spc_fork_t [LMAX-1:0]             fork_q;

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_step
    logic [PAGE_W-1:0] parent;
    logic              bit_value;

    assign parent    = PAGE_W'(surv_i[slot].parent);
    assign bit_value = surv_i[slot].bit_value;
    assign x_d[slot] = x_q[parent] ^ (bit_value ? mask_q[parent] : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_q    <= '0;
      load_q <= '0;
      for (int unsigned slot = 0; slot < LMAX; slot++) begin
        src_q[slot] <= PAGE_W'(slot);
      end
    end else if (entry_i) begin
      k_q    <= '0;
      load_q <= (IDX_W + 1)'(3);
      for (int unsigned slot = 0; slot < LMAX; slot++) begin
        src_q[slot] <= PAGE_W'(slot);
      end
    end else if (step_i) begin
      k_q    <= k_q + (IDX_W + 1)'(1);
      load_q <= load_q + (IDX_W + 1)'(1);
      for (int unsigned slot = 0; slot < LMAX; slot++) begin
        src_q[slot] <= src_q[PAGE_W'(surv_i[slot].parent)];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    logic [PAGE_W-1:0] parent;
    logic [ IDX_W-1:0] first;
    if (entry_i) begin
      for (int unsigned slot = 0; slot < LMAX; slot++) begin
        first = (pos_q[slot] == '0) ? IDX_W'(1) : '0;
        p_q[slot]    <= pos_q[slot];
        mag_q[slot]  <= mag_p_q[slot];
        flip_q[slot] <= odd_q[slot];
        xp_q[slot]   <= hard_p_q[slot] ^ odd_q[slot];
        x_q[slot]    <= hard[slot] ^ (odd_q[slot] ? LANES'(1) << pos_q[slot] : '0);
        pen1_q[slot] <= spc_pen(split(node_llr_i[slot][first]).mag, mag_p_q[slot], odd_q[slot]);
        for (int unsigned pos = 0; pos < 3; pos++) begin
          window_q[slot][pos] <= split(node_llr_i[slot][pos]);
        end
      end
    end else if (step_i) begin
      for (int unsigned slot = 0; slot < LMAX; slot++) begin
        parent = PAGE_W'(surv_i[slot].parent);
        p_q[slot]    <= p_q[parent];
        mag_q[slot]  <= mag_q[parent];
        flip_q[slot] <= flip_q[parent] ^ surv_i[slot].bit_value;
        xp_q[slot]   <= xp_q[parent] ^ surv_i[slot].bit_value;
        x_q[slot]    <= x_d[slot];
        pen1_q[slot] <= surv_i[slot].bit_value ? flip_pen_q[parent] : keep_pen_q[parent];
      end
      for (int unsigned page = 0; page < LMAX; page++) begin
        window_q[page][0] <= window_q[page][1];
        window_q[page][1] <= window_q[page][2];
        window_q[page][2] <= split(node_llr_i[page][IDX_W'(load_q)]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Middle cycle of fork k
  // --------------------------------------------------------------------------

  // Fork k decides position k below p and k + 1 from p on. The penalties of
  // fork k + 1 are formed here for both bits a child can take from this
  // parent, so the survivor cycle only selects.
  always_ff @(posedge clk_i) begin
    logic              high;
    logic              next_high;
    logic  [IDX_W-1:0] position;
    elem_t [      2:0] window;
    if (prep_i) begin
      for (int unsigned slot = 0; slot < LMAX; slot++) begin
        window    = window_q[src_q[slot]];
        high      = (IDX_W + 1)'(p_q[slot]) <= k_q;
        next_high = (IDX_W + 1)'(p_q[slot]) <= k_q + (IDX_W + 1)'(1);
        position  = high ? IDX_W'(k_q + (IDX_W + 1)'(1)) : IDX_W'(k_q);

        mask_q[slot] <= (LANES'(1) << position) | (LANES'(1) << p_q[slot]);

        fork_q[slot].hard_j <= high ? window[1].sign : window[0].sign;
        fork_q[slot].j_high <= high;
        fork_q[slot].p_low <= (IDX_W + 1)'(p_q[slot]) == k_q;
        fork_q[slot].p_high <= (IDX_W + 1)'(p_q[slot]) == k_q + (IDX_W + 1)'(1);
        fork_q[slot].xp <= xp_q[slot];

        keep_pen_q[slot] <= spc_pen(
            next_high ? window[2].mag : window[1].mag, mag_q[slot], flip_q[slot]
        );
        flip_pen_q[slot] <= spc_pen(
            next_high ? window[2].mag : window[1].mag, mag_q[slot], !flip_q[slot]
        );
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_out
    assign charge_o[slot] = odd_q[slot] ? PM_W'(mag_p_q[slot]) : '0;
  end

  assign pen1_o = pen1_q;
  assign x_o    = x_d;
  assign fork_o = fork_q;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  `GW_ASSERT_NEVER(entry_step_a, entry_i && (step_i || prep_i), clk_i, rst_ni)
  `GW_ASSERT_NEVER(prep_step_a, prep_i && step_i, clk_i, rst_ni)
  for (genvar slot = 0; slot < LMAX; slot++) begin : g_check
    // p is the least reliable position, so the minus penalty never wraps
    `GW_ASSERT_NEVER(pen_wrap_a, step_i && pen1_q[slot][PM_W-1], clk_i, rst_ni)
  end

endmodule
