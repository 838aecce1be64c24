// ============================================================================
// gw_scl_chan.sv : recovered channel LLR buffer, paired-row reads
// ============================================================================

module gw_scl_chan
  import gw_pkg::*;
#(
    parameter int unsigned LANES    = 64,
    parameter int unsigned NMAX_DEC = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    llr_wr_valid_i,
    input llr_wr_t llr_wr_i,

    input logic              rd_valid_i,
    input logic              rd_half_i,
    input logic [NLOG_W-1:0] rd_n_log2_i,
    input logic [NLOG_W-1:0] rd_row_i,

    output logic [LANES-1:0][LLR_W-1:0] a_o,
    output logic [LANES-1:0][LLR_W-1:0] b_o
);

  `include "gw_assert.svh"

  // ---------------------------------------------------------------------------
  // Layout
  // ---------------------------------------------------------------------------

  // Column c of a row holds one 8-LLR group. Group g sits in column
  // (g mod GPR) + GPR * parity(g / GPR), so the lower and upper halves of any
  // output row fall in different columns for every N.
  localparam int unsigned LANES_LOG2 = $clog2(LANES);
  localparam int unsigned GPR = LANES / GROUP_LLRS;
  localparam int unsigned GPR_LOG2 = $clog2(GPR);
  localparam int unsigned COLS = 2 * GPR;
  localparam int unsigned ROWS_HALF = (NMAX_DEC / (2 * LANES) > 1) ? NMAX_DEC / (2 * LANES) : 1;
  localparam int unsigned ROW_AW = (ROWS_HALF > 1) ? $clog2(ROWS_HALF) : 1;
  localparam int unsigned COL_DEPTH = HALVES * ROWS_HALF;
  localparam int unsigned COL_AW = $clog2(COL_DEPTH);
  localparam int unsigned GROUP_W = GROUP_LLRS * LLR_CH_W;
  localparam int unsigned GROW_W = (GROUP_ADDR_W > GPR_LOG2) ? GROUP_ADDR_W - GPR_LOG2 : 1;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------

  logic [GROW_W-1:0] wr_group_row;
  logic [GPR_LOG2:0] wr_col;
  logic [COL_AW-1:0] wr_addr;

  assign wr_group_row = GROW_W'(llr_wr_i.addr >> GPR_LOG2);
  assign wr_addr      = COL_AW'({llr_wr_i.half, ROW_AW'(wr_group_row >> 1)});

  if (GPR_LOG2 > 0) begin : g_cols
    assign wr_col = {^wr_group_row, llr_wr_i.addr[GPR_LOG2-1:0]};
  end else begin : g_col_pair
    assign wr_col = ^wr_group_row;
  end

  // ---------------------------------------------------------------------------
  // Read addresses
  // ---------------------------------------------------------------------------

  logic              wide;
  logic [NLOG_W-1:0] upper_row;
  logic              row_parity;
  logic [COL_AW-1:0] addr_lower;
  logic [COL_AW-1:0] addr_upper;

  assign wide       = (32'(rd_n_log2_i) > LANES_LOG2);
  assign upper_row  = rd_row_i | (NLOG_W'(1) << (rd_n_log2_i - NLOG_W'(LANES_LOG2 + 1)));
  assign row_parity = wide && (^rd_row_i);
  assign addr_lower = COL_AW'({rd_half_i, ROW_AW'(wide ? (rd_row_i >> 1) : '0)});
  assign addr_upper = COL_AW'({rd_half_i, ROW_AW'(wide ? (upper_row >> 1) : '0)});

  // ---------------------------------------------------------------------------
  // Column memories
  // ---------------------------------------------------------------------------

  logic [COLS-1:0][GROUP_W-1:0] col_rdata;

  for (genvar col = 0; col < COLS; col++) begin : g_col
    logic              col_parity;
    logic [COL_AW-1:0] col_raddr;

    assign col_parity = (col >= GPR);
    assign col_raddr  = (col_parity == row_parity) ? addr_lower : addr_upper;

    gw_ram_1r1w #(
        .DEPTH(COL_DEPTH),
        .WIDTH(GROUP_W)
    ) u_col (
        .clk_i  (clk_i),
        .we_i   (llr_wr_valid_i && (wr_col == (GPR_LOG2 + 1)'(col))),
        .waddr_i(wr_addr),
        .wdata_i(llr_wr_i.data),
        .re_i   (rd_valid_i),
        .raddr_i(col_raddr),
        .rdata_o(col_rdata[col])
    );
  end

  // ---------------------------------------------------------------------------
  // Steering
  // ---------------------------------------------------------------------------

  logic                            wide_q;
  logic                            parity_q;
  logic [NLOG_W-1:0]               n_log2_q;
  logic [ LANES-1:0][LLR_CH_W-1:0] low_half;
  logic [ LANES-1:0][LLR_CH_W-1:0] high_half;
  logic [ LANES-1:0][LLR_CH_W-1:0] a_raw;
  logic [ LANES-1:0][LLR_CH_W-1:0] b_raw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wide_q   <= 1'b0;
      parity_q <= 1'b0;
      n_log2_q <= '0;
    end else if (rd_valid_i) begin
      wide_q   <= wide;
      parity_q <= row_parity;
      n_log2_q <= rd_n_log2_i;
    end
  end

  assign low_half  = col_rdata[GPR-1:0];
  assign high_half = col_rdata[COLS-1:GPR];

  // short codes keep the whole codeword in the low half
  always_comb begin
    if (wide_q) begin
      a_raw = parity_q ? high_half : low_half;
      b_raw = parity_q ? low_half : high_half;
    end else begin
      a_raw = low_half;
      b_raw = low_half >> (LLR_CH_W * (1 << (n_log2_q - NLOG_W'(1))));
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_extend
    assign a_o[lane] = LLR_W'(signed'(a_raw[lane]));
    assign b_o[lane] = LLR_W'(signed'(b_raw[lane]));
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `GW_ASSERT_NEVER(group_range_a, llr_wr_valid_i && (32'(llr_wr_i.addr) >= NMAX_DEC / GROUP_LLRS),
                   clk_i, rst_ni)

endmodule
