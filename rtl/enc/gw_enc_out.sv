// ============================================================================
// gw_enc_out.sv : output selection, packing and output buffer
// ============================================================================

module gw_enc_out #(
  parameter int unsigned VEC_W = gw_cfg_pkg::NMAX_ENC
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // code
  input  logic [VEC_W-1:0]                    vec_i,
  input  logic [gw_pkg::NLOG_W-1:0]           n_log2_i,
  input  logic                                uplink_i,
  input  logic [gw_pkg::E_W-1:0]              e_seg_i,
  input  logic [4:0]                          rows_i,
  input  logic [9:0]                          offset_i,
  input  logic [12:0]                         count_i,

  // read position
  input  logic [9:0]                          out_pos_i,

  // uplink words from the channel interleaver
  input  logic                                tri_we_i,
  input  logic [gw_pkg::MEM_DATA_W-1:0]       tri_word_i,

  // packing
  input  logic                                out_i,
  input  logic                                flush_i,
  input  logic [gw_pkg::MEM_DATA_W-1:0]       pack_i,
  input  logic [6:0]                          pack_fill_i,
  input  logic [6:0]                          out_words_i,
  output logic [gw_pkg::MEM_DATA_W-1:0]       pack_next_o,
  output logic [6:0]                          pack_fill_next_o,
  output logic                                pack_full_o,
  output logic                                out_we_o,

  // buffer read
  input  logic                                out_re_i,
  input  logic [$clog2(gw_pkg::EMAX / gw_pkg::MEM_DATA_W)-1:0] out_raddr_i,
  output logic [gw_pkg::MEM_DATA_W-1:0]       out_rdata_o
);

  import gw_pkg::*;

  `include "gw_assert.svh"

  localparam int unsigned ROWS      = VEC_W / 64;
  localparam int unsigned ROW_AW    = $clog2(ROWS);
  localparam int unsigned OUT_WORDS = EMAX / MEM_DATA_W;

  // --------------------------------------------------------------------------
  // Output selection
  // --------------------------------------------------------------------------

  logic [63:0]       out_chunk;
  logic [6:0]        out_chunk_bits;
  logic [63:0]       row_low;
  logic [63:0]       row_high;
  logic [ROW_AW-1:0] row_index;
  logic [63:0]       pair_unused;

  // downlink: 64 bits a cycle from the circular buffer, two rows funnel-shifted
  always_comb begin
    logic [127:0] pair;
    row_index = ROW_AW'(out_pos_i >> 6);
    if (n_log2_i == 4'd5) begin
      row_low  = {vec_i[31:0], vec_i[31:0]};
      row_high = row_low;
      pair     = {row_high, row_low} >> offset_i[4:0];
    end else begin
      row_low  = vec_i[64*row_index+:64];
      row_high = (row_index == ROW_AW'(rows_i - 5'd1)) ? vec_i[63:0] : vec_i[64*(32'(row_index)+1)+:64];
      pair     = {row_high, row_low} >> offset_i[5:0];
    end
    out_chunk      = pair[63:0];
    pair_unused    = pair[127:64];
    out_chunk_bits = ((e_seg_i - E_W'(count_i) * E_W'(64)) >= E_W'(64)) ? 7'd64 :
                     7'(e_seg_i - E_W'(count_i) * E_W'(64));
    for (int unsigned position = 0; position < 64; position++) begin
      if (7'(position) >= out_chunk_bits) out_chunk[position] = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Output buffer
  // --------------------------------------------------------------------------

  logic [MEM_DATA_W-1:0] pack_next;
  logic [6:0]            pack_fill_next;
  logic                  pack_full;

  gw_ram_1r1w #(
    .DEPTH (OUT_WORDS),
    .WIDTH (MEM_DATA_W)
  ) u_out (
    .clk_i   (clk_i),
    .we_i    (out_we_o),
    .waddr_i (out_words_i[$clog2(OUT_WORDS)-1:0]),
    .wdata_i (uplink_i ? tri_word_i : flush_i ? pack_i : pack_next),
    .re_i    (out_re_i),
    .raddr_i (out_raddr_i),
    .rdata_o (out_rdata_o)
  );

  always_comb begin
    logic [7:0] fill_sum;
    pack_next = pack_i;
    fill_sum  = {1'b0, pack_fill_i};
    if (out_i && !uplink_i) begin
      pack_next[64*pack_fill_i[6]+:64] = out_chunk;
      fill_sum = {1'b0, pack_fill_i} + 8'(out_chunk_bits);
    end
    pack_full      = fill_sum[7];
    pack_fill_next = fill_sum[6:0];
  end

  assign out_we_o         = uplink_i ? tri_we_i : (out_i && pack_full) || (flush_i && (pack_fill_i != '0));
  assign pack_next_o      = pack_next;
  assign pack_fill_next_o = pack_fill_next;
  assign pack_full_o      = pack_full;

  logic unused;
  assign unused = ^pair_unused;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT(out_buffer_room, out_we_o |-> (out_words_i < 7'(OUT_WORDS)), clk_i, rst_ni)

endmodule
