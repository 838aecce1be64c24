// ============================================================================
// gw_enc_ufill.sv : one 64-position row of the u vector
// ============================================================================

module gw_enc_ufill (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             valid_i,
  input  logic [63:0][1:0] leaf_type_i,
  input  logic [63:0]      source_i,
  input  logic [4:0]       pc_acc_i,
  input  logic [2:0]       class_base_i,
  output logic [63:0]      u_o,
  output logic [6:0]       taken_o,
  output logic [4:0]       pc_acc_o
);

  import gw_pkg::*;

  `include "gw_assert.svh"

  localparam int unsigned LEVELS = 6;

  logic [63:0]      is_info;
  logic [63:0]      is_pc;
  logic [63:0][2:0] pos_class;
  logic [63:0]      info_bit;
  logic [63:0][6:0] count_scan  [LEVELS+1];
  logic [63:0][4:0] parity_scan [LEVELS+1];
  logic [63:0][6:0] prefix;
  logic [63:0][4:0] class_xor;

  // leaf index within the row, modulo 5
  function automatic logic [63:0][2:0] row_residues();
    logic [63:0][2:0] residue;
    for (int unsigned pos = 0; pos < 64; pos++) begin
      residue[pos] = 3'(pos % 5);
    end
    return residue;
  endfunction

  localparam logic [63:0][2:0] ROW_RESIDUE = row_residues();

  // position classes, the row residues rotated by the base class
  always_comb begin
    for (int unsigned pos = 0; pos < 64; pos++) begin
      logic [3:0] class_sum;
      is_info[pos]   = (leaf_type_i[pos] == LEAF_INFO);
      is_pc[pos]     = (leaf_type_i[pos] == LEAF_PC);
      class_sum      = 4'(class_base_i) + 4'(ROW_RESIDUE[pos]);
      pos_class[pos] = (class_sum >= 4'd5) ? 3'(class_sum - 4'd5) : 3'(class_sum);
    end
  end

  // information prefix counts, Kogge-Stone scan
  always_comb begin
    for (int unsigned pos = 0; pos < 64; pos++) begin
      count_scan[0][pos] = 7'(is_info[pos]);
    end
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned pos = 0; pos < 64; pos++) begin
        if (pos >= (1 << level)) begin
          count_scan[level+1][pos] = count_scan[level][pos] + count_scan[level][pos-(1<<level)];
        end else begin
          count_scan[level+1][pos] = count_scan[level][pos];
        end
      end
    end

    prefix[0] = '0;
    for (int unsigned pos = 1; pos < 64; pos++) begin
      prefix[pos] = count_scan[LEVELS][pos-1];
    end
    taken_o = count_scan[LEVELS][63];
  end

  // information bits in order
  always_comb begin
    for (int unsigned pos = 0; pos < 64; pos++) begin
      info_bit[pos] = is_info[pos] & source_i[prefix[pos][5:0]];
    end
  end

  // parity per position class, Kogge-Stone scan
  always_comb begin
    for (int unsigned pos = 0; pos < 64; pos++) begin
      parity_scan[0][pos] = '0;
      parity_scan[0][pos][pos_class[pos]] = info_bit[pos];
    end
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned pos = 0; pos < 64; pos++) begin
        if (pos >= (1 << level)) begin
          parity_scan[level+1][pos] = parity_scan[level][pos] ^ parity_scan[level][pos-(1<<level)];
        end else begin
          parity_scan[level+1][pos] = parity_scan[level][pos];
        end
      end
    end

    class_xor[0] = pc_acc_i;
    for (int unsigned pos = 1; pos < 64; pos++) begin
      class_xor[pos] = pc_acc_i ^ parity_scan[LEVELS][pos-1];
    end
    pc_acc_o = pc_acc_i ^ parity_scan[LEVELS][63];

    for (int unsigned pos = 0; pos < 64; pos++) begin
      u_o[pos] = info_bit[pos] | (is_pc[pos] & class_xor[pos][pos_class[pos]]);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // the PC classes run modulo 5, and every map entry is a defined leaf type
  `GW_ASSERT(class_range_a, valid_i |-> (class_base_i <= 3'd4), clk_i, rst_ni)
  for (genvar pos = 0; pos < 64; pos++) begin : g_check
    `GW_ASSERT(leaf_type_a, valid_i |-> (leaf_type_i[pos] != 2'd3), clk_i, rst_ni)
  end
  `GW_ASSERT_KNOWN(valid_known_a, valid_i, clk_i, rst_ni)

endmodule
