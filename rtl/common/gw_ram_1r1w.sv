// ============================================================================
// gw_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module gw_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned AW   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk_i,
  input  logic             we_i,
  input  logic [AW-1:0]    waddr_i,
  input  logic [WIDTH-1:0] wdata_i,
  input  logic             re_i,
  input  logic [AW-1:0]    raddr_i,
  output logic [WIDTH-1:0] rdata_o
);

  `include "gw_assert.svh"

  // One-cycle read latency, read data held until the next read. A read of the
  // row written in the same cycle returns the old contents from flops, but the
  // macros do not specify that word, so a user must not depend on it.

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------

  // Areas in nm2 of the ASAP7 fakeregfile macros, and of one flop bit with
  // its share of the read multiplexer as measured after synthesis.
  localparam int unsigned     RF_KINDS      = 3;
  localparam longint unsigned HOLD_BIT_AREA = 450000;

  function automatic int unsigned rf_rows(input int unsigned kind);
    return (kind == 0) ? 32 : (kind == 1) ? 64 : 128;
  endfunction

  function automatic int unsigned rf_bits(input int unsigned kind);
    return (kind == 0) ? 46 : 64;
  endfunction

  function automatic longint unsigned rf_area(input int unsigned kind);
    return (kind == 0) ? 82413000 : (kind == 1) ? 229324000 : 275188000;
  endfunction

  function automatic longint unsigned tiled_area(input int unsigned kind);
    int unsigned tiles;
    tiles = ((WIDTH + rf_bits(kind) - 1) / rf_bits(kind)) * ((DEPTH + rf_rows(kind) - 1) / rf_rows(kind));
    return 64'(tiles) * rf_area(kind) + 64'(WIDTH) * HOLD_BIT_AREA;
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < RF_KINDS; kind++) begin
      if (tiled_area(kind) < tiled_area(best)) best = kind;
    end
    return best;
  endfunction

  // With GW_MACROS defined (layout flow), an array is tiled from fakeregfile
  // macros when that takes less than half the area of flops; otherwise the
  // array is behavioural and becomes flops.
`ifdef GW_MACROS
  localparam longint unsigned FLOP_BIT_AREA = 800000;
  localparam int unsigned     KIND          = best_kind();
  localparam bit              USE_MACRO     = (DEPTH >= 8) &&
                                              (2 * tiled_area(KIND) < 64'(DEPTH * WIDTH) * FLOP_BIT_AREA);
`else
  localparam int unsigned     KIND          = 0;
  localparam bit              USE_MACRO     = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro

    // ------------------------------------------------------------------------
    // Macro tiles
    // ------------------------------------------------------------------------

    localparam int unsigned MACRO_ROWS = rf_rows(KIND);
    localparam int unsigned MACRO_BITS = rf_bits(KIND);
    localparam int unsigned MACRO_AW   = $clog2(MACRO_ROWS);
    localparam int unsigned TILES_WIDE = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int unsigned TILES_DEEP = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
    localparam int unsigned DEEP_W     = (TILES_DEEP > 1) ? $clog2(TILES_DEEP) : 1;
    localparam int unsigned WIDE_BITS  = TILES_WIDE * MACRO_BITS;

    logic [TILES_DEEP-1:0][WIDE_BITS-1:0] tile_rdata;
    logic [ WIDE_BITS-1:0]                wide_wdata;
    logic [ MACRO_AW-1:0]                 macro_waddr;
    logic [ MACRO_AW-1:0]                 macro_raddr;
    logic [   DEEP_W-1:0]                 write_tile;
    logic [   DEEP_W-1:0]                 read_tile;
    logic [   DEEP_W-1:0]                 read_tile_q;
    logic                                 read_q;
    logic [    WIDTH-1:0]                 hold_q;
    logic [    WIDTH-1:0]                 read_data;

    assign wide_wdata  = WIDE_BITS'(wdata_i);
    assign macro_waddr = MACRO_AW'(waddr_i);
    assign macro_raddr = MACRO_AW'(raddr_i);
    assign write_tile  = (TILES_DEEP > 1) ? DEEP_W'(waddr_i >> MACRO_AW) : '0;
    assign read_tile   = (TILES_DEEP > 1) ? DEEP_W'(raddr_i >> MACRO_AW) : '0;

    for (genvar deep = 0; deep < TILES_DEEP; deep++) begin : g_deep
      logic tile_we;
      logic tile_re;

      assign tile_we = we_i && (write_tile == DEEP_W'(deep));
      assign tile_re = re_i && (read_tile == DEEP_W'(deep));

      for (genvar wide = 0; wide < TILES_WIDE; wide++) begin : g_wide
        if (KIND == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk      (clk_i),
            .wclk      (clk_i),
            .ren_in    (tile_re),
            .raddr_in  (macro_raddr),
            .wen_in    (tile_we),
            .waddr_in  (macro_waddr),
            .wdata_in  (wide_wdata[wide*MACRO_BITS+:MACRO_BITS]),
            .wmask_in  ({MACRO_BITS{1'b1}}),
            .rdata_out (tile_rdata[deep][wide*MACRO_BITS+:MACRO_BITS])
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk      (clk_i),
            .wclk      (clk_i),
            .ren_in    (tile_re),
            .raddr_in  (macro_raddr),
            .wen_in    (tile_we),
            .waddr_in  (macro_waddr),
            .wdata_in  (wide_wdata[wide*MACRO_BITS+:MACRO_BITS]),
            .wmask_in  ({MACRO_BITS{1'b1}}),
            .rdata_out (tile_rdata[deep][wide*MACRO_BITS+:MACRO_BITS])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk      (clk_i),
            .wclk      (clk_i),
            .ren_in    (tile_re),
            .raddr_in  (macro_raddr),
            .wen_in    (tile_we),
            .waddr_in  (macro_waddr),
            .wdata_in  (wide_wdata[wide*MACRO_BITS+:MACRO_BITS]),
            .wmask_in  ({MACRO_BITS{1'b1}}),
            .rdata_out (tile_rdata[deep][wide*MACRO_BITS+:MACRO_BITS])
          );
        end
      end
    end

    // ------------------------------------------------------------------------
    // Read hold
    // ------------------------------------------------------------------------

    // The macro output is undefined after a cycle without a read, so the
    // last read word is kept in flops.
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      if (re_i) begin
        read_tile_q <= read_tile;
      end
      if (read_q) begin
        hold_q <= read_data;
      end
    end

    assign read_data = WIDTH'(tile_rdata[read_tile_q]);
    assign rdata_o   = read_q ? read_data : hold_q;

  end else begin : g_flops

    logic [WIDTH-1:0] mem_q [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // The wrapper has no reset, so its checks run from the first edge.
  `GW_ASSERT_KNOWN(enable_known_a, {we_i, re_i}, clk_i, 1'b1)
  `GW_ASSERT(waddr_known_a, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `GW_ASSERT(raddr_known_a, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)
  `GW_ASSERT(waddr_range_a, we_i |-> (32'(waddr_i) < DEPTH), clk_i, 1'b1)
  `GW_ASSERT(raddr_range_a, re_i |-> (32'(raddr_i) < DEPTH), clk_i, 1'b1)

  // gw_recovery_fold reads a row in the cycle it writes it and then takes
  // its own forwarded write instead of the read word, so this is a cover
  // point rather than an assertion.
  `GW_COVER(same_row_c, we_i && re_i && (waddr_i == raddr_i), clk_i, 1'b1)

endmodule
