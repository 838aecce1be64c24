// ============================================================================
// gw_scl_sram.sv : stage LLR memories by parity and half
// ============================================================================

module gw_scl_sram
  import gw_pkg::*;
#(
    parameter int unsigned LANES    = 64,
    parameter int unsigned LMAX     = 8,
    parameter int unsigned NMAX_DEC = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // slots of the running attempt, and CTRL bit 5
    input logic [LMAX-1:0] slot_en_i,
    input logic            clk_on_i,

    // read and write requests of the next cycle
    input logic              rd_valid_i,
    input logic [NLOG_W-1:0] rd_stage_i,
    input logic [NLOG_W-1:0] rd_row_i,
    input logic              wr_valid_i,
    input logic [NLOG_W-1:0] wr_stage_i,
    input logic [NLOG_W-1:0] wr_row_i,

    // write data of this cycle
    input  logic [LMAX-1:0][LANES-1:0][LLR_W-1:0] wr_data_i,
    output logic [LMAX-1:0][LANES-1:0][LLR_W-1:0] lower_o,
    output logic [LMAX-1:0][LANES-1:0][LLR_W-1:0] upper_o
);

  `include "gw_assert.svh"

  localparam int unsigned LANES_LOG2 = $clog2(LANES);
  localparam int unsigned NLOG_MAX = $clog2(NMAX_DEC);
  localparam int unsigned WORD_W = LMAX * LANES * LLR_W;

  // Column groups are whole macro columns. A slot row of 512 bits makes one
  // group per slot, and a word below one column makes a single group.
  localparam int unsigned SLOT_W    = LANES * LLR_W;
  localparam int unsigned COL_SLOTS = (SLOT_W >= RAM_COL_W)     ? 1 :
                                      (WORD_W <= RAM_COL_W)     ? LMAX : RAM_COL_W / SLOT_W;
  localparam int unsigned COLS      = LMAX / COL_SLOTS;

  // rows in one half of the largest stage
  localparam int unsigned TOP_ROWS = (NLOG_MAX > LANES_LOG2 + 2) ? 1 << (NLOG_MAX - 2 - LANES_LOG2) : 1;

  // Stages share one pair of memories when no F or G reads a row while the
  // one before it is still being written, which holds up to two rows per
  // half. Larger stages split the memories by stage parity.
  localparam bit SPLIT = (TOP_ROWS > COST_READ_LAT);
  localparam int unsigned GROUPS = SPLIT ? 2 : 1;

  // rows in one half of the largest stage of this group, doubled
  function automatic int unsigned group_depth(input int unsigned group);
    int unsigned depth;
    depth = 2;
    for (int unsigned stage = LANES_LOG2 + 1; stage < NLOG_MAX; stage++) begin
      if (!SPLIT || ((stage % 2) == group)) depth = 2 * (1 << (stage - 1 - LANES_LOG2));
    end
    return depth;
  endfunction

  // ---------------------------------------------------------------------------
  // Addresses
  // ---------------------------------------------------------------------------

  // Stage k keeps its lower rows in bank 0 and its upper rows in bank 1, both
  // at address h + row with h = 2^(k-1-log2 P), so stages never overlap.
  function automatic logic [NLOG_W-1:0] half_rows_of(input logic [NLOG_W-1:0] stage);
    return NLOG_W'(1) << (stage - NLOG_W'(LANES_LOG2 + 1));
  endfunction

  logic [NLOG_W-1:0] rd_half_rows;
  logic [NLOG_W-1:0] wr_half_rows;
  logic [NLOG_W-1:0] rd_addr;
  logic [NLOG_W-1:0] wr_addr;
  logic              wr_bank;
  logic              rd_group;
  logic              wr_group;

  assign rd_half_rows = half_rows_of(rd_stage_i);
  assign wr_half_rows = half_rows_of(wr_stage_i);
  assign rd_addr      = rd_half_rows | rd_row_i;
  assign wr_addr      = wr_half_rows | (wr_row_i & (wr_half_rows - NLOG_W'(1)));
  assign wr_bank      = |(wr_row_i & wr_half_rows);
  assign rd_group     = SPLIT && rd_stage_i[0];
  assign wr_group     = SPLIT && wr_stage_i[0];

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Requests of this cycle
  // ---------------------------------------------------------------------------

  // The requests as issued, decoded in the cycle they apply to, for the
  // checks below and the page tags of the datapath
  logic              rd_valid_q;
  logic [NLOG_W-1:0] rd_stage_q;
  logic [NLOG_W-1:0] rd_row_q;
  logic              wr_valid_q;
  logic [NLOG_W-1:0] wr_stage_q;
  logic [NLOG_W-1:0] wr_row_q;
  logic [NLOG_W-1:0] cur_wr_half_rows;
  logic [NLOG_W-1:0] cur_rd_addr;
  logic [NLOG_W-1:0] cur_wr_addr;
  logic              cur_wr_bank;
  logic              cur_rd_group;
  logic              cur_wr_group;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_stage_q <= '0;
      rd_row_q   <= '0;
      wr_valid_q <= 1'b0;
      wr_stage_q <= '0;
      wr_row_q   <= '0;
    end else begin
      rd_valid_q <= rd_valid_i;
      rd_stage_q <= rd_stage_i;
      rd_row_q   <= rd_row_i;
      wr_valid_q <= wr_valid_i;
      wr_stage_q <= wr_stage_i;
      wr_row_q   <= wr_row_i;
    end
  end

  assign cur_wr_half_rows = half_rows_of(wr_stage_q);
  assign cur_rd_addr      = half_rows_of(rd_stage_q) | rd_row_q;
  assign cur_wr_addr      = cur_wr_half_rows | (wr_row_q & (cur_wr_half_rows - NLOG_W'(1)));
  assign cur_wr_bank      = |(wr_row_q & cur_wr_half_rows);
  assign cur_rd_group     = SPLIT && rd_stage_q[0];
  assign cur_wr_group     = SPLIT && wr_stage_q[0];
`endif

  // ---------------------------------------------------------------------------
  // Column groups of the running attempt
  // ---------------------------------------------------------------------------

  logic [COLS-1:0] col_live;

  for (genvar col = 0; col < COLS; col++) begin : g_col
    assign col_live[col] = |slot_en_i[col*COL_SLOTS+:COL_SLOTS];
  end

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------

  // Every macro enable, write enable and address is a flop decided one cycle
  // ahead, because each of them fans out to all tiles of a bank (32 at
  // LMAX = 16) and leaves no time for decode logic in front of that load.
  logic [GROUPS-1:0][1:0][WORD_W-1:0] rdata;
  logic                               out_group_q;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int unsigned DEPTH = group_depth(group);
    localparam int unsigned AW = $clog2(DEPTH);

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic          rd_hit;
      logic          wr_hit;
      logic            req_q;
      logic            we_q;
      logic [  AW-1:0] addr_q;
      logic [COLS-1:0] col_en_q;

      assign rd_hit = rd_valid_i && (rd_group == 1'(group));
      assign wr_hit = wr_valid_i && (wr_group == 1'(group)) && (wr_bank == 1'(bank));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          req_q    <= 1'b0;
          we_q     <= 1'b0;
          addr_q   <= '0;
          col_en_q <= '0;
        end else begin
          req_q    <= rd_hit || wr_hit;
          we_q     <= wr_hit;
          addr_q   <= AW'(wr_hit ? wr_addr : rd_addr);
          col_en_q <= col_live | {COLS{clk_on_i}};
        end
      end

      // With CTRL bit 5 set, idle columns are written with the zero outputs
      // of their held lanes. No live slot reads them.
      gw_ram_1p #(
          .DEPTH (DEPTH),
          .WIDTH (WORD_W),
          .GROUPS(COLS)
      ) u_ram (
          .clk_i     (clk_i),
          .req_i     (req_q),
          .we_i      (we_q),
          .group_en_i(col_en_q),
          .addr_i    (addr_q),
          .wdata_i   (wr_data_i),
          .rdata_o   (rdata[group][bank])
      );

      `GW_ASSERT_NEVER(port_clash_a, rd_hit && wr_hit, clk_i, rst_ni)
      `GW_ASSERT_NEVER(col_miss_a, req_q && |(col_live & ~col_en_q), clk_i, rst_ni)

