// ============================================================================
// gw_recovery_merge.sv : ordered merge of lanes that share a position
// ============================================================================

`include "gw_assert.svh"

module gw_recovery_merge #(
    parameter  int unsigned LANES = 16,
    parameter  int unsigned POS_W = 10,
    parameter  int unsigned TAG_W = 1,
    localparam int unsigned SUM_W = gw_pkg::LLR_CH_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                   valid_i,
    input logic [TAG_W-1:0]                       tag_i,
    input logic [LANES-1:0]                       mask_i,
    input logic [LANES-1:0][           POS_W-1:0] pos_i,
    input logic [LANES-1:0][gw_pkg::LLR_CH_W-1:0] data_i,

    output logic                                   valid_o,
    output logic [TAG_W-1:0]                       tag_o,
    output logic [LANES-1:0]                       mask_o,
    output logic [LANES-1:0][           POS_W-1:0] pos_o,
    output logic [LANES-1:0][           SUM_W-1:0] sum_o,
    output logic [LANES-1:0][gw_pkg::LLR_CH_W-1:0] low_o,
    output logic [LANES-1:0][gw_pkg::LLR_CH_W-1:0] high_o
);

  import gw_pkg::*;

  localparam int unsigned WIDE_W = LLR_CH_W + 2;
  localparam int unsigned BRANCH = 4;
  localparam int unsigned PARTS = LANES / BRANCH;

  localparam logic signed [WIDE_W-1:0] CH_HIGH = WIDE_W'(LLR_CH_MAX);
  localparam logic signed [WIDE_W-1:0] CH_LOW = -CH_HIGH;
  localparam logic signed [WIDE_W-1:0] SUM_HIGH = WIDE_W'((1 << (SUM_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] SUM_LOW = -SUM_HIGH - WIDE_W'(1);

  if (PARTS != BRANCH) begin : g_lane_check
    $error("the merge trees are built for 16 lanes");
  end

  // --------------------------------------------------------------------------
  // Saturating-add maps
  // --------------------------------------------------------------------------

  // A run of saturating adds y = sat(y + x) is the map y -> clamp(y + sum,
  // low, high). Two such maps compose into one, so the lanes of one position
  // reduce in a tree and still match the sequential order of memory. A sum
  // past +-63 is held there, because a shift of 2 * 31 or more already
  // pins every input from -31 to 31 to one bound.
  typedef struct packed {
    logic [SUM_W-1:0]    sum;
    logic [LLR_CH_W-1:0] low;
    logic [LLR_CH_W-1:0] high;
  } fold_t;

  localparam fold_t IDENTITY = '{
      sum: '0,
      low: CH_LOW[LLR_CH_W-1:0],
      high: CH_HIGH[LLR_CH_W-1:0]
  };

  function automatic logic [LLR_CH_W-1:0] clamp(input logic signed [WIDE_W-1:0] value,
                                                input logic [LLR_CH_W-1:0] low,
                                                input logic [LLR_CH_W-1:0] high);
    if (value < WIDE_W'(signed'(low))) return low;
    if (value > WIDE_W'(signed'(high))) return high;
    return value[LLR_CH_W-1:0];
  endfunction

  function automatic fold_t single(input logic [LLR_CH_W-1:0] value);
    fold_t leaf;
    leaf     = IDENTITY;
    leaf.sum = SUM_W'(signed'(value));
    return leaf;
  endfunction

  // first applied, then second
  function automatic fold_t compose(input fold_t first, input fold_t second);
    fold_t                    joined;
    logic signed [WIDE_W-1:0] total;
    logic signed [WIDE_W-1:0] shift;
    shift = WIDE_W'(signed'(second.sum));
    total = WIDE_W'(signed'(first.sum)) + shift;
    if (total > SUM_HIGH) total = SUM_HIGH;
    if (total < SUM_LOW) total = SUM_LOW;
    joined.sum  = total[SUM_W-1:0];
    joined.low  = clamp(WIDE_W'(signed'(first.low)) + shift, second.low, second.high);
    joined.high = clamp(WIDE_W'(signed'(first.high)) + shift, second.low, second.high);
    return joined;
  endfunction

  // --------------------------------------------------------------------------
  // Position matches
  // --------------------------------------------------------------------------

  logic [LANES-1:0][LANES-1:0] same;
  logic [LANES-1:0]            keep;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int source = 0; source < LANES; source++) begin
        same[lane][source] = mask_i[source] && (pos_i[source] == pos_i[lane]);
      end
    end
  end

  // only the last lane of a position writes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      keep[lane] = mask_i[lane];
      for (int later = lane + 1; later < LANES; later++) begin
        if (same[lane][later]) keep[lane] = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Merge trees
  // --------------------------------------------------------------------------

  // the first count items in order, count from 1 to 4
  function automatic fold_t reduce(input fold_t [BRANCH-1:0] item, input int unsigned count);
    case (count)
      1:       return item[0];
      2:       return compose(item[0], item[1]);
      3:       return compose(compose(item[0], item[1]), item[2]);
      default: return compose(compose(item[0], item[1]), compose(item[2], item[3]));
    endcase
  endfunction

  // Lane k reduces the lanes up to k that share its position, four leaves
  // and then four parts a cycle. Leaves past k are left out of its tree.
  logic                         part_valid_q;
  logic  [TAG_W-1:0]            part_tag_q;
  logic  [LANES-1:0]            part_mask_q;
  logic  [LANES-1:0][POS_W-1:0] part_pos_q;
  fold_t [LANES-1:0]            total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      part_tag_q   <= '0;
      part_mask_q  <= '0;
      part_pos_q   <= '0;
    end else begin
      part_valid_q <= valid_i;
      part_mask_q  <= valid_i ? keep : '0;
      if (valid_i) begin
        part_tag_q <= tag_i;
        part_pos_q <= pos_i;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    localparam int unsigned USED = lane / BRANCH + 1;

    fold_t [LANES-1:0] leaf;
    fold_t [PARTS-1:0] part_q;

    for (genvar source = 0; source <= lane; source++) begin : g_leaf
      if (source == lane) begin : g_own
        assign leaf[source] = single(data_i[source]);
      end else begin : g_earlier
        assign leaf[source] = same[lane][source] ? single(data_i[source]) : IDENTITY;
      end
    end

    for (genvar source = lane + 1; source < LANES; source++) begin : g_later
      assign leaf[source] = IDENTITY;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        part_q <= {PARTS{IDENTITY}};
      end else if (valid_i) begin
        for (int index = 0; index < USED; index++) begin
          part_q[index] <=
              reduce(leaf[index*BRANCH+:BRANCH], (index + 1 < USED) ? BRANCH : lane % BRANCH + 1);
        end
      end
    end

    assign total[lane] = reduce(part_q, USED);

  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  // The second half of every tree is left to the user's register, so the
  // merge adds one cycle.
  assign valid_o = part_valid_q;
  assign tag_o   = part_tag_q;
  assign mask_o  = part_mask_q;
  assign pos_o   = part_pos_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sum_o[lane]  = total[lane].sum;
      low_o[lane]  = total[lane].low;
      high_o[lane] = total[lane].high;
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  logic [LANES-1:0][$clog2(LANES+1)-1:0] earlier;
  logic [LANES-1:0]                      met_one;
  logic [LANES-1:0]                      met_more;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      earlier[lane]  = $countones(same[lane] & ((LANES'(1) << lane) - LANES'(1)));
      met_one[lane]  = valid_i && mask_i[lane] && (earlier[lane] == 1);
      met_more[lane] = valid_i && mask_i[lane] && (earlier[lane] > 1);
    end
  end

  `GW_ASSERT_NEVER(mask_without_valid, !valid_i && (mask_i != '0), clk_i, rst_ni)
  // a lane with two earlier lanes on its position makes the second of them
  // a lane with exactly one
  `GW_ASSERT_NEVER(three_without_two, (met_more != '0) && (met_one == '0), clk_i, rst_ni)
  `GW_COVER(two_lanes_one_position, met_one != '0, clk_i, rst_ni)
  `GW_COVER(three_lanes_one_position, met_more != '0, clk_i, rst_ni)

endmodule
