// ============================================================================
// gw_enc_tri.sv : uplink channel interleaver, one row group a cycle
// ============================================================================

module gw_enc_tri #(
  parameter int unsigned VEC_W = gw_cfg_pkg::NMAX_ENC
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // code
  input  logic [VEC_W-1:0]              vec_i,
  input  logic [10:0]                   n_full_i,
  input  logic [gw_pkg::E_W-1:0]        e_seg_i,
  input  logic [9:0]                    offset_i,

  // control
  input  logic                          clear_i,
  input  logic                          load_i,
  input  logic                          flush_i,
  output logic                          busy_o,
  output logic                          last_o,

  // output words
  output logic                          word_we_o,
  output logic [gw_pkg::MEM_DATA_W-1:0] word_o
);

  import gw_pkg::*;

  `include "gw_assert.svh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned LANES     = ENC_TRI_LANES;
  localparam int unsigned LANE_W    = $clog2(LANES + 1);
  localparam int unsigned SIDE_MAX  = 128;
  localparam int unsigned SIDE_W    = $clog2(SIDE_MAX + 1);
  localparam int unsigned INDEX_W   = E_W;
  localparam int unsigned POS_W     = $clog2(VEC_W);
  localparam int unsigned WORD_W    = 32;
  localparam int unsigned WORDS     = VEC_W / WORD_W;
  localparam int unsigned WORD_AW   = $clog2(WORDS);
  localparam int unsigned BIT_AW    = $clog2(WORD_W);
  localparam int unsigned FILL_W    = $clog2(MEM_DATA_W);
  localparam int unsigned SHIFT_W   = MEM_DATA_W + LANES;

  // --------------------------------------------------------------------------
  // Triangle side
  // --------------------------------------------------------------------------

  // The side T is the smallest with T (T + 1) / 2 >= E. Every side s with
  // s (s - 1) / 2 < E is at most T, so those flags form a prefix and T is
  // the one flag whose successor is clear.
  logic [SIDE_MAX:1] side_below;
  logic [SIDE_W-1:0] side;

  always_comb begin
    for (int unsigned s = 1; s <= SIDE_MAX; s++) begin
      side_below[s] = (32'(e_seg_i) > s * (s - 1) / 2);
    end
    side = '0;
    for (int unsigned s = 1; s <= SIDE_MAX; s++) begin
      if (side_below[s] && ((s == SIDE_MAX) || !side_below[(s%SIDE_MAX)+1])) begin
        side = side | SIDE_W'(s);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Job constants
  // --------------------------------------------------------------------------

  // Lane b reads row g LANES + b of each column. Its first row starts at
  // b T - b (b - 1) / 2, and LANES rows further on start
  // LANES (T - r) - LANES (LANES - 1) / 2 later, a step that shrinks by
  // LANES^2 per group.
  logic [SIDE_W-1:0]                   side_q;
  logic [9:0]                          offset_q;
  logic [POS_W-1:0]                    mask_q;
  logic [INDEX_W-1:0]                  limit_q;
  logic [LANES-1:0][INDEX_W-1:0]       row_start_q;
  logic [LANES-1:0][INDEX_W-1:0]       step_start_q;

  always_ff @(posedge clk_i) begin
    side_q   <= side;
    offset_q <= offset_i;
    mask_q   <= POS_W'(n_full_i - 11'd1);
    limit_q  <= INDEX_W'(e_seg_i) + INDEX_W'(offset_i);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      row_start_q[lane]  <= INDEX_W'(lane) * INDEX_W'(side_q) - INDEX_W'(lane * (lane - 1) / 2);
      step_start_q[lane] <= INDEX_W'(LANES) * (INDEX_W'(side_q) - INDEX_W'(lane))
                            - INDEX_W'(LANES * (LANES - 1) / 2);
    end
  end

  // --------------------------------------------------------------------------
  // Row groups
  // --------------------------------------------------------------------------

  // Positions run on offset + row-major index without a wrap, so a lane is
  // valid when its position is below E + offset. The code bit is then at
  // the position modulo N.
  logic                                issue_q;
  logic [SIDE_W-1:0]                   column_left_q;
  logic [SIDE_W-1:0]                   group_left_q;
  logic [LANES-1:0][INDEX_W-1:0]       lane_column_q;
  logic [LANES-1:0][INDEX_W-1:0]       lane_index_q;
  logic [LANES-1:0][INDEX_W-1:0]       lane_step_q;
  logic                                column_end;
  logic                                final_group;

  assign column_end  = (group_left_q <= SIDE_W'(LANES));
  assign final_group = issue_q && column_end && (column_left_q == SIDE_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q       <= 1'b0;
      column_left_q <= '0;
      group_left_q  <= '0;
    end else if (load_i) begin
      issue_q       <= 1'b1;
      column_left_q <= side_q;
      group_left_q  <= side_q;
    end else if (issue_q) begin
      if (final_group) begin
        issue_q <= 1'b0;
      end else if (column_end) begin
        column_left_q <= column_left_q - SIDE_W'(1);
        group_left_q  <= column_left_q - SIDE_W'(1);
      end else begin
        group_left_q <= group_left_q - SIDE_W'(LANES);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (load_i) begin
        lane_column_q[lane] <= row_start_q[lane] + INDEX_W'(offset_q);
        lane_index_q[lane]  <= row_start_q[lane] + INDEX_W'(offset_q);
        lane_step_q[lane]   <= step_start_q[lane];
      end else if (issue_q && column_end) begin
        lane_column_q[lane] <= lane_column_q[lane] + INDEX_W'(1);
        lane_index_q[lane]  <= lane_column_q[lane] + INDEX_W'(1);
        lane_step_q[lane]   <= step_start_q[lane];
      end else if (issue_q) begin
        lane_index_q[lane]  <= lane_index_q[lane] + lane_step_q[lane];
        lane_step_q[lane]   <= lane_step_q[lane] - INDEX_W'(LANES * LANES);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read pipeline
  // --------------------------------------------------------------------------

  // stage 1 positions, stage 2 32-bit words, stage 3 bits
  logic [LANES-1:0]                    pos_valid_q;
  logic [LANES-1:0][POS_W-1:0]         pos_q;
  logic [LANES-1:0]                    word_valid_q;
  logic [LANES-1:0][WORD_W-1:0]        word_q;
  logic [LANES-1:0][BIT_AW-1:0]        word_bit_q;
  logic [LANES-1:0]                    bits_q;
  logic [LANE_W-1:0]                   bits_count_q;
  logic                                bits_valid_q;
  logic [3:0]                          last_q;
  logic [WORDS-1:0][WORD_W-1:0]        vec_words;
  logic [LANE_W-1:0]                   word_count;

  assign vec_words = vec_i;

  always_comb begin
    word_count = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      word_count = word_count + LANE_W'(word_valid_q[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_valid_q  <= '0;
      word_valid_q <= '0;
      bits_valid_q <= 1'b0;
      bits_count_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        pos_valid_q[lane] <= issue_q && (SIDE_W'(lane) < group_left_q) && (lane_index_q[lane] < limit_q);
      end
      word_valid_q <= pos_valid_q;
      bits_valid_q <= (word_valid_q != '0);
      bits_count_q <= word_count;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      pos_q[lane]      <= POS_W'(lane_index_q[lane]) & mask_q;
      word_q[lane]     <= vec_words[pos_q[lane][POS_W-1-:WORD_AW]];
      word_bit_q[lane] <= pos_q[lane][BIT_AW-1:0];
      bits_q[lane]     <= word_valid_q[lane] && word_q[lane][word_bit_q[lane]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else begin
      last_q <= {last_q[2:0], final_group};
    end
  end

  // --------------------------------------------------------------------------
  // Packing
  // --------------------------------------------------------------------------

  // stage 4 places the bits at the fill level, stage 5 merges them into the
  // open word and writes it out when full
  logic [FILL_W-1:0]                   fill_q;
  logic [SHIFT_W-1:0]                  shifted_q;
  logic                                shift_valid_q;
  logic                                wrap_q;
  logic [MEM_DATA_W-1:0]               pack_q;
  logic [FILL_W:0]                     fill_sum;
  logic [MEM_DATA_W-1:0]               merged;

  assign fill_sum = {1'b0, fill_q} + (FILL_W + 1)'(bits_count_q);
  assign merged   = pack_q | shifted_q[MEM_DATA_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q        <= '0;
      shift_valid_q <= 1'b0;
      wrap_q        <= 1'b0;
    end else if (clear_i) begin
      fill_q        <= '0;
      shift_valid_q <= 1'b0;
      wrap_q        <= 1'b0;
    end else begin
      fill_q        <= fill_sum[FILL_W-1:0];
      shift_valid_q <= bits_valid_q;
      wrap_q        <= fill_sum[FILL_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      shifted_q <= '0;
      pack_q    <= '0;
    end else begin
      shifted_q <= SHIFT_W'(bits_q) << fill_q;
      pack_q    <= wrap_q ? MEM_DATA_W'(shifted_q[SHIFT_W-1:MEM_DATA_W]) : merged;
    end
  end

  assign word_we_o = wrap_q || (flush_i && (fill_q != '0));
  assign word_o    = flush_i ? pack_q : merged;
  assign busy_o    = issue_q || (pos_valid_q != '0) || (word_valid_q != '0) || bits_valid_q ||
                     shift_valid_q;
  assign last_o    = last_q[3];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT(load_when_idle_a, load_i |-> !busy_o, clk_i, rst_ni)
  `GW_ASSERT(load_settled_a, load_i |-> ((side_q == side) && $stable(side_q) && (offset_q == offset_i)), clk_i,
             rst_ni)
  `GW_ASSERT(clear_when_idle_a, clear_i |-> !busy_o, clk_i, rst_ni)
  `GW_ASSERT(flush_when_drained_a, flush_i |-> !busy_o, clk_i, rst_ni)
  `GW_ASSERT(code_stable_a, issue_q |=> ($stable(vec_i) && $stable(n_full_i)), clk_i, rst_ni)
  `GW_ASSERT(job_stable_a, issue_q |-> ($stable(e_seg_i) && $stable(offset_i)), clk_i, rst_ni)
  `GW_ASSERT(group_nonempty_a, issue_q |-> (group_left_q != '0), clk_i, rst_ni)
  `GW_ASSERT(lanes_prefix_a, (pos_valid_q & (pos_valid_q + LANES'(1))) == '0, clk_i, rst_ni)
  `GW_ASSERT(count_range_a, 32'(bits_count_q) <= LANES, clk_i, rst_ni)
  `GW_ASSERT(last_once_a, last_o |-> !issue_q, clk_i, rst_ni)
  `GW_ASSERT(side_range_a, load_i |-> ((side_q != '0) && (32'(side_q) <= SIDE_MAX)), clk_i, rst_ni)
  `GW_ASSERT_KNOWN(control_known_a, {load_i, clear_i, flush_i, issue_q, word_we_o}, clk_i, rst_ni)

  if ((WORDS * WORD_W != VEC_W) || (LANES > MEM_DATA_W)) begin : g_param_check
    $error("gw_enc_tri: VEC_W must be a multiple of 32 and the lanes must fit one output word");
  end

endmodule
