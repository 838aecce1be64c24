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
  localparam int unsigned CAND_W = MAG_W + 1 + IDX_W;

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
  logic  [ LMAX-1:0]            tree_a_wr;
  logic  [ LMAX-1:0]            tree_b_wr;
  logic  [ LMAX-1:0]            tree_c_wr;
  logic  [ LMAX-1:0]            tree_a_en;
  logic  [ LMAX-1:0]            tree_bc_en;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_live
    assign live[lane] = 32'(lane) < (32'(1) << stage_i);
  end

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_tree
    cand_t [A_OUT-1:0] tree_a;
    cand_t [B_OUT-1:0] tree_b;
    cand_t             tree_c;
    logic              tree_a_clk;
    logic              tree_bc_clk;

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

    // clock gates
    assign tree_a_wr[slot]  = tree_a_i && slot_en_i[slot];
    assign tree_b_wr[slot]  = tree_b_i && slot_en_i[slot];
    assign tree_c_wr[slot]  = tree_c_i && slot_en_i[slot];
    assign tree_a_en[slot]  = tree_a_wr[slot];
    assign tree_bc_en[slot] = tree_b_wr[slot] || tree_c_wr[slot];

    gw_clk_gate #(
        .BITS(A_OUT * CAND_W + 1)
    ) u_tree_a_gate (
        .clk_i  (clk_i),
        .en_i   (tree_a_en[slot]),
        .force_i(clk_on_i),
        .clk_o  (tree_a_clk)
    );

    gw_clk_gate #(
        .BITS(B_OUT * CAND_W + IDX_W + MAG_W + 3)
    ) u_tree_bc_gate (
        .clk_i  (clk_i),
        .en_i   (tree_bc_en[slot]),
        .force_i(clk_on_i),
        .clk_o  (tree_bc_clk)
    );

    always_ff @(posedge tree_a_clk) begin
      if (tree_a_wr[slot]) begin
        tree_a_q[slot] <= tree_a;
        odd_a_q[slot]  <= ^hard[slot];
      end
    end

    always_ff @(posedge tree_bc_clk) begin
      if (tree_b_wr[slot]) begin
        tree_b_q[slot] <= tree_b;
        odd_b_q[slot]  <= odd_a_q[slot];
      end
      if (tree_c_wr[slot]) begin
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
  // its hard decision, and its code bits. These arrays collect the registers
  // of every slot for the reads through the survivor map.
  logic  [LMAX-1:0][PAGE_W-1:0] src;
  logic  [LMAX-1:0][ IDX_W-1:0] p;
  logic  [LMAX-1:0][ MAG_W-1:0] mag;
  logic  [LMAX-1:0]             flip;
  logic  [LMAX-1:0]             xp;
  logic  [LMAX-1:0][ LANES-1:0] x;
  logic  [LMAX-1:0][ LANES-1:0] x_d;

  // fork k and its window alpha_k to alpha_(k+2) of every page
  logic  [ IDX_W:0]             k_q;
  logic  [ IDX_W:0]             load_q;
  elem_t [LMAX-1:0][       2:0] window;

  // per parent slot, staged in the middle cycle of the fork
  logic  [LMAX-1:0][ LANES-1:0] mask;
  logic  [LMAX-1:0][  PM_W-1:0] keep_pen;
  logic  [LMAX-1:0][  PM_W-1:0] flip_pen;

  // write enables per slot, and per page for window_q
  logic  [LMAX-1:0]             entry_wr;
  logic  [LMAX-1:0]             step_wr;
  logic  [LMAX-1:0]             prep_wr;
  logic  [LMAX-1:0]             path_en;
  logic  [LMAX-1:0]             stage_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_q    <= '0;
      load_q <= '0;
    end else if (entry_i) begin
      k_q    <= '0;
      load_q <= (IDX_W + 1)'(3);
    end else if (step_i) begin
      k_q    <= k_q + (IDX_W + 1)'(1);
      load_q <= load_q + (IDX_W + 1)'(1);
    end
  end

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_step
    logic  [PAGE_W-1:0]       parent;
    logic                     bit_value;
    logic  [ IDX_W-1:0]       first;
    logic  [PAGE_W-1:0]       src_q;
    logic  [ IDX_W-1:0]       p_q;
    logic  [ MAG_W-1:0]       mag_q;
    logic                     flip_q;
    logic                     xp_q;
    logic  [ LANES-1:0]       x_q;
    logic  [  PM_W-1:0]       pen1_q;
    elem_t [       2:0]       window_q;
    logic  [ LANES-1:0]       mask_q;
    logic  [  PM_W-1:0]       keep_pen_q;
    logic  [  PM_W-1:0]       flip_pen_q;
    spc_fork_t                fork_q;
    logic                     path_clk;
    logic                     stage_clk;

    assign parent    = PAGE_W'(surv_i[slot].parent);
    assign bit_value = surv_i[slot].bit_value;
    assign first     = (pos_q[slot] == '0) ? IDX_W'(1) : '0;
    assign x_d[slot] = x[parent] ^ (bit_value ? mask[parent] : '0);

    // clock gates
    assign entry_wr[slot] = entry_i && slot_en_i[slot];
    assign step_wr[slot]  = step_i && slot_en_i[slot];
    assign prep_wr[slot]  = prep_i && slot_en_i[slot];
    assign path_en[slot]  = entry_wr[slot] || step_wr[slot];
    assign stage_en[slot] = prep_wr[slot];

    gw_clk_gate #(
        .BITS(PAGE_W + IDX_W + MAG_W + 2 + LANES + PM_W + 3 * (MAG_W + 1))
    ) u_path_gate (
        .clk_i  (clk_i),
        .en_i   (path_en[slot]),
        .force_i(clk_on_i),
        .clk_o  (path_clk)
    );

    gw_clk_gate #(
        .BITS(LANES + 2 * PM_W + $bits(spc_fork_t))
    ) u_stage_gate (
        .clk_i  (clk_i),
        .en_i   (stage_en[slot]),
        .force_i(clk_on_i),
        .clk_o  (stage_clk)
    );

    // path state
    always_ff @(posedge path_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        src_q <= PAGE_W'(slot);
      end else if (entry_wr[slot]) begin
        src_q <= PAGE_W'(slot);
      end else if (step_wr[slot]) begin
        src_q <= src[parent];
      end
    end

    always_ff @(posedge path_clk) begin
      if (entry_wr[slot]) begin
        p_q    <= pos_q[slot];
        mag_q  <= mag_p_q[slot];
        flip_q <= odd_q[slot];
        xp_q   <= hard_p_q[slot] ^ odd_q[slot];
        x_q    <= hard[slot] ^ (odd_q[slot] ? LANES'(1) << pos_q[slot] : '0);
        pen1_q <= spc_pen(split(node_llr_i[slot][first]).mag, mag_p_q[slot], odd_q[slot]);
      end else if (step_wr[slot]) begin
        p_q    <= p[parent];
        mag_q  <= mag[parent];
        flip_q <= flip[parent] ^ bit_value;
        xp_q   <= xp[parent] ^ bit_value;
        x_q    <= x_d[slot];
        pen1_q <= bit_value ? flip_pen[parent] : keep_pen[parent];
      end
    end

    // window of the page of this slot
    always_ff @(posedge path_clk) begin
      if (entry_wr[slot]) begin
        for (int unsigned pos = 0; pos < 3; pos++) begin
          window_q[pos] <= split(node_llr_i[slot][pos]);
        end
      end else if (step_wr[slot]) begin
        window_q[0] <= window_q[1];
        window_q[1] <= window_q[2];
        window_q[2] <= split(node_llr_i[slot][IDX_W'(load_q)]);
      end
    end

    // Fork k decides position k below p and k + 1 from p on. The penalties of
    // fork k + 1 are formed in its middle cycle for both bits a child can take
    // from this parent, so the survivor cycle only selects.
    always_ff @(posedge stage_clk) begin
      logic              high;
      logic              next_high;
      logic  [IDX_W-1:0] position;
      elem_t [      2:0] page;
      if (prep_wr[slot]) begin
        page      = window[src_q];
        high      = (IDX_W + 1)'(p_q) <= k_q;
        next_high = (IDX_W + 1)'(p_q) <= k_q + (IDX_W + 1)'(1);
        position  = high ? IDX_W'(k_q + (IDX_W + 1)'(1)) : IDX_W'(k_q);

        mask_q <= (LANES'(1) << position) | (LANES'(1) << p_q);

        fork_q.hard_j <= high ? page[1].sign : page[0].sign;
        fork_q.j_high <= high;
        fork_q.p_low <= (IDX_W + 1)'(p_q) == k_q;
        fork_q.p_high <= (IDX_W + 1)'(p_q) == k_q + (IDX_W + 1)'(1);
        fork_q.xp <= xp_q;

        keep_pen_q <= spc_pen(next_high ? page[2].mag : page[1].mag, mag_q, flip_q);
        flip_pen_q <= spc_pen(next_high ? page[2].mag : page[1].mag, mag_q, !flip_q);
      end
    end

    assign src[slot]      = src_q;
    assign p[slot]        = p_q;
    assign mag[slot]      = mag_q;
    assign flip[slot]     = flip_q;
    assign xp[slot]       = xp_q;
    assign x[slot]        = x_q;
    assign window[slot]   = window_q;
    assign mask[slot]     = mask_q;
    assign keep_pen[slot] = keep_pen_q;
    assign flip_pen[slot] = flip_pen_q;
    assign pen1_o[slot]   = pen1_q;
    assign fork_o[slot]   = fork_q;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_out
    assign charge_o[slot] = odd_q[slot] ? PM_W'(mag_p_q[slot]) : '0;
  end

  assign x_o = x_d;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  `GW_ASSERT_NEVER(entry_step_a, entry_i && (step_i || prep_i), clk_i, rst_ni)
  `GW_ASSERT_NEVER(prep_step_a, prep_i && step_i, clk_i, rst_ni)
  for (genvar slot = 0; slot < LMAX; slot++) begin : g_check
    // p is the least reliable position, so the minus penalty never wraps
    `GW_ASSERT_NEVER(pen_wrap_a, step_wr[slot] && pen1_o[slot][PM_W-1], clk_i, rst_ni)
  end

  // every write of a bank opens its gate
  `GW_ASSERT_NEVER(tree_a_gate_a, |(tree_a_wr & ~tree_a_en), clk_i, rst_ni)
  `GW_ASSERT_NEVER(tree_bc_gate_a, |((tree_b_wr | tree_c_wr) & ~tree_bc_en), clk_i, rst_ni)
  `GW_ASSERT_NEVER(path_gate_a, |((entry_wr | step_wr) & ~path_en), clk_i, rst_ni)
  `GW_ASSERT_NEVER(stage_gate_a, |(prep_wr & ~stage_en), clk_i, rst_ni)

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      tree_a_gate_f : assert (!(|(tree_a_wr & ~tree_a_en)));
      tree_bc_gate_f : assert (!(|((tree_b_wr | tree_c_wr) & ~tree_bc_en)));
      path_gate_f : assert (!(|((entry_wr | step_wr) & ~path_en)));
      stage_gate_f : assert (!(|(prep_wr & ~stage_en)));
    end
  end
`endif

endmodule
