// ============================================================================
// gw_scl_node.sv : leaf and node penalty units, node partial sums
// ============================================================================

module gw_scl_node
  import gw_pkg::*;
  import gw_scl_pkg::*;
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
    input logic            start_i,

    input op_kind_e                                  kind_i,
    input leaf_e                                     leaf_type_i,
    input logic                                      leaf_value_i,
    input logic     [LMAX-1:0][LANES-1:0][LLR_W-1:0] node_llr_i,

    input logic sum_load_i,
    input logic sum_hold_i,
    input logic r1_first_i,
    input logic r1_elem_i,
    input logic pen_sum_i,
    input logic pen_fork_i,

    input logic  [LMAX-1:0] pc_bit_i,
    input logic             surv_valid_i,
    input surv_t [LMAX-1:0] surv_i,

    output logic [LMAX-1:0][ PM_W-1:0] pen0_o,
    output logic [LMAX-1:0][ PM_W-1:0] pen1_o,
    output logic [LMAX-1:0]            mismatch_o,
    output logic [LMAX-1:0][LANES-1:0] beta_o
);

  `include "gw_assert.svh"

  localparam int unsigned MAG_W = LLR_W - 1;
  localparam int unsigned PARTS = (LANES >= 4) ? 4 : 1;
  localparam int unsigned PART_LANES = LANES / PARTS;
  localparam int unsigned PART_W = MAG_W + $clog2(PART_LANES) + 1;
  localparam int unsigned TOTAL_W = PART_W + $clog2(PARTS) + 1;
  localparam int unsigned ELEM_AW = $clog2(LANES);

  typedef logic [LMAX-1:0][PM_W-1:0] pens_t;

  function automatic logic [PM_W-1:0] saturate(input logic [TOTAL_W-1:0] value);
    return ({1'b0, value} > (TOTAL_W + 1)'(PM_MAX)) ? PM_W'(PM_MAX) : PM_W'(value);
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(input logic [LLR_W-1:0] value);
    return value[LLR_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Leaf penalties
  // ---------------------------------------------------------------------------

  // A known leaf of value v gives the charge of v in both penalties, so the
  // path manager adds it whichever bit it picks. The flips only invert the
  // sign that selects the magnitude, which keeps them off the adder path.
  pens_t leaf_pen0;
  pens_t leaf_pen1;
  logic  known;
  logic  flip0;
  logic  flip1;

  assign known = (leaf_type_i == LEAF_KNOWN);
  assign flip0 = known && leaf_value_i;
  assign flip1 = !known || leaf_value_i;

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_leaf
    logic [LLR_W-1:0] alpha;

    assign alpha            = node_llr_i[slot][0];
    assign leaf_pen0[slot]  = (alpha[LLR_W-1] ^ flip0) ? PM_W'(magnitude(alpha)) : '0;
    assign leaf_pen1[slot]  = (alpha[LLR_W-1] ^ flip1) ? PM_W'(magnitude(alpha)) : '0;
    assign mismatch_o[slot] = alpha[LLR_W-1] ^ leaf_value_i;
  end

  // ---------------------------------------------------------------------------
  // Rate-0 and repetition sums
  // ---------------------------------------------------------------------------

  // The first cycle reduces each quarter of the lanes, the second adds the
  // quarters. Lanes past the node length read zero. The sums are written as
  // balanced trees because a running sum through the sign selects maps to a
  // chain of adders that does not fit in one cycle.
  function automatic logic [PART_W-1:0] part_sum(input logic [PART_LANES-1:0][MAG_W-1:0] terms);
    logic [PART_LANES-1:0][PART_W-1:0] level;
    for (int unsigned lane = 0; lane < PART_LANES; lane++) begin
      level[lane] = PART_W'(terms[lane]);
    end
    for (int unsigned width = PART_LANES / 2; width >= 1; width /= 2) begin
      for (int unsigned lane = 0; lane < width; lane++) begin
        level[lane] = level[2*lane] + level[2*lane+1];
      end
    end
    return level[0];
  endfunction

  function automatic logic [TOTAL_W-1:0] total_sum(input logic [PARTS-1:0][PART_W-1:0] parts);
    logic [PARTS-1:0][TOTAL_W-1:0] level;
    for (int unsigned part = 0; part < PARTS; part++) begin
      level[part] = TOTAL_W'(parts[part]);
    end
    for (int unsigned width = PARTS / 2; width >= 1; width /= 2) begin
      for (int unsigned part = 0; part < width; part++) begin
        level[part] = level[2*part] + level[2*part+1];
      end
    end
    return level[0];
  endfunction

  logic  [LMAX-1:0][PARTS-1:0][PART_W-1:0] part0_q;
  logic  [LMAX-1:0][PARTS-1:0][PART_W-1:0] part1_q;
  pens_t                                   sum_pen0;
  pens_t                                   sum_pen1;
  logic  [LMAX-1:0]                        sum_wr;
  logic  [LMAX-1:0]                        sum_en;

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_sum
    logic [PARTS-1:0][PART_W-1:0] part0;
    logic [PARTS-1:0][PART_W-1:0] part1;
    logic                         sum_clk;

    always_comb begin
      for (int unsigned part = 0; part < PARTS; part++) begin
        logic [PART_LANES-1:0][MAG_W-1:0] negative;
        logic [PART_LANES-1:0][MAG_W-1:0] positive;
        for (int unsigned lane = 0; lane < PART_LANES; lane++) begin
          logic [LLR_W-1:0] alpha;
          alpha          = node_llr_i[slot][part*PART_LANES+lane];
          negative[lane] = alpha[LLR_W-1] ? magnitude(alpha) : '0;
          positive[lane] = alpha[LLR_W-1] ? '0 : MAG_W'(alpha);
        end
        part0[part] = part_sum(negative);
        part1[part] = part_sum(positive);
      end
    end

    // clock gate
    assign sum_wr[slot] = sum_load_i && slot_en_i[slot];
    assign sum_en[slot] = sum_wr[slot];

    gw_clk_gate #(
        .BITS(2 * PARTS * PART_W)
    ) u_gate (
        .clk_i  (clk_i),
        .en_i   (sum_en[slot]),
        .force_i(clk_on_i),
        .clk_o  (sum_clk)
    );

    always_ff @(posedge sum_clk) begin
      if (sum_wr[slot]) begin
        part0_q[slot] <= part0;
        part1_q[slot] <= part1;
      end
    end

    assign sum_pen0[slot] = saturate(total_sum(part0_q[slot]));
    assign sum_pen1[slot] = saturate(total_sum(part1_q[slot]));
  end

  // ---------------------------------------------------------------------------
  // Rate-1 forks
  // ---------------------------------------------------------------------------

  // Every slot names the page that holds its ancestor's node LLRs. A fork
  // copies that pointer, and the next code bit of every page is staged one
  // cycle ahead so the penalty after a survivor map is a single page select.
  logic  [ LMAX-1:0][PAGE_W-1:0] node_src;
  logic  [ LMAX-1:0][PAGE_W-1:0] node_src_d;
  logic  [ELEM_AW:0]             elem_q;
  logic  [ LMAX-1:0][ LLR_W-1:0] page_elem;
  logic  [ LMAX-1:0][ LANES-1:0] bits;
  logic  [ LMAX-1:0][ LANES-1:0] bits_d;
  pens_t                         fork_pen0;
  pens_t                         fork_pen1;
  logic                          r1_step;

  // write enables per slot, and per page for page_elem_q
  logic  [ LMAX-1:0]             bits_wr;
  logic  [ LMAX-1:0]             src_first_wr;
  logic  [ LMAX-1:0]             src_step_wr;
  logic  [ LMAX-1:0]             elem_wr;
  logic  [ LMAX-1:0]             pen_hold_wr;
  logic  [ LMAX-1:0]             pen_fork_wr;
  logic  [ LMAX-1:0]             bits_en;
  logic  [ LMAX-1:0]             fork_en;

  assign r1_step = surv_valid_i && (kind_i == OP_RATE1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_q <= '0;
    end else if (r1_first_i) begin
      elem_q <= '0;
    end else if (r1_step) begin
      elem_q <= elem_q + (ELEM_AW + 1)'(1);
    end
  end

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_rate1
    logic [PAGE_W-1:0] parent;
    logic [ LLR_W-1:0] alpha;
    logic [PAGE_W-1:0] node_src_q;
    logic [ LLR_W-1:0] page_elem_q;
    logic [ LANES-1:0] bits_q;
    logic [  PM_W-1:0] fork_pen0_q;
    logic [  PM_W-1:0] fork_pen1_q;
    logic              bits_clk;
    logic              fork_clk;

    assign parent           = PAGE_W'(surv_i[slot].parent);
    assign node_src_d[slot] = node_src[parent];
    assign alpha            = r1_first_i ? node_llr_i[slot][0] : page_elem[node_src_d[slot]];

    always_comb begin
      bits_d[slot]                      = bits[parent];
      bits_d[slot][elem_q[ELEM_AW-1:0]] = surv_i[slot].bit_value;
    end

    // clock gates
    assign bits_wr[slot]      = r1_step && slot_en_i[slot];
    assign src_first_wr[slot] = r1_first_i && slot_en_i[slot];
    assign src_step_wr[slot]  = r1_step && slot_en_i[slot];
    assign elem_wr[slot]      = r1_elem_i && slot_en_i[slot];
    assign pen_hold_wr[slot]  = sum_hold_i && slot_en_i[slot];
    assign pen_fork_wr[slot]  = (r1_first_i || r1_step) && slot_en_i[slot];

    assign bits_en[slot]      = bits_wr[slot];
    assign fork_en[slot]      = src_first_wr[slot] || src_step_wr[slot] || elem_wr[slot] ||
                                pen_hold_wr[slot] || pen_fork_wr[slot];

    gw_clk_gate #(
        .BITS(LANES)
    ) u_bits_gate (
        .clk_i  (clk_i),
        .en_i   (bits_en[slot]),
        .force_i(clk_on_i),
        .clk_o  (bits_clk)
    );

    gw_clk_gate #(
        .BITS(PAGE_W + LLR_W + 2 * PM_W)
    ) u_fork_gate (
        .clk_i  (clk_i),
        .en_i   (fork_en[slot]),
        .force_i(clk_on_i),
        .clk_o  (fork_clk)
    );

    // code bits
    always_ff @(posedge bits_clk) begin
      if (bits_wr[slot]) begin
        bits_q <= bits_d[slot];
      end
    end

    // source page, next element of this page, fork penalties
    always_ff @(posedge fork_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        node_src_q <= PAGE_W'(slot);
      end else if (src_first_wr[slot]) begin
        node_src_q <= PAGE_W'(slot);
      end else if (src_step_wr[slot]) begin
        node_src_q <= node_src_d[slot];
      end
    end

    always_ff @(posedge fork_clk) begin
      if (elem_wr[slot]) begin
        page_elem_q <= node_llr_i[slot][ELEM_AW'(elem_q+(ELEM_AW+1)'(1))];
      end
    end

    // shared by repetition and Rate-1 nodes
    always_ff @(posedge fork_clk) begin
      if (pen_hold_wr[slot]) begin
        fork_pen0_q <= sum_pen0[slot];
        fork_pen1_q <= sum_pen1[slot];
      end else if (pen_fork_wr[slot]) begin
        fork_pen0_q <= alpha[LLR_W-1] ? PM_W'(magnitude(alpha)) : '0;
        fork_pen1_q <= alpha[LLR_W-1] ? '0 : PM_W'(magnitude(alpha));
      end
    end

    assign node_src[slot]  = node_src_q;
    assign page_elem[slot] = page_elem_q;
    assign bits[slot]      = bits_q;
    assign fork_pen0[slot] = fork_pen0_q;
    assign fork_pen1[slot] = fork_pen1_q;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    if (pen_fork_i) begin
      pen0_o = fork_pen0;
      pen1_o = fork_pen1;
    end else if (pen_sum_i) begin
      pen0_o = sum_pen0;
      pen1_o = sum_pen1;
    end else begin
      pen0_o = leaf_pen0;
      pen1_o = leaf_pen1;
    end
  end

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_beta
    always_comb begin
      beta_o[slot] = '0;
      case (kind_i)
        OP_LEAF: begin
          if (leaf_type_i == LEAF_PC) begin
            beta_o[slot][0] = pc_bit_i[slot];
          end else if (leaf_type_i == LEAF_INFO) begin
            beta_o[slot][0] = surv_i[slot].bit_value;
          end else if (leaf_type_i == LEAF_KNOWN) begin
            beta_o[slot][0] = leaf_value_i;
          end
        end
        OP_REP:   beta_o[slot] = {LANES{surv_i[slot].bit_value}};
        OP_RATE1: beta_o[slot] = bits_d[slot];
        default:  ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `GW_ASSERT_NEVER(pen_select_a, pen_fork_i && pen_sum_i, clk_i, rst_ni)
  `GW_ASSERT_NEVER(sum_rate1_a, sum_hold_i && (r1_first_i || r1_step), clk_i, rst_ni)

  // every write of a bank opens its gate
  `GW_ASSERT_NEVER(sum_gate_a, |(sum_wr & ~sum_en), clk_i, rst_ni)
  `GW_ASSERT_NEVER(bits_gate_a, |(bits_wr & ~bits_en), clk_i, rst_ni)
  `GW_ASSERT_NEVER(fork_gate_a,
                   |((src_first_wr | src_step_wr | elem_wr | pen_hold_wr | pen_fork_wr) & ~fork_en),
                   clk_i, rst_ni)

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      sum_gate_f : assert (!(|(sum_wr & ~sum_en)));
      bits_gate_f : assert (!(|(bits_wr & ~bits_en)));
      fork_gate_f :
      assert (!(|((src_first_wr | src_step_wr | elem_wr | pen_hold_wr | pen_fork_wr) & ~fork_en)));
    end
  end
