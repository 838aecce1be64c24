// ============================================================================
// gw_enc_ilv.sv : one group of the input bit interleaver
// ============================================================================

module gw_enc_ilv #(
  parameter int unsigned VEC_W   = gw_cfg_pkg::NMAX_ENC,
  parameter int unsigned ILV_MAX = 164
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               valid_i,
  input  logic [4:0]         group_i,
  input  logic [7:0]         skip_i,
  input  logic [VEC_W-1:0]   c_i,
  input  logic [ILV_MAX-1:0] cil_i,
  input  logic [7:0]         cil_count_i,
  output logic [ILV_MAX-1:0] cil_o,
  output logic [3:0]         count_o
);

  `include "gw_assert.svh"

  localparam int unsigned VEC_AW = $clog2(VEC_W);
  localparam int unsigned GROUPS = (ILV_MAX + 7) / 8;

  logic [7:0]      ilv_valid;
  logic [7:0]      ilv_bits;
  logic [7:0][3:0] ilv_prefix;

  always_comb begin
    logic [3:0] running;
    running = '0;
    for (int unsigned member = 0; member < 8; member++) begin
      int unsigned entry;
      logic [7:0]  pattern;
      entry   = 32'(group_i) * 8 + member;
      pattern = (entry < ILV_MAX) ? gw_tables_pkg::INPUT_IL_PATTERN[entry] : 8'd0;
      ilv_valid[member]  = (entry < ILV_MAX) && (pattern >= skip_i);
      ilv_bits[member]   = ilv_valid[member] & c_i[VEC_AW'(pattern - skip_i)];
      ilv_prefix[member] = running;
      running            = running + 4'(ilv_valid[member]);
    end
    count_o = running;

    cil_o = cil_i;
    for (int unsigned member = 0; member < 8; member++) begin
      if (ilv_valid[member]) begin
        cil_o[8'(cil_count_i + 8'(ilv_prefix[member]))] = ilv_bits[member];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // the skip leaves K pattern entries, so every source bit lies below K
  `GW_ASSERT(group_range_a, valid_i |-> (32'(group_i) < GROUPS), clk_i, rst_ni)
  `GW_ASSERT(skip_range_a, valid_i |-> (32'(skip_i) < ILV_MAX), clk_i, rst_ni)
  `GW_ASSERT(fill_range_a, valid_i |-> (32'(cil_count_i) + 32'(count_o) <= ILV_MAX), clk_i, rst_ni)
  `GW_ASSERT(source_range_a, valid_i |-> (32'(cil_count_i) + 32'(count_o) <= ILV_MAX - 32'(skip_i)),
             clk_i, rst_ni)
  `GW_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)

endmodule
