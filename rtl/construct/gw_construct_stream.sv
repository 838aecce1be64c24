// ============================================================================
// gw_construct_stream.sv : reliability stream and information thresholds
// ============================================================================

module gw_construct_stream
  import gw_pkg::*;
  import gw_construct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // job
    input logic                   start_i,
    input logic     [ NLOG_W-1:0] n_log2_i,
    input logic     [    K_W-1:0] k_i,
    input logic     [    E_W-1:0] e_len_i,
    input rm_mode_e               rm_mode_i,
    input logic     [LIMIT_W-1:0] limit_i,
    input logic     [        1:0] n_pc_i,
    input logic                   n_pc_wm_i,

    // thresholds, held until the next start
    output logic             done_o,
    output logic [POS_W-1:0] info_rank_o,
    output logic [POS_W-1:0] pc_rank_o,
    output logic             wm_valid_o,
    output logic [POS_W-1:0] wm_pos_o,
    output logic [POS_W-1:0] last_pc_o
);

  `include "gw_assert.svh"

  localparam int unsigned COUNT_W = K_W + 1;
  localparam int unsigned WEIGHT_W = $clog2(POS_W + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_RANK,
    ST_DONE
  } state_e;

  state_e                                  state_q;
  state_e                                  state_d;

  logic                                    issue_q;
  logic   [       ROW_W-1:0]               row_q;

  logic                                    fetch_valid_q;
  logic   [STREAM_LANES-1:0][   POS_W-1:0] fetch_pos_q;

  logic                                    sort_valid_q;
  logic   [STREAM_LANES-1:0][   POS_W-1:0] sort_pos_q;
  logic   [STREAM_LANES-1:0]               sort_free_q;

  logic   [     COUNT_W-1:0]               count_q;
  logic   [     COUNT_W-1:0]               count_d;
  logic   [STREAM_LANES-1:0][ COUNT_W-1:0] lane_index;
  logic                                    found_q;

  logic                                    event_valid_q;
  logic   [STREAM_LANES-1:0][   POS_W-1:0] event_pos_q;
  logic   [STREAM_LANES-1:0][WEIGHT_W-1:0] event_weight_q;
  logic   [STREAM_LANES-1:0]               event_info_q;
  logic   [STREAM_LANES-1:0]               event_pc_q;
  logic   [STREAM_LANES-1:0]               event_low_q;
  logic   [STREAM_LANES-1:0]               event_candidate_q;

  logic                                    low_any;
  logic   [       POS_W-1:0]               low_best;
  logic                                    cand_any;
  logic   [       POS_W-1:0]               cand_pos;
  logic   [    WEIGHT_W-1:0]               cand_weight;

  logic   [       POS_W-1:0]               info_pos_q;
  logic   [       POS_W-1:0]               pc_pos_q;
  logic                                    low_seen_q;
  logic   [       POS_W-1:0]               low_max_q;
  logic                                    wm_valid_q;
  logic   [       POS_W-1:0]               wm_pos_q;
  logic   [    WEIGHT_W-1:0]               wm_weight_q;

  logic   [     COUNT_W-1:0]               target;
  logic   [     COUNT_W-1:0]               pc_index;
  logic                                    low_pc;
  logic   [       ROW_W-1:0]               last_row;

  // --------------------------------------------------------------------------
  // Job constants
  // --------------------------------------------------------------------------

  assign target   = COUNT_W'(k_i) + COUNT_W'(n_pc_i);
  assign pc_index = COUNT_W'(k_i) + COUNT_W'(n_pc_wm_i);
  assign low_pc   = n_pc_i != 2'd0;
  assign last_row = ROW_W'((11'd1 << (n_log2_i - NLOG_W'(3))) - 11'd1);

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE: if (start_i) state_d = ST_RUN;
      ST_RUN:  if (!issue_q && !fetch_valid_q && !sort_valid_q && !event_valid_q) state_d = ST_RANK;
      ST_RANK: state_d = ST_DONE;
      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      issue_q <= 1'b0;
      row_q   <= '0;
    end else begin
      state_q <= state_d;
      if (start_i) begin
        issue_q <= 1'b1;
        row_q   <= last_row;
      end else if (issue_q) begin
        row_q <= row_q - ROW_W'(1);
        if (row_q == '0 || found_q) issue_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence read, most reliable entry first
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      sort_valid_q  <= 1'b0;
    end else begin
      fetch_valid_q <= issue_q && !found_q;
      sort_valid_q  <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [STREAM_LANES-1:0][POS_W-1:0] row_entries;
    row_entries = rel_row(n_log2_i, row_q);
    for (int unsigned lane = 0; lane < STREAM_LANES; lane++) begin
      fetch_pos_q[lane] <= row_entries[STREAM_LANES-1-lane];
    end
  end

  // --------------------------------------------------------------------------
  // Pre-frozen check
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    sort_pos_q <= fetch_pos_q;
    for (int unsigned lane = 0; lane < STREAM_LANES; lane++) begin
      sort_free_q[lane] <= !prefrozen(fetch_pos_q[lane], n_log2_i, e_len_i, rm_mode_i, limit_i);
    end
  end

  // --------------------------------------------------------------------------
  // Index of each usable position in reliability order
  // --------------------------------------------------------------------------

  always_comb begin
    count_d = count_q + COUNT_W'($countones(sort_free_q));
    for (int unsigned lane = 0; lane < STREAM_LANES; lane++) begin
      lane_index[lane] = count_q +
          COUNT_W'($countones(sort_free_q & STREAM_LANES'((1 << lane) - 1)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      found_q       <= 1'b0;
      event_valid_q <= 1'b0;
    end else if (start_i) begin
      count_q       <= '0;
      found_q       <= 1'b0;
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= sort_valid_q;
      if (sort_valid_q) begin
        count_q <= count_d;
        found_q <= found_q || (count_d >= target);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    logic [COUNT_W-1:0] index;
    event_pos_q <= sort_pos_q;
    for (int unsigned lane = 0; lane < STREAM_LANES; lane++) begin
      index = lane_index[lane];
      event_weight_q[lane]    <= WEIGHT_W'($countones(sort_pos_q[lane]));
      event_info_q[lane]      <= sort_free_q[lane] && index == target - COUNT_W'(1);
      event_pc_q[lane]        <= sort_free_q[lane] && low_pc && index == pc_index;
      event_low_q[lane]       <= sort_free_q[lane] && low_pc && index >= pc_index && index < target;
      event_candidate_q[lane] <= sort_free_q[lane] && n_pc_wm_i && index < COUNT_W'(k_i);
    end
  end

  // --------------------------------------------------------------------------
  // Thresholds and PC positions
  // --------------------------------------------------------------------------

  // n_PC - n_PC_wm least reliable of the information set, largest position
  always_comb begin
    logic [STREAM_LANES-1:0] largest;
    low_any  = |event_low_q;
    low_best = '0;
    for (int unsigned lane = 0; lane < STREAM_LANES; lane++) begin
      largest[lane] = event_low_q[lane];
      for (int unsigned other = 0; other < STREAM_LANES; other++) begin
        if (other != lane && event_low_q[other] && event_pos_q[other] > event_pos_q[lane]) begin
          largest[lane] = 1'b0;
        end
      end
      if (largest[lane]) low_best = low_best | event_pos_q[lane];
    end
  end

  // row-weight candidate among the K most reliable, first seen wins ties
  always_comb begin
    logic [STREAM_LANES-1:0] lighter;
    cand_any = |event_candidate_q;
    cand_pos = '0;
    cand_weight = '0;
    for (int unsigned lane = 0; lane < STREAM_LANES; lane++) begin
      lighter[lane] = event_candidate_q[lane];
      for (int unsigned other = 0; other < STREAM_LANES; other++) begin
        if (other < lane && event_candidate_q[other] && event_weight_q[other] <= event_weight_q[lane]) begin
          lighter[lane] = 1'b0;
        end
        if (other > lane && event_candidate_q[other] && event_weight_q[other] < event_weight_q[lane]) begin
          lighter[lane] = 1'b0;
        end
      end
      if (lighter[lane]) begin
        cand_pos    = cand_pos | event_pos_q[lane];
        cand_weight = cand_weight | event_weight_q[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_pos_q  <= '0;
      pc_pos_q    <= '0;
      low_seen_q  <= 1'b0;
      low_max_q   <= '0;
      wm_valid_q  <= 1'b0;
      wm_pos_q    <= '0;
      wm_weight_q <= '0;
    end else if (start_i) begin
      info_pos_q  <= '0;
      pc_pos_q    <= '0;
      low_seen_q  <= 1'b0;
      low_max_q   <= '0;
      wm_valid_q  <= 1'b0;
      wm_pos_q    <= '0;
      wm_weight_q <= '0;
    end else if (event_valid_q) begin
      for (int unsigned lane = 0; lane < STREAM_LANES; lane++) begin
        if (event_info_q[lane]) info_pos_q <= event_pos_q[lane];
        if (event_pc_q[lane]) pc_pos_q <= event_pos_q[lane];
      end
      if (low_any && (!low_seen_q || low_best > low_max_q)) low_max_q <= low_best;
      if (low_any) low_seen_q <= 1'b1;
      if (cand_any && (!wm_valid_q || cand_weight < wm_weight_q)) begin
        wm_pos_q    <= cand_pos;
        wm_weight_q <= cand_weight;
      end
      if (cand_any) wm_valid_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Thresholds as ranks in the longest sequence
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_rank_o <= '0;
      pc_rank_o   <= '0;
      last_pc_o   <= '0;
    end else if (state_q == ST_RANK) begin
      info_rank_o <= gw_tables_pkg::REL_RANK[info_pos_q];
      pc_rank_o   <= gw_tables_pkg::REL_RANK[pc_pos_q];
      if (wm_valid_q && (!low_seen_q || wm_pos_q > low_max_q)) begin
        last_pc_o <= wm_pos_q;
      end else begin
        last_pc_o <= low_max_q;
      end
    end
  end

  assign done_o     = state_q == ST_DONE;
  assign wm_valid_o = wm_valid_q;
  assign wm_pos_o   = wm_pos_q;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  `GW_ASSERT_NEVER(a_start_busy, start_i && state_q != ST_IDLE, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_short_stream, state_q == ST_RANK && count_q < target, clk_i, rst_ni)
  `GW_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)

endmodule
