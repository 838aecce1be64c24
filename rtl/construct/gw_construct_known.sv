// ============================================================================
// gw_construct_known.sv : known leaves from the payload mask
// ============================================================================

module gw_construct_known
  import gw_pkg::*;
  import gw_tables_pkg::*;
  import gw_construct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // mask by information index, formed while the stream runs
    input  logic                   start_i,
    input  logic [        K_W-1:0] k_i,
    input  logic                   downlink_i,
    input  logic [KNOWN_POS_W-1:0] mask_i,
    input  logic [KNOWN_POS_W-1:0] value_i,
    output logic                   busy_o,

    // leaf pass of the handed-off job
    input  logic                    load_i,
    input  logic  [  CHUNK_IDX_W:0] chunks_i,
    input  logic                    chunk_valid_i,
    input  logic  [CHUNK_IDX_W-1:0] chunk_index_i,
    input  leaf_e [      CHUNK-1:0] chunk_leaf_i,
    output logic                    done_o,

    // flags of one chunk, one cycle after the address
    input  logic                   rd_valid_i,
    input  logic [CHUNK_IDX_W-1:0] rd_chunk_i,
    output logic [      CHUNK-1:0] rd_known_o,
    output logic [      CHUNK-1:0] rd_value_o
);

  `include "gw_assert.svh"

  localparam bit DOWNLINK_DEC = (gw_cfg_pkg::DEC_TYPES & 8'b0000_0011) != '0;
  localparam int unsigned COUNT_W = CHUNK_LOG2 + 1;

  logic [     IL_MAX-1:0]              by_info_known_q;
  logic [     IL_MAX-1:0]              by_info_value_q;
  logic                                interleave_busy;

  logic [     IL_MAX-1:0]              window_known_q;
  logic [     IL_MAX-1:0]              window_value_q;

  logic                                rank_valid_q;
  logic                                rank_last_q;
  logic [CHUNK_IDX_W-1:0]              rank_chunk_q;
  logic [      CHUNK-1:0]              rank_info_q;
  logic [      CHUNK-1:0][COUNT_W-1:0] rank_index_q;
  logic [    COUNT_W-1:0]              rank_total_q;
  logic [      CHUNK-1:0]              leaf_known;
  logic [      CHUNK-1:0]              leaf_value;
  logic                                done_q;

  // --------------------------------------------------------------------------
  // Mask by information index
  // --------------------------------------------------------------------------

  if (DOWNLINK_DEC) begin : g_interleave

    localparam int unsigned GROUP = 32;
    localparam int unsigned GROUPS = (IL_MAX + GROUP - 1) / GROUP;
    localparam int unsigned SPAN = GROUPS * GROUP;
    localparam int unsigned GROUP_CNT_W = $clog2(GROUPS + 1);
    localparam int unsigned BASE_W = $clog2(IL_MAX + 1);
    localparam int unsigned PACK_CNT_W = $clog2(GROUP + 1);

    logic [       SPAN-1:0] entry_keep_q;
    logic [       SPAN-1:0] entry_known_q;
    logic [       SPAN-1:0] entry_value_q;
    logic [GROUP_CNT_W-1:0] groups_q;
    logic                   pack_valid_q;
    logic [      GROUP-1:0] pack_known_q;
    logic [      GROUP-1:0] pack_value_q;
    logic [ PACK_CNT_W-1:0] pack_count_q;
    logic [      GROUP-1:0] pack_known;
    logic [      GROUP-1:0] pack_value;
    logic [ PACK_CNT_W-1:0] pack_count;
    logic [     BASE_W-1:0] base_q;

    // Entry m of the K = 164 pattern survives at this K when P(m) >= 164 - K,
    // and it then carries CRC input bit P(m) - (164 - K). Shifting the mask up
    // by 164 - K lets every entry read a fixed bit.
    always_ff @(posedge clk_i) begin
      logic [BASE_W-1:0] shift;
      logic [IL_MAX-1:0] spread_known;
      logic [IL_MAX-1:0] spread_value;
      if (start_i) begin
        shift        = BASE_W'(IL_MAX) - BASE_W'(k_i);
        spread_known = IL_MAX'(mask_i) << shift;
        spread_value = IL_MAX'(value_i & mask_i) << shift;
        entry_keep_q  <= '0;
        entry_known_q <= '0;
        entry_value_q <= '0;
        for (int unsigned m = 0; m < IL_MAX; m++) begin
          entry_keep_q[m]  <= BASE_W'(INPUT_IL_PATTERN[m]) >= shift;
          entry_known_q[m] <= spread_known[INPUT_IL_PATTERN[m]];
          entry_value_q[m] <= spread_value[INPUT_IL_PATTERN[m]];
        end
      end else if (groups_q != '0) begin
        entry_keep_q  <= entry_keep_q >> GROUP;
        entry_known_q <= entry_known_q >> GROUP;
        entry_value_q <= entry_value_q >> GROUP;
      end
    end

    // surviving entries of one group, packed to the bottom
    always_comb begin
      logic [  CHUNK-1:0][COUNT_W-1:0] counts;
      logic [COUNT_W-1:0]              index;
      counts     = prefix_counts(CHUNK'(entry_keep_q[GROUP-1:0]));
      pack_known = '0;
      pack_value = '0;
      pack_count = PACK_CNT_W'(counts[GROUP-1]);
      for (int unsigned lane = 0; lane < GROUP; lane++) begin
        index = (lane == 0) ? '0 : counts[lane-1];
        if (entry_keep_q[lane]) begin
          pack_known[index[PACK_CNT_W-2:0]] = entry_known_q[lane];
          pack_value[index[PACK_CNT_W-2:0]] = entry_value_q[lane];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        groups_q     <= '0;
        pack_valid_q <= 1'b0;
      end else if (start_i) begin
        groups_q     <= downlink_i ? GROUP_CNT_W'(GROUPS) : '0;
        pack_valid_q <= 1'b0;
      end else begin
        pack_valid_q <= groups_q != '0;
        if (groups_q != '0) groups_q <= groups_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (groups_q != '0) begin
        pack_known_q <= pack_known;
        pack_value_q <= pack_value;
        pack_count_q <= pack_count;
      end
    end

    // Information index k of each group starts where the group before ended.
    // Uplink bits are in CRC input order, so their mask is taken as it is.
    always_ff @(posedge clk_i) begin
      if (start_i) begin
        base_q          <= '0;
        by_info_known_q <= downlink_i ? '0 : IL_MAX'(mask_i);
        by_info_value_q <= downlink_i ? '0 : IL_MAX'(value_i & mask_i);
      end else if (pack_valid_q) begin
        base_q          <= base_q + BASE_W'(pack_count_q);
        by_info_known_q <= by_info_known_q | IL_MAX'((SPAN)'(pack_known_q) << base_q);
        by_info_value_q <= by_info_value_q | IL_MAX'((SPAN)'(pack_value_q) << base_q);
      end
    end

    assign interleave_busy = groups_q != '0 || pack_valid_q;

    `GW_ASSERT_NEVER(a_pack_overrun, pack_valid_q && 32'(base_q) + 32'(pack_count_q) > IL_MAX,
                     clk_i, rst_ni)

  end else begin : g_natural

    always_ff @(posedge clk_i) begin
      if (start_i) begin
        by_info_known_q <= IL_MAX'(mask_i);
        by_info_value_q <= IL_MAX'(value_i & mask_i);
      end
    end

    assign interleave_busy = 1'b0;

  end

  assign busy_o = interleave_busy;

  // --------------------------------------------------------------------------
  // Information index of every leaf
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_valid_q <= 1'b0;
    end else begin
      rank_valid_q <= chunk_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [CHUNK-1:0]              info;
    logic [CHUNK-1:0][COUNT_W-1:0] counts;
    if (chunk_valid_i) begin
      for (int unsigned lane = 0; lane < CHUNK; lane++) begin
        info[lane] = chunk_leaf_i[lane] == LEAF_INFO;
      end
      counts = prefix_counts(info);
      for (int unsigned lane = 0; lane < CHUNK; lane++) begin
        rank_index_q[lane] <= (lane == 0) ? '0 : counts[lane-1];
      end
      rank_total_q <= counts[CHUNK-1];
      rank_info_q  <= info;
      rank_chunk_q <= chunk_index_i;
      rank_last_q  <= (CHUNK_IDX_W + 1)'(chunk_index_i) + 1'b1 == chunks_i;
    end
  end

  // --------------------------------------------------------------------------
  // Flags of one chunk
  // --------------------------------------------------------------------------

  // The window starts at the first information index of the chunk in the
  // leaf-flag stage, so a leaf reads the bit of its own rank there.
  always_comb begin
    logic [     CHUNK-1:0] window_known;
    logic [     CHUNK-1:0] window_value;
    logic [CHUNK_LOG2-1:0] rank;
    window_known = window_known_q[CHUNK-1:0];
    window_value = window_value_q[CHUNK-1:0];
    for (int unsigned lane = 0; lane < CHUNK; lane++) begin
      rank             = rank_index_q[lane][CHUNK_LOG2-1:0];
      leaf_known[lane] = rank_info_q[lane] && window_known[rank];
      leaf_value[lane] = leaf_known[lane] && window_value[rank];
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      window_known_q <= by_info_known_q;
      window_value_q <= by_info_value_q;
    end else if (rank_valid_q) begin
      window_known_q <= window_known_q >> rank_total_q;
      window_value_q <= window_value_q >> rank_total_q;
    end
  end

  gw_ram_1r1w #(
      .DEPTH(CHUNKS_MAX),
      .WIDTH(2 * CHUNK)
  ) u_flags (
      .clk_i  (clk_i),
      .we_i   (rank_valid_q),
      .waddr_i(rank_chunk_q),
      .wdata_i({leaf_value, leaf_known}),
      .re_i   (rd_valid_i),
      .raddr_i(rd_chunk_i),
      .rdata_o({rd_value_o, rd_known_o})
  );

  // The last chunk is written in the cycle before done, so a read issued
  // with done already sees it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= rank_valid_q && rank_last_q;
    end
  end

  assign done_o = done_q;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  `GW_ASSERT_NEVER(a_start_busy, start_i && busy_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_load_busy, load_i && busy_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_known_left, done_q && window_known_q != '0, clk_i, rst_ni)
  `GW_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)

endmodule
