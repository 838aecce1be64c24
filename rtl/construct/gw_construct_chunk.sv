// ============================================================================
// gw_construct_chunk.sv : leaf types and node classes of one chunk
// ============================================================================

module gw_construct_chunk
  import gw_pkg::*;
  import gw_construct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // chunk request
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  logic [CHUNK_IDX_W-1:0] in_chunk_i,
    input  logic [      CHUNK-1:0] in_known_i,
    input  logic [      CHUNK-1:0] in_value_i,

    // job
    input logic     [ NLOG_W-1:0] n_log2_i,
    input logic     [    E_W-1:0] e_len_i,
    input rm_mode_e               rm_mode_i,
    input logic     [LIMIT_W-1:0] limit_i,
    input logic     [  POS_W-1:0] info_rank_i,
    input logic     [  POS_W-1:0] pc_rank_i,
    input logic                   has_pc_i,
    input logic                   wm_valid_i,
    input logic     [  POS_W-1:0] wm_pos_i,
    input logic     [  POS_W-1:0] last_pc_i,
    input logic                   sc_rate0_i,
    input logic                   sc_rate1_i,
    input logic                   sc_rep_i,
    input logic                   sc_spc_i,

    // classified chunk, inner nodes in chunk heap order (entry 0 unused)
    output logic                    out_valid_o,
    input  logic                    out_ready_i,
    output logic  [CHUNK_IDX_W-1:0] out_chunk_o,
    output leaf_e [      CHUNK-1:0] out_leaf_o,
    output logic  [      CHUNK-1:0] out_value_o,
    output node_e [      CHUNK-1:0] out_node_o,
    output logic  [NODE_COST_W-1:0] out_cost_o
);

  `include "gw_assert.svh"

  localparam int unsigned MID_STAGE = CHUNK_LOG2 / 2;
  localparam int unsigned MID_NODES = CHUNK >> MID_STAGE;

  logic                        advance;

  logic                        leaf_valid_q;
  logic      [CHUNK_IDX_W-1:0] leaf_chunk_q;
  leaf_e     [      CHUNK-1:0] leaf_type_q;
  logic      [      CHUNK-1:0] leaf_value_q;
  logic      [      CHUNK-1:0] leaf_after_q;

  logic                        mid_valid_q;
  logic      [CHUNK_IDX_W-1:0] mid_chunk_q;
  leaf_e     [      CHUNK-1:0] mid_leaf_q;
  logic      [      CHUNK-1:0] mid_value_q;
  node_e     [      CHUNK-1:0] mid_node_q;
  node_rec_t [  MID_NODES-1:0] mid_rec_q;

  logic                        out_valid_q;
  logic      [CHUNK_IDX_W-1:0] out_chunk_q;
  leaf_e     [      CHUNK-1:0] out_leaf_q;
  logic      [      CHUNK-1:0] out_value_q;
  node_e     [      CHUNK-1:0] out_node_q;
  logic      [NODE_COST_W-1:0] out_cost_q;

  node_e     [      CHUNK-1:0] mid_node_d;
  node_rec_t [  MID_NODES-1:0] mid_rec_d;
  node_e     [      CHUNK-1:0] out_node_d;
  logic      [NODE_COST_W-1:0] out_cost_d;
  logic                        known_shortcut;

  assign advance    = !out_valid_q || out_ready_i;
  assign in_ready_o = advance;

  // --------------------------------------------------------------------------
  // Node rules
  // --------------------------------------------------------------------------

  function automatic node_rec_t leaf_rec(input leaf_e leaf, input logic after_pc);
    node_rec_t rec;
    rec.frozen   = leaf == LEAF_FROZEN;
    rec.info     = leaf == LEAF_INFO;
    rec.rep      = leaf == LEAF_INFO;
    rec.spc      = leaf == LEAF_FROZEN;
    rec.after_pc = after_pc;
    rec.cost     = (leaf == LEAF_INFO) ? NODE_COST_W'(COST_FORK) : NODE_COST_W'(COST_LEAF);
    return rec;
  endfunction

  function automatic node_rec_t join_rec(input node_rec_t left, input node_rec_t right,
                                         input int unsigned stage, output node_e node);
    node_rec_t                   rec;
    logic                        allowed;
    logic      [NODE_COST_W-1:0] op;
    rec.frozen   = left.frozen && right.frozen;
    rec.info     = left.info && right.info;
    rec.rep      = left.frozen && right.rep;
    rec.spc      = left.spc && right.info;
    rec.after_pc = left.after_pc;

    // the root is never a shortcut, and only the root reads the channel buffer here
    allowed      = 32'(n_log2_i) > stage;
    op           = allowed ? NODE_COST_W'(1) : NODE_COST_W'(1 + COST_READ_LAT);

    if (allowed && rec.frozen && sc_rate0_i) begin
      node     = NODE_RATE0;
      rec.cost = NODE_COST_W'(COST_RATE0);
    end else if (allowed && rec.info && sc_rate1_i && rec.after_pc) begin
      node     = NODE_RATE1;
      rec.cost = NODE_COST_W'(COST_FORK * (1 << stage) + COST_RATE1_TAIL);
    end else if (allowed && rec.rep && sc_rep_i && rec.after_pc) begin
      node     = NODE_REP;
      rec.cost = NODE_COST_W'(COST_REP_SUM + COST_FORK);
    end else if (allowed && rec.spc && sc_spc_i && rec.after_pc && (1 << stage) >= SPC_MIN_LEAVES) begin
      node     = NODE_SPC;
      rec.cost = NODE_COST_W'(COST_SPC_ENTRY + COST_FORK * ((1 << stage) - 1));
    end else begin
      node     = NODE_ORD;
      rec.cost = left.cost + right.cost + (op << 1);
    end
    return rec;
  endfunction

  // --------------------------------------------------------------------------
  // Leaf types
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_valid_q <= 1'b0;
    end else if (advance) begin
      leaf_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [CHUNK-1:0][POS_W-1:0] ranks;
    logic [POS_W-1:0]            position;
    logic                        usable;
    logic                        info_set;
    logic                        parity;
    if (advance) begin
      ranks = rank_row(in_chunk_i);
      leaf_chunk_q <= in_chunk_i;
      for (int unsigned lane = 0; lane < CHUNK; lane++) begin
        position = {in_chunk_i, CHUNK_LOG2'(lane)};
        usable = (POS_W + 1)'(position) < ((POS_W + 1)'(1) << n_log2_i) &&
            !prefrozen(position, n_log2_i, e_len_i, rm_mode_i, limit_i);
        info_set = usable && ranks[lane] >= info_rank_i;
        parity   = (wm_valid_i && position == wm_pos_i) ||
                   (has_pc_i && info_set && ranks[lane] <= pc_rank_i);
        if (parity) begin
          leaf_type_q[lane] <= LEAF_PC;
        end else if (info_set && in_known_i[lane]) begin
          leaf_type_q[lane] <= LEAF_KNOWN;
        end else if (info_set) begin
          leaf_type_q[lane] <= LEAF_INFO;
        end else begin
          leaf_type_q[lane] <= LEAF_FROZEN;
        end
        leaf_value_q[lane] <= info_set && !parity && in_known_i[lane] && in_value_i[lane];
        leaf_after_q[lane] <= !has_pc_i || position > last_pc_i;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stages 1 to 3
  // --------------------------------------------------------------------------

  always_comb begin
    node_rec_t [CHUNK-1:0] level;
    node_rec_t [CHUNK-1:0] next;
    node_e                 node;
    mid_node_d = '0;
    next       = '0;
    for (int unsigned lane = 0; lane < CHUNK; lane++) begin
      level[lane] = leaf_rec(leaf_type_q[lane], leaf_after_q[lane]);
    end
    for (int unsigned stage = 1; stage <= MID_STAGE; stage++) begin
      for (int unsigned j = 0; j < (CHUNK >> stage); j++) begin
        next[j] = join_rec(level[2*j], level[2*j+1], stage, node);
        mid_node_d[(CHUNK>>stage)+j] = node;
      end
      level = next;
    end
    mid_rec_d = level[MID_NODES-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_valid_q <= 1'b0;
    end else if (advance) begin
      mid_valid_q <= leaf_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      mid_chunk_q <= leaf_chunk_q;
      mid_leaf_q  <= leaf_type_q;
      mid_value_q <= leaf_value_q;
      mid_node_q  <= mid_node_d;
      mid_rec_q   <= mid_rec_d;
    end
  end

  // --------------------------------------------------------------------------
  // Stages 4 to 6
  // --------------------------------------------------------------------------

  always_comb begin
    node_rec_t   [MID_NODES-1:0] level;
    node_rec_t   [MID_NODES-1:0] next;
    node_e                       node;
    int unsigned                 root_stage;
    root_stage = (32'(n_log2_i) < CHUNK_LOG2) ? 32'(n_log2_i) : CHUNK_LOG2;
    out_node_d = mid_node_q;
    next       = '0;
    level      = mid_rec_q;
    out_cost_d = '0;
    for (int unsigned stage = MID_STAGE + 1; stage <= CHUNK_LOG2; stage++) begin
      for (int unsigned j = 0; j < (CHUNK >> stage); j++) begin
        next[j] = join_rec(level[2*j], level[2*j+1], stage, node);
        out_node_d[(CHUNK>>stage)+j] = node;
      end
      level = next;

      // N = 32 has its root one stage below the chunk root
      if (stage == root_stage) out_cost_d = level[0].cost;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= mid_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      out_chunk_q <= mid_chunk_q;
      out_leaf_q  <= mid_leaf_q;
      out_value_q <= mid_value_q;
      out_node_q  <= out_node_d;
      out_cost_q  <= out_cost_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_chunk_o = out_chunk_q;
  assign out_leaf_o  = out_leaf_q;
  assign out_value_o = out_value_q;
  assign out_node_o  = out_node_q;
  assign out_cost_o  = out_cost_q;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  // no shortcut node holds a known leaf
  always_comb begin
    known_shortcut = 1'b0;
    for (int unsigned stage = 1; stage <= CHUNK_LOG2; stage++) begin
      for (int unsigned j = 0; j < (CHUNK >> stage); j++) begin
        for (int unsigned lane = j << stage; lane < (j + 1) << stage; lane++) begin
          if (out_node_q[(CHUNK>>stage)+j] != NODE_ORD && out_leaf_q[lane] == LEAF_KNOWN) begin
            known_shortcut = 1'b1;
          end
        end
      end
    end
  end

  `GW_ASSERT_HANDSHAKE(a_out, out_valid_o, out_ready_i, out_chunk_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_known_shortcut, out_valid_q && known_shortcut, clk_i, rst_ni)
  `GW_ASSERT_KNOWN(a_out_valid_known, out_valid_o, clk_i, rst_ni)

endmodule