`endif

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Attempt tags
  // ---------------------------------------------------------------------------

  // This module has no start input, so the attempt count follows start_i of
  // the enclosing gw_scl by an upward name.
  int unsigned attempt_q;

  always_ff @(posedge clk_i) begin
    if (start_i) attempt_q <= attempt_q + 1;
  end

  int unsigned sum_tag_q [LMAX];
  int unsigned bits_tag_q[LMAX];
  int unsigned src_tag_q [LMAX];
  int unsigned elem_tag_q[LMAX];
  int unsigned pen_tag_q [LMAX];
  logic        sum_read;
  logic        pen_read;
  logic        sum_tag_ok;
  logic        rate1_tag_ok;
  logic        pen_tag_ok;

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < LMAX; slot++) begin
      if (sum_wr[slot]) sum_tag_q[slot] <= attempt_q;
      if (bits_wr[slot]) bits_tag_q[slot] <= attempt_q;
      if (src_first_wr[slot] || src_step_wr[slot]) src_tag_q[slot] <= attempt_q;
      if (elem_wr[slot]) elem_tag_q[slot] <= attempt_q;
      if (pen_hold_wr[slot] || pen_fork_wr[slot]) pen_tag_q[slot] <= attempt_q;
    end
  end

  // The sums and fork penalties are read from the cycle after their load, and
  // the code bits once the node has one. The first fork of a Rate-1 node
  // leaves the stale code bits of its parent above position 0 unused.
  assign sum_read = (pen_sum_i && !sum_load_i) || sum_hold_i;
  assign pen_read = pen_fork_i && !sum_load_i && !sum_hold_i && !r1_first_i;

  always_comb begin
    sum_tag_ok   = 1'b1;
    rate1_tag_ok = 1'b1;
    pen_tag_ok   = 1'b1;
    for (int unsigned slot = 0; slot < LMAX; slot++) begin
      if (slot_en_i[slot]) begin
        if (sum_read && (sum_tag_q[slot] != attempt_q)) sum_tag_ok = 1'b0;
        if (pen_read && (pen_tag_q[slot] != attempt_q)) pen_tag_ok = 1'b0;
        if (r1_step) begin
          if (src_tag_q[int'(surv_i[slot].parent)] != attempt_q) rate1_tag_ok = 1'b0;
          if (elem_tag_q[int'(node_src_d[slot])] != attempt_q) rate1_tag_ok = 1'b0;
          if ((elem_q != '0) && (bits_tag_q[int'(surv_i[slot].parent)] != attempt_q)) begin
            rate1_tag_ok = 1'b0;
          end
        end
      end
    end
  end

  `GW_ASSERT(sum_tag_a, sum_tag_ok, clk_i, rst_ni)
  `GW_ASSERT(rate1_tag_a, rate1_tag_ok, clk_i, rst_ni)
  `GW_ASSERT(pen_tag_a, pen_tag_ok, clk_i, rst_ni)
`endif

endmodule
