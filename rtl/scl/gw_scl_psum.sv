// ============================================================================
// gw_scl_psum.sv : partial-sum network of every slot
// ============================================================================

module gw_scl_psum
  import gw_pkg::*;
  import gw_scl_pkg::*;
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

    input logic             surv_valid_i,
    input surv_t [LMAX-1:0] surv_i,

    input logic                         done_valid_i,
    input logic [NLOG_W-1:0]            done_stage_i,
    input logic [NODE_W-1:0]            done_node_i,
    input logic [  LMAX-1:0][LANES-1:0] done_beta_i,

    input  logic [NLOG_W-1:0]            rd_stage_i,
    input  logic [NLOG_W-1:0]            rd_row_i,
    output logic [  LMAX-1:0][LANES-1:0] rd_o
);

  `include "gw_assert.svh"

  localparam int unsigned LANES_LOG2 = $clog2(LANES);
  localparam int unsigned NLOG_MAX = $clog2(NMAX_DEC);
  localparam int unsigned PS_W = NMAX_DEC - 1;

  // stage j of a slot sits at bits [2^j - 1 +: 2^j]
  typedef logic [PS_W-1:0] sums_t;

  // ---------------------------------------------------------------------------
  // Completion target
  // ---------------------------------------------------------------------------

  logic [NLOG_W-1:0] climb;
  logic [NLOG_W-1:0] target_stage;
  logic              target_valid;

  always_comb begin
    logic run;
    climb = '0;
    run   = 1'b1;
    for (int unsigned i = 0; i < NODE_W; i++) begin
      run = run && done_node_i[i];
      if (run) climb = climb + NLOG_W'(1);
    end
  end

  // a node index of all ones climbs past the root and leaves nothing to keep
  assign target_stage = done_stage_i + climb;
  assign target_valid = done_valid_i && ((done_node_i >> climb) != '0);

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------

  // every slot's sums, read across slots by the survivor map
  sums_t [LMAX-1:0] sums;
  logic  [LMAX-1:0] sums_wr;
  logic  [LMAX-1:0] sums_en;

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_slot
    sums_t source;
    sums_t chain;
    sums_t sums_d;
    sums_t sums_q;
    logic  sums_clk;

    assign source   = surv_valid_i ? sums[surv_i[slot].parent] : sums_q;

    // beta = (beta_l xor beta_r, beta_r) up the right-child chain
    assign chain[0] = done_beta_i[slot][0];
    for (genvar stage = 1; stage < NLOG_MAX; stage++) begin : g_chain
      localparam int unsigned WIDTH = 1 << stage;
      localparam int unsigned HALF = WIDTH / 2;
      localparam int unsigned BASE = WIDTH - 1;
      localparam int unsigned LOWER = HALF - 1;

      logic [WIDTH-1:0] combined;

      assign combined = {chain[LOWER+:HALF], source[LOWER+:HALF] ^ chain[LOWER+:HALF]};
      if (stage <= LANES_LOG2) begin : g_node
        assign chain[BASE+:WIDTH] = (done_stage_i == NLOG_W'(stage)) ? done_beta_i[slot][WIDTH-1:0] : combined;
      end else begin : g_upper
        assign chain[BASE+:WIDTH] = combined;
      end
    end

    for (genvar stage = 0; stage < NLOG_MAX; stage++) begin : g_write
      localparam int unsigned WIDTH = 1 << stage;
      localparam int unsigned BASE = WIDTH - 1;

      assign sums_d[BASE+:WIDTH] = (target_valid && (target_stage == NLOG_W'(stage))) ? chain[BASE+:WIDTH]
                                                                                       : source[BASE+:WIDTH];
    end

    // clock gate
    assign sums_wr[slot] = (surv_valid_i || done_valid_i) && slot_en_i[slot];
    assign sums_en[slot] = sums_wr[slot];

    gw_clk_gate #(
        .BITS(PS_W)
    ) u_gate (
        .clk_i  (clk_i),
        .en_i   (sums_en[slot]),
        .force_i(clk_on_i),
        .clk_o  (sums_clk)
    );

    always_ff @(posedge sums_clk) begin
      if (sums_wr[slot]) begin
        sums_q <= sums_d;
      end
    end

    assign sums[slot] = sums_q;
  end

  // ---------------------------------------------------------------------------
  // Row read for G
  // ---------------------------------------------------------------------------

  logic [NLOG_MAX-1:0][LMAX-1:0][LANES-1:0] view;

  for (genvar stage = 0; stage < NLOG_MAX; stage++) begin : g_view
    localparam int unsigned WIDTH = 1 << stage;
    localparam int unsigned BASE = WIDTH - 1;

    for (genvar slot = 0; slot < LMAX; slot++) begin : g_slot
      if (WIDTH < LANES) begin : g_short
        assign view[stage][slot] = LANES'(sums[slot][BASE+:WIDTH]);
      end else begin : g_rows
        localparam int unsigned ROWS = WIDTH / LANES;
        assign view[stage][slot] = sums[slot][BASE+(32'(rd_row_i)&(ROWS-1))*LANES+:LANES];
      end
    end
  end

  always_comb begin
    rd_o = '0;
    for (int unsigned stage = 0; stage < NLOG_MAX; stage++) begin
      if (rd_stage_i == NLOG_W'(stage)) rd_o = view[stage];
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `GW_ASSERT(done_stage_a, done_valid_i |-> (32'(done_stage_i) <= LANES_LOG2), clk_i, rst_ni)
  `GW_ASSERT_NEVER(sums_gate_a, |(sums_wr & ~sums_en), clk_i, rst_ni)

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      sums_gate_f : assert (!(|(sums_wr & ~sums_en)));
    end
  end
`endif

endmodule
