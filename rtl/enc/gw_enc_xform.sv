// ============================================================================
// gw_enc_xform.sv : polar transform and sub-block interleaver networks
// ============================================================================

module gw_enc_xform #(
  parameter int unsigned VEC_W = gw_cfg_pkg::NMAX_ENC
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      valid_i,
  input  logic [VEC_W-1:0]          vec_i,
  input  logic [12:0]               step_i,
  input  logic [gw_pkg::NLOG_W-1:0] n_log2_i,
  output logic [VEC_W-1:0]          xform_o,
  output logic [VEC_W-1:0]          subblock_o
);

  import gw_pkg::*;

  `include "gw_assert.svh"

  localparam int unsigned ROWS   = VEC_W / 64;
  localparam int unsigned ROW_AW = $clog2(ROWS);

  logic [VEC_W-1:0]             xform_rows;
  logic [ROW_AW-1:0][VEC_W-1:0] xform_across;
  logic [10-5:0][VEC_W-1:0]     subblock_by_n;

  // G_64 inside every row
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic [6:0][63:0] stage_bits;
    assign stage_bits[0] = vec_i[64*row+:64];
    for (genvar stage = 0; stage < 6; stage++) begin : g_stage
      for (genvar position = 0; position < 64; position++) begin : g_bit
        if ((position & (1 << stage)) == 0) begin : g_xor
          assign stage_bits[stage+1][position] = stage_bits[stage][position] ^
                                                 stage_bits[stage][position+(1<<stage)];
        end else begin : g_pass
          assign stage_bits[stage+1][position] = stage_bits[stage][position];
        end
      end
    end
    assign xform_rows[64*row+:64] = stage_bits[6];
  end

  // one stage across rows
  for (genvar level = 0; level < ROW_AW; level++) begin : g_level
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      if ((row & (1 << level)) == 0) begin : g_xor
        assign xform_across[level][64*row+:64] = vec_i[64*row+:64] ^ vec_i[64*(row+(1<<level))+:64];
      end else begin : g_pass
        assign xform_across[level][64*row+:64] = vec_i[64*row+:64];
      end
    end
  end

  assign xform_o = (step_i == '0) ? xform_rows : xform_across[ROW_AW'(step_i - 13'd1)];

  // y(n) = x(J(n)) for each N the encoder supports
  for (genvar stage = 5; stage <= 10; stage++) begin : g_subblock
    if ((1 << stage) <= VEC_W) begin : g_size
      localparam int unsigned BLOCK = 1 << (stage - 5);
      for (genvar position = 0; position < VEC_W; position++) begin : g_bit
        if (position < (1 << stage)) begin : g_map
          assign subblock_by_n[stage-5][position] =
            vec_i[32'(gw_tables_pkg::SUBBLOCK_PATTERN[position/BLOCK]) * BLOCK + position % BLOCK];
        end else begin : g_zero
          assign subblock_by_n[stage-5][position] = 1'b0;
        end
      end
    end else begin : g_none
      assign subblock_by_n[stage-5] = '0;
    end
  end

  assign subblock_o = subblock_by_n[n_log2_i-NLOG_W'(5)];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // N lies within the vector, and step k > 0 spans rows only below log2 N
  `GW_ASSERT(n_range_a, valid_i |-> ((n_log2_i >= NLOG_W'(5)) && ((1 << n_log2_i) <= VEC_W)), clk_i,
             rst_ni)
  `GW_ASSERT(step_range_a, (valid_i && (step_i != '0)) |-> (32'(step_i) + 6 <= 32'(n_log2_i)),
             clk_i, rst_ni)
  `GW_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)

endmodule
