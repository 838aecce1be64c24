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

  // stages 0 to 2 hold 56 bits together and share one gate
  localparam int unsigned GATES = NUM_REG - 2;
  localparam int unsigned ROW_W = LANES * LLR_W;

  function automatic int unsigned gate_of(input int unsigned stage);
    return (stage < 3) ? 0 : stage - 2;
  endfunction

  function automatic int unsigned gate_bits(input int unsigned gate);
    return ((gate == 0) ? 7 : 1 << (gate + 2)) * LLR_W;
  endfunction

  bank_t [NUM_REG-1:0] view_a;
  bank_t [NUM_REG-1:0] view_b;

  // ---------------------------------------------------------------------------
  // Write and gate enables
  // ---------------------------------------------------------------------------

  logic [NUM_REG-1:0][LMAX-1:0] stage_en;
  logic [NUM_REG-1:0][LMAX-1:0] stage_gate_en;
  logic [  GATES-1:0][LMAX-1:0] gate_en;

  always_comb begin
    gate_en = '0;
    for (int unsigned stage = 0; stage < NUM_REG; stage++) begin
      for (int unsigned page = 0; page < LMAX; page++) begin
        stage_en[stage][page] = wr_valid_i && (wr_stage_i == NLOG_W'(stage)) && slot_en_i[page];
        gate_en[gate_of(stage)][page] |= stage_en[stage][page];
      end
    end
    for (int unsigned stage = 0; stage < NUM_REG; stage++) begin
      stage_gate_en[stage] = gate_en[gate_of(stage)];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  // Stage k holds 2^k LLRs per page. Page p is written only by slot p.
  for (genvar page = 0; page < LMAX; page++) begin : g_page
    logic [GATES-1:0] gate_clk;

    for (genvar gate = 0; gate < GATES; gate++) begin : g_gate
      gw_clk_gate #(
          .BITS(gate_bits(gate))
      ) u_gate (
          .clk_i  (clk_i),
          .en_i   (gate_en[gate][page]),
          .force_i(clk_on_i),
          .clk_o  (gate_clk[gate])
      );
    end

    for (genvar stage = 0; stage < NUM_REG; stage++) begin : g_stage
      localparam int unsigned WIDTH = 1 << stage;
      localparam int unsigned HALF = (WIDTH > 1) ? WIDTH / 2 : 1;

      logic [WIDTH-1:0][LLR_W-1:0] llr_q;

      always_ff @(posedge gate_clk[gate_of(stage)]) begin
        if (stage_en[stage][page]) begin
          llr_q <= wr_data_i[page][WIDTH-1:0];
        end
      end

      if (WIDTH > 1) begin : g_view
        assign view_a[stage][page] = ROW_W'(llr_q[HALF-1:0]);
        assign view_b[stage][page] = ROW_W'(llr_q[WIDTH-1:WIDTH-HALF]);
      end else begin : g_none
        assign view_a[stage][page] = '0;
        assign view_b[stage][page] = '0;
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
  `GW_ASSERT_NEVER(stage_gate_a, |(stage_en & ~stage_gate_en), clk_i, rst_ni)

`ifdef FORMAL
  always_comb begin
    stage_gate_f : assert (!(|(stage_en & ~stage_gate_en)));
  end
`endif

endmodule
