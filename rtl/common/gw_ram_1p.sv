// ============================================================================
// gw_ram_1p.sv : single-port RAM wrapper
// ============================================================================

module gw_ram_1p #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned GROUPS = 1,
  localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [GROUPS-1:0] group_en_i,
  input  logic [AW-1:0]     addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  output logic [WIDTH-1:0]  rdata_o
);

  `include "gw_assert.svh"

  // One-cycle read latency, no write mask, read data held until the next
  // read. With GW_MACROS defined (layout flow), arrays above MACRO_MIN_BITS
  // of the build package are tiled from ASAP7 fakeram macros. Otherwise the
  // array is behavioural and becomes flops.
  //
  // The word is split into GROUPS equal column groups. A request reads or
  // writes only the groups whose enable is set, and the read data of the
  // other groups holds. In the macro mapping each group is a whole number
  // of macro columns, so a group without enable leaves its macros idle.
`ifdef GW_MACROS
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS_ON && (DEPTH * WIDTH > gw_cfg_pkg::MACRO_MIN_BITS);
  localparam int unsigned GROUP_W = WIDTH / GROUPS;

  if ((GROUPS == 0) || (WIDTH % GROUPS != 0)) begin : g_group_check
    $error("gw_ram_1p: WIDTH must be a multiple of GROUPS");
  end

  if (USE_MACRO) begin : g_macro

    localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
    localparam int unsigned MACRO_WIDTH = gw_pkg::RAM_COL_W;
    localparam int unsigned MACRO_AW    = $clog2(MACRO_DEPTH);
    localparam int unsigned TILES_WIDE  = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned TILES_DEEP  = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned DEEP_W      = (TILES_DEEP > 1) ? $clog2(TILES_DEEP) : 1;

    if ((GROUPS > 1) && (GROUP_W % MACRO_WIDTH != 0)) begin : g_align_check
      $error("gw_ram_1p: a column group must hold whole macro columns");
    end

    logic [TILES_DEEP-1:0][TILES_WIDE*MACRO_WIDTH-1:0] tile_rdata;
    logic [TILES_WIDE*MACRO_WIDTH-1:0]                 wide_wdata;
    logic [TILES_WIDE*MACRO_WIDTH-1:0]                 wide_rdata;
    logic [DEEP_W-1:0]                                 deep_sel;
    logic [GROUPS-1:0][DEEP_W-1:0]                     deep_sel_q;

    assign wide_wdata = (TILES_WIDE * MACRO_WIDTH)'(wdata_i);
    assign deep_sel   = (TILES_DEEP > 1) ? DEEP_W'(addr_i >> MACRO_AW) : '0;

    // Each group keeps the tile of its own last read, so a group without
    // enable holds its read data also across tiles of another depth.
    for (genvar group = 0; group < GROUPS; group++) begin : g_sel
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i && group_en_i[group]) deep_sel_q[group] <= deep_sel;
      end
    end

    for (genvar deep = 0; deep < TILES_DEEP; deep++) begin : g_deep
      for (genvar wide = 0; wide < TILES_WIDE; wide++) begin : g_wide
        localparam int unsigned GROUP = (GROUPS > 1) ? wide * MACRO_WIDTH / GROUP_W : 0;

        logic tile_ce;

        assign tile_ce = req_i && (deep_sel == DEEP_W'(deep)) && group_en_i[GROUP];

        if (MACRO_DEPTH == 64) begin : g_64
          fakeram7_64x256 u_macro (
            .clk     (clk_i),
            .ce_in   (tile_ce),
            .we_in   (we_i),
            .addr_in (MACRO_AW'(addr_i)),
            .wd_in   (wide_wdata[wide*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out  (tile_rdata[deep][wide*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256
          fakeram7_256x256 u_macro (
            .clk     (clk_i),
            .ce_in   (tile_ce),
            .we_in   (we_i),
            .addr_in (MACRO_AW'(addr_i)),
            .wd_in   (wide_wdata[wide*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out  (tile_rdata[deep][wide*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    for (genvar wide = 0; wide < TILES_WIDE; wide++) begin : g_out
      localparam int unsigned GROUP = (GROUPS > 1) ? wide * MACRO_WIDTH / GROUP_W : 0;

      assign wide_rdata[wide*MACRO_WIDTH+:MACRO_WIDTH] =
          tile_rdata[deep_sel_q[GROUP]][wide*MACRO_WIDTH+:MACRO_WIDTH];
    end

    assign rdata_o = WIDTH'(wide_rdata);

  end else begin : g_flops

    // a group enable is a write mask and a read enable of its columns
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [GROUP_W-1:0] mem_q [DEPTH];
      logic [GROUP_W-1:0] rdata_q;

      always_ff @(posedge clk_i) begin
        if (req_i && group_en_i[group]) begin
          if (we_i) begin
            mem_q[addr_i] <= wdata_i[group*GROUP_W+:GROUP_W];
          end else begin
            rdata_q <= mem_q[addr_i];
          end
        end
      end

      assign rdata_o[group*GROUP_W+:GROUP_W] = rdata_q;
    end

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // The wrapper has no reset, so its checks run from the first edge. An
  // unknown enable or address makes the macro model corrupt the whole array.
  `GW_ASSERT_KNOWN(req_known_a, req_i, clk_i, 1'b1)
  `GW_ASSERT(ctrl_known_a, req_i |-> !$isunknown({we_i, addr_i, group_en_i}), clk_i, 1'b1)
  `GW_ASSERT(addr_range_a, req_i |-> (32'(addr_i) < DEPTH), clk_i, 1'b1)

endmodule