`ifndef SYNTHESIS
      // the early flops must equal the decode of the same-cycle request
      logic cur_rd_hit;
      logic cur_wr_hit;

      assign cur_rd_hit = rd_valid_q && (cur_rd_group == 1'(group));
      assign cur_wr_hit = wr_valid_q && (cur_wr_group == 1'(group)) && (cur_wr_bank == 1'(bank));

      `GW_ASSERT(req_early_a, req_q == (cur_rd_hit || cur_wr_hit), clk_i, rst_ni)
      `GW_ASSERT(we_early_a, we_q == cur_wr_hit, clk_i, rst_ni)
      `GW_ASSERT(addr_early_a, req_q |-> (addr_q == AW'(cur_wr_hit ? cur_wr_addr : cur_rd_addr)),
                 clk_i, rst_ni)
`endif
    end
  end

  // output select of the last read
  logic rd_now_q;
  logic rd_now_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_now_q       <= 1'b0;
      rd_now_group_q <= 1'b0;
      out_group_q    <= 1'b0;
    end else begin
      rd_now_q       <= rd_valid_i;
      rd_now_group_q <= rd_group;
      if (rd_now_q) out_group_q <= rd_now_group_q;
    end
  end

  if (SPLIT) begin : g_split
    assign lower_o = rdata[out_group_q][0];
    assign upper_o = rdata[out_group_q][1];
  end else begin : g_shared
    assign lower_o = rdata[0][0];
    assign upper_o = rdata[0][1];
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `GW_ASSERT(rd_stage_a,
             rd_valid_i |-> ((32'(rd_stage_i) > LANES_LOG2) && (32'(rd_stage_i) < NLOG_MAX)),
             clk_i, rst_ni)
  `GW_ASSERT(wr_stage_a,
             wr_valid_i |-> ((32'(wr_stage_i) > LANES_LOG2) && (32'(wr_stage_i) < NLOG_MAX)),
             clk_i, rst_ni)

  // A stage row index is NLOG_W bits wide, so the largest stage spans 16 rows.
  if ((LANES < GROUP_LLRS) || (LANES > 64) || (LANES != (1 << LANES_LOG2)) ||
      (NMAX_DEC > 16 * LANES)) begin : g_lanes_check
    $error("gw_scl_sram: LANES must be a power of two from 8 to 64 and at least NMAX_DEC / 16");
  end
  if ((COL_SLOTS * COLS != LMAX) || ((COLS > 1) && ((COL_SLOTS * SLOT_W) % RAM_COL_W != 0))) begin : g_col_check
    $error("gw_scl_sram: a column group must hold whole slots and whole macro columns");
  end
  if ((NMAX_DEC < 32) || (NMAX_DEC > NMAX) || (NMAX_DEC != (1 << NLOG_MAX))) begin : g_nmax_check
    $error("gw_scl_sram: NMAX_DEC must be a power of two from 32 to 1024");
  end

endmodule
