// ============================================================================
// gw_scl_regs.sv : small-stage LLR registers and page crossbar
// ============================================================================

module gw_scl_regs
  import gw_pkg::*;
#(
    parameter int unsigned LANES   = 64,
    parameter int unsigned LMAX    = 8,
    parameter int unsigned NUM_REG = 7,
    localparam int unsigned PAGE_W = (LMAX > 1) ? $clog2(LMAX) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // slots of the running attempt, and CTRL bit 5
    input logic [LMAX-1:0] slot_en_i,
    input logic            clk_on_i,

    input logic                                    wr_valid_i,
    input logic [NLOG_W-1:0]                       wr_stage_i,
    input logic [  LMAX-1:0][LANES-1:0][LLR_W-1:0] wr_data_i,

    input  logic                                     rd_valid_i,
    input  logic [NLOG_W-1:0]                        rd_stage_i,
    input  logic [  LMAX-1:0][PAGE_W-1:0]            rd_page_i,
    output logic [  LMAX-1:0][ LANES-1:0][LLR_W-1:0] a_o,
    output logic [  LMAX-1:0][ LANES-1:0][LLR_W-1:0] b_o
);

  `include "gw_assert.svh"

  typedef logic [LMAX-1:0][LANES-1:0][LLR_W-1:0] bank_t;

  bank_t [NUM_REG-1:0] view_a;
  bank_t [NUM_REG-1:0] view_b;

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  // Stage k holds 2^k LLRs per page. Page p is written only by slot p.
  for (genvar stage = 0; stage < NUM_REG; stage++) begin : g_stage
    localparam int unsigned WIDTH = 1 << stage;
    localparam int unsigned HALF = (WIDTH > 1) ? WIDTH / 2 : 1;

    logic [LMAX-1:0][WIDTH-1:0][LLR_W-1:0] llr_q;

    always_ff @(posedge clk_i) begin
      if (wr_valid_i && (wr_stage_i == NLOG_W'(stage))) begin
        for (int unsigned page = 0; page < LMAX; page++) begin
          llr_q[page] <= wr_data_i[page][WIDTH-1:0];
        end
      end
    end

    always_comb begin
      view_a[stage] = '0;
      view_b[stage] = '0;
      for (int unsigned page = 0; page < LMAX; page++) begin
        if (WIDTH > 1) begin
          view_a[stage][page][HALF-1:0] = llr_q[page][HALF-1:0];
          view_b[stage][page][HALF-1:0] = llr_q[page][WIDTH-1:WIDTH-HALF];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Crossbar
  // ---------------------------------------------------------------------------

  bank_t src_a;
  bank_t src_b;

  always_comb begin
    src_a = '0;
    src_b = '0;
    for (int unsigned stage = 0; stage < NUM_REG; stage++) begin
      if (rd_stage_i == NLOG_W'(stage)) begin
        src_a = view_a[stage];
        src_b = view_b[stage];
      end
    end
  end

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_xbar
    assign a_o[slot] = src_a[rd_page_i[slot]];
    assign b_o[slot] = src_b[rd_page_i[slot]];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // Stage 0 holds one LLR and has no halves to read. A read of the stage
  // being written would return the old LLRs.
  `GW_ASSERT(wr_stage_range_a, wr_valid_i |-> (32'(wr_stage_i) < NUM_REG), clk_i, rst_ni)
  `GW_ASSERT(rd_stage_range_a, rd_valid_i |-> ((rd_stage_i != '0) && (32'(rd_stage_i) < NUM_REG)),
             clk_i, rst_ni)
  `GW_ASSERT_NEVER(rd_wr_same_a, rd_valid_i && wr_valid_i && (rd_stage_i == wr_stage_i), clk_i,
                   rst_ni)
  for (genvar slot = 0; slot < LMAX; slot++) begin : g_page_check
    `GW_ASSERT(rd_page_range_a, rd_valid_i |-> (32'(rd_page_i[slot]) < LMAX), clk_i, rst_ni)
  end
  `GW_ASSERT_KNOWN(valid_known_a, {wr_valid_i, rd_valid_i}, clk_i, rst_ni)

endmodule
