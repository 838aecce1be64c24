// ============================================================================
// gw_construct_info.sv : information table with CRC columns
// ============================================================================

module gw_construct_info
  import gw_pkg::*;
  import gw_tables_pkg::*;
  import gw_construct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // job
    input logic                        start_i,
    input logic      [  CHUNK_IDX_W:0] chunks_i,
    input logic      [        K_W-1:0] k_i,
    input logic      [        A_W-1:0] a_seg_i,
    input logic                        downlink_i,
    input crc_type_e                   crc_type_i,
    input logic      [KNOWN_POS_W-1:0] known_mask_i,
    input logic      [KNOWN_POS_W-1:0] known_value_i,

    // classified chunks in leaf order
    input  logic              chunk_valid_i,
    output logic              chunk_ready_o,
    input  leaf_e [CHUNK-1:0] chunk_leaf_i,
    input  logic  [CHUNK-1:0] chunk_value_i,
    input  node_e [CHUNK-1:0] chunk_node_i,

    // table words
    output logic                   wr_valid_o,
    output logic [SLOT_ADDR_W-1:0] wr_addr_o,
    output logic [  SLOT_WR_W-1:0] wr_data_o,
    output logic                   done_o
);

  `include "gw_assert.svh"

  localparam int unsigned J_W = CHUNK_LOG2;
  localparam int unsigned TOP_W = $clog2(CHUNK_LOG2 + 1);
  localparam int unsigned PACK_DEPTH = 2 * SEL_LANES;
  localparam int unsigned HELD_W = $clog2(PACK_DEPTH + 1);
  localparam int unsigned LANE_W = $clog2(SEL_LANES);
  localparam int unsigned COL_W = gw_cfg_pkg::DEC_CRC_W;
  localparam bit DOWNLINK_DEC = (gw_cfg_pkg::DEC_TYPES & 8'b0000_0011) != '0;

  localparam logic [NMAX*CRC_MAX_W-1:0] POW_24C = crc_powers(CRC_24C);
  localparam logic [NMAX*CRC_MAX_W-1:0] POW_11 = crc_powers(CRC_11);
  localparam logic [NMAX*CRC_MAX_W-1:0] POW_6 = crc_powers(CRC_6);

  // index of a decided bit inside its Rate-1 or SPC node
  typedef struct packed {
    logic           known;
    logic           value;
    logic           rate1;
    logic           spc;
    logic [J_W-1:0] index;
  } item_t;

  logic                                  active_q;
  logic                                  done_q;

  logic  [      CHUNK-1:0]               sel_mask_q;
  logic  [      CHUNK-1:0][   TOP_W-1:0] sel_top_q;
  logic  [      CHUNK-1:0]               sel_spc_q;
  logic  [      CHUNK-1:0]               sel_known_q;
  logic  [      CHUNK-1:0]               sel_value_q;
  logic  [  CHUNK_IDX_W:0]               taken_q;
  logic  [      CHUNK-1:0]               sel_rest;
  logic  [  SEL_LANES-1:0]               sel_valid;
  item_t [  SEL_LANES-1:0]               sel_item;
  logic                                  consume;
  logic                                  load;
  logic                                  leaf_done;

  item_t [ PACK_DEPTH-1:0]               pack_q;
  logic  [     HELD_W-1:0]               held_q;
  logic                                  pop;
  logic  [     HELD_W-1:0]               pop_count;
  logic  [     HELD_W-1:0]               push_count;

  logic  [     IL_MAX-1:0]               il_mask_q;
  logic  [     IL_MAX-1:0]               il_rest;
  logic  [  SEL_LANES-1:0][IL_IDX_W-1:0] il_index;

  logic  [SLOT_ADDR_W-1:0]               addr_q;

  logic                                  m_valid_q;
  logic  [  SEL_LANES-1:0]               m_lane_q;
  logic  [SLOT_ADDR_W-1:0]               m_addr_q;
  item_t [  SEL_LANES-1:0]               m_item_q;
  logic  [  SEL_LANES-1:0][IL_IDX_W-1:0] m_il_q;

  logic                                  r_valid_q;
  logic  [  SEL_LANES-1:0]               r_lane_q;
  logic  [SLOT_ADDR_W-1:0]               r_addr_q;
  item_t [  SEL_LANES-1:0]               r_item_q;
  logic  [  SEL_LANES-1:0][     K_W-1:0] r_bit_q;
  logic  [  SEL_LANES-1:0][   POS_W-1:0] r_power_q;

  logic                                  c_valid_q;
  logic  [  SEL_LANES-1:0]               c_lane_q;
  logic  [SLOT_ADDR_W-1:0]               c_addr_q;
  item_t [  SEL_LANES-1:0]               c_item_q;
  logic  [  SEL_LANES-1:0][     K_W-1:0] c_bit_q;
  logic  [  SEL_LANES-1:0][   COL_W-1:0] c_col_q;

  logic  [      COL_W-1:0]               node_col_q  [CHUNK];
  logic  [  SEL_LANES-1:0][   COL_W-1:0] t_col;

  logic                                  wr_valid_q;
  logic  [SLOT_ADDR_W-1:0]               wr_addr_q;
  logic  [  SLOT_WR_W-1:0]               wr_data_q;
  logic                                  known_wrong;

  // --------------------------------------------------------------------------
  // Information leaves of the current chunk
  // --------------------------------------------------------------------------

  always_comb begin
    logic [CHUNK-1:0] remaining;
    logic [CHUNK-1:0] low;
    logic [  J_W-1:0] position;
    logic [TOP_W-1:0] top;
    remaining = sel_mask_q;
    for (int unsigned lane = 0; lane < SEL_LANES; lane++) begin
      low      = lowest_bit(remaining);
      position = '0;
      for (int unsigned bit_pos = 0; bit_pos < CHUNK; bit_pos++) begin
        if (low[bit_pos]) position = position | J_W'(bit_pos);
      end
      top                  = sel_top_q[position];
      sel_valid[lane]      = |low;
      sel_item[lane].known = sel_known_q[position];
      sel_item[lane].value = sel_value_q[position];
      sel_item[lane].rate1 = top != '0;
      sel_item[lane].spc   = sel_spc_q[position];
      sel_item[lane].index = position & J_W'((7'd1 << top) - 7'd1);
      remaining            = remaining & ~low;
    end
    sel_rest = remaining;
  end

  assign consume = active_q && (sel_mask_q != '0);
  assign load = active_q && chunk_valid_i && (taken_q != chunks_i) && (!consume || sel_rest == '0);
  assign chunk_ready_o = load;
  assign leaf_done = active_q && (taken_q == chunks_i) && (sel_mask_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_mask_q <= '0;
      taken_q    <= '0;
    end else if (start_i) begin
      sel_mask_q <= '0;
      taken_q    <= '0;
    end else if (load) begin
      for (int unsigned lane = 0; lane < CHUNK; lane++) begin
        sel_mask_q[lane] <= chunk_leaf_i[lane] == LEAF_INFO || chunk_leaf_i[lane] == LEAF_KNOWN;
      end
      taken_q <= taken_q + 1'b1;
    end else if (consume) begin
      sel_mask_q <= sel_rest;
    end
  end

  // stage of the Rate-1 or SPC shortcut that holds each leaf, zero for none
  always_ff @(posedge clk_i) begin
    logic  [TOP_W-1:0] top;
    logic              spc;
    node_e             node;
    if (load) begin
      for (int unsigned lane = 0; lane < CHUNK; lane++) begin
        top = '0;
        spc = 1'b0;
        for (int unsigned stage = 1; stage <= CHUNK_LOG2; stage++) begin
          node = chunk_node_i[(CHUNK>>stage)+(lane>>stage)];
          if (node == NODE_RATE1 || node == NODE_SPC) begin
            top = TOP_W'(stage);
            spc = node == NODE_SPC;
          end
        end
        sel_top_q[lane]   <= top;
        sel_spc_q[lane]   <= spc;
        sel_known_q[lane] <= chunk_leaf_i[lane] == LEAF_KNOWN;
        sel_value_q[lane] <= chunk_value_i[lane];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Packing into groups of four entries
  // --------------------------------------------------------------------------

  always_comb begin
    push_count = '0;
    if (consume) begin
      for (int unsigned lane = 0; lane < SEL_LANES; lane++) begin
        push_count = push_count + HELD_W'(sel_valid[lane]);
      end
    end
  end

  assign pop       = (held_q >= HELD_W'(SEL_LANES)) || (leaf_done && held_q != '0);
  assign pop_count = !pop ? '0 : (held_q >= HELD_W'(SEL_LANES)) ? HELD_W'(SEL_LANES) : held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (start_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q - pop_count + push_count;
    end
  end

  always_ff @(posedge clk_i) begin
    item_t [PACK_DEPTH-1:0] shifted;
    logic  [    HELD_W-1:0] base;
    shifted = pack_q;
    if (pop_count == HELD_W'(SEL_LANES)) begin
      for (int unsigned slot = 0; slot < PACK_DEPTH - SEL_LANES; slot++) begin
        shifted[slot] = pack_q[slot+SEL_LANES];
      end
    end
    base = held_q - pop_count;
    for (int unsigned lane = 0; lane < SEL_LANES; lane++) begin
      if (consume && sel_valid[lane]) shifted[base+HELD_W'(lane)] = sel_item[lane];
    end
    pack_q <= shifted;
  end

  // --------------------------------------------------------------------------
  // CRC input bit of each entry
  // --------------------------------------------------------------------------

  always_comb begin
    logic [IL_MAX-1:0] remaining;
    logic [IL_MAX-1:0] low;
    remaining = il_mask_q;
    for (int unsigned lane = 0; lane < SEL_LANES; lane++) begin
      low            = lowest_il_bit(remaining);
      il_index[lane] = '0;
      for (int unsigned bit_pos = 0; bit_pos < IL_MAX; bit_pos++) begin
        if (low[bit_pos]) il_index[lane] = il_index[lane] | IL_IDX_W'(bit_pos);
      end
      remaining = remaining & ~low;
    end
    il_rest = remaining;
  end

  // interleaver entries of K = 164 that survive at this K, in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      il_mask_q <= '0;
    end else if (start_i && DOWNLINK_DEC && downlink_i) begin
      for (int unsigned m = 0; m < IL_MAX; m++) begin
        il_mask_q[m] <= (K_W'(INPUT_IL_PATTERN[m]) + k_i) >= K_W'(IL_MAX);
      end
    end else if (start_i) begin
      il_mask_q <= '0;
    end else if (pop) begin
      il_mask_q <= il_rest;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q    <= '0;
      m_valid_q <= 1'b0;
    end else if (start_i) begin
      addr_q    <= '0;
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= pop;
      if (pop) addr_q <= addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      m_addr_q <= addr_q;
      m_il_q   <= il_index;
      for (int unsigned lane = 0; lane < SEL_LANES; lane++) begin
        m_lane_q[lane] <= HELD_W'(lane) < pop_count;
        m_item_q[lane] <= pack_q[lane];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    logic [K_W-1:0] entry;
    logic [K_W-1:0] pattern;
    r_addr_q <= m_addr_q;
    r_lane_q <= m_lane_q;
    r_item_q <= m_item_q;
    for (int unsigned lane = 0; lane < SEL_LANES; lane++) begin
      entry   = K_W'({m_addr_q, LANE_W'(lane)});
      pattern = K_W'(INPUT_IL_PATTERN[m_il_q[lane]]);
      if (DOWNLINK_DEC && downlink_i) begin
        r_bit_q[lane]   <= pattern + k_i - K_W'(IL_MAX);
        r_power_q[lane] <= POS_W'(K_W'(IL_MAX - 1) - pattern);
      end else begin
        r_bit_q[lane]   <= entry;
        r_power_q[lane] <= '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Column lookup, col(k) = x^(K-1-k) mod g
  // --------------------------------------------------------------------------

  if (DOWNLINK_DEC) begin : g_table

    // interleaved order, so every column is read from the table
    always_ff @(posedge clk_i) begin
      for (int unsigned lane = 0; lane < SEL_LANES; lane++) begin
        c_col_q[lane] <= COL_W'(POW_24C[r_power_q[lane][IL_IDX_W-1:0]*CRC_MAX_W+:CRC_MAX_W]);
      end
    end

  end else begin : g_shift

    logic [CRC_MAX_W-1:0] base_q;

    // natural order, so the columns step down by x^-1 from x^(K-1)
    always_ff @(posedge clk_i) begin
      logic [CRC_MAX_W-1:0] column;
      if (start_i) begin
        if (crc_type_i == CRC_6) begin
          base_q <= POW_6[5'(k_i-K_W'(1))*CRC_MAX_W+:CRC_MAX_W];
        end else begin
          base_q <= POW_11[POS_W'(k_i-K_W'(1))*CRC_MAX_W+:CRC_MAX_W];
        end
      end else if (r_valid_q) begin
        column = base_q;
        for (int unsigned lane = 0; lane < SEL_LANES; lane++) begin
          c_col_q[lane] <= COL_W'(column);
          column = crc_div_x(column, crc_type_i);
        end
        base_q <= column;
      end
    end

  end

  always_ff @(posedge clk_i) begin
    c_addr_q <= r_addr_q;
    c_lane_q <= r_lane_q;
    c_item_q <= r_item_q;
    c_bit_q  <= r_bit_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_valid_q;
      c_valid_q <= r_valid_q;
    end
  end

  // --------------------------------------------------------------------------
  // Rate-1 columns, XOR over the leaves selected by row j of G_m
  // --------------------------------------------------------------------------

  // Index j of a Rate-1 entry counts up by one per entry, so the lanes ahead of
  // it in this group hold j-1, j-2 and so on. Indices below that come from
  // node_col_q, which always holds the current node there. An SPC node has no
  // entry for its frozen leaf 0, so index 0 is left out of its sums.
  always_comb begin
    logic [J_W-1:0] index;
    logic [J_W-1:0] lower;
    logic [  J_W:0] stored;
    lower  = '0;
    stored = '0;
    for (int unsigned lane = 0; lane < SEL_LANES; lane++) begin
      index       = c_item_q[lane].index;
      t_col[lane] = c_col_q[lane];
      if (c_item_q[lane].rate1) begin
        for (int unsigned back = 1; back <= lane; back++) begin
          lower = index - J_W'(back);
          if (32'(index) >= back && (lower & index) == lower &&
              !(c_item_q[lane].spc && lower == '0)) begin
            t_col[lane] = t_col[lane] ^ c_col_q[lane-back];
          end
        end
        stored = (32'(index) > lane) ? (J_W + 1)'(32'(index) - lane) : '0;
        for (int unsigned i = 0; i < CHUNK; i++) begin
          if ((J_W + 1)'(i) < stored && (J_W'(i) & index) == J_W'(i) &&
              !(c_item_q[lane].spc && i == 0)) begin
            t_col[lane] = t_col[lane] ^ node_col_q[i];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid_q) begin
      for (int unsigned lane = 0; lane < SEL_LANES; lane++) begin
        if (c_lane_q[lane] && c_item_q[lane].rate1)
          node_col_q[c_item_q[lane].index] <= c_col_q[lane];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Table word
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    info_entry_t entry;
    wr_addr_q <= c_addr_q;
    wr_data_q <= '0;
    for (int unsigned lane = 0; lane < SEL_LANES; lane++) begin
      entry             = '0;
      entry.known       = c_item_q[lane].known;
      entry.known_value = c_item_q[lane].value;
      entry.payload     = c_bit_q[lane] < K_W'(a_seg_i);
      entry.payload_idx = entry.payload ? (A_W + 1)'(c_bit_q[lane]) : '0;
      entry.column      = CRC_MAX_W'(t_col[lane]);
      if (!c_lane_q[lane]) entry = '0;
      wr_data_q[lane*INFO_ENTRY_W+:INFO_ENTRY_W] <= INFO_ENTRY_W'(entry);
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_addr_o  = wr_addr_q;
  assign wr_data_o  = wr_data_q;

  // The leaf pass and this table pair information leaves with CRC input bits
  // on their own, so the flags of an entry are checked against its bit here.
  always_comb begin
    logic [K_W-1:0] crc_bit;
    logic           rule;
    known_wrong = 1'b0;
    for (int unsigned lane = 0; lane < SEL_LANES; lane++) begin
      crc_bit = c_bit_q[lane];
      rule    = crc_bit < K_W'(KNOWN_POS_W) && known_mask_i[crc_bit[$clog2(KNOWN_POS_W)-1:0]];
      if (c_valid_q && c_lane_q[lane]) begin
        if (c_item_q[lane].known != rule) known_wrong = 1'b1;
        if (rule && c_item_q[lane].value != known_value_i[crc_bit[$clog2(KNOWN_POS_W)-1:0]]) begin
          known_wrong = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        active_q <= 1'b1;
      end else if (leaf_done && held_q == '0 && !m_valid_q && !r_valid_q && !c_valid_q && !wr_valid_q) begin
        active_q <= 1'b0;
        done_q   <= 1'b1;
      end
    end
  end

  assign done_o = done_q;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  `GW_ASSERT_NEVER(a_pack_overflow, 32'(held_q) + 32'(push_count) - 32'(pop_count) > PACK_DEPTH,
                   clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_il_short, pop && DOWNLINK_DEC && downlink_i && 32'($countones(il_mask_q)
                   ) < 32'(pop_count), clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_il_left, done_q && il_mask_q != '0, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_known_entry, known_wrong, clk_i, rst_ni)
  `GW_ASSERT_KNOWN(a_wr_valid_known, wr_valid_o, clk_i, rst_ni)

endmodule
