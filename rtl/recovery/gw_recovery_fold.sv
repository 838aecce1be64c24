// ============================================================================
// gw_recovery_fold.sv : circular-buffer fold and sub-block deinterleave
// ============================================================================

`include "gw_assert.svh"

module gw_recovery_fold #(
    parameter int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    parameter int unsigned CODE_MAX = gw_cfg_pkg::NMAX_DEC,
    parameter int unsigned BANKS = 16,
    parameter int unsigned LANES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                  start_i,
    output logic                                  start_ready_o,
    input  logic             [gw_pkg::NLOG_W-1:0] n_log2_i,
    input  gw_pkg::rm_mode_e                      rm_mode_i,
    input  logic             [   gw_pkg::E_W-1:0] e_len_i,
    input  logic                                  half_i,
    input  logic             [gw_pkg::CORE_W-1:0] core_i,
    input  logic                                  abort_i,

    input logic                                   chunk_valid_i,
    input logic                                   chunk_last_i,
    input logic [LANES-1:0]                       chunk_mask_i,
    input logic [LANES-1:0][$clog2(CODE_MAX)-1:0] chunk_pos_i,
    input logic [LANES-1:0][gw_pkg::LLR_CH_W-1:0] chunk_data_i,

    output logic busy_o,
    output logic idle_o,
    output logic done_o,
    output logic [gw_pkg::CORE_W-1:0] done_core_o,
    output logic done_half_o,

    output logic            [NUM_CORES-1:0] wr_valid_o,
    output gw_pkg::llr_wr_t [NUM_CORES-1:0] wr_o
);

  import gw_pkg::*;

  localparam int unsigned GROUP = GROUP_LLRS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROWS = CODE_MAX / BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned POS_W = $clog2(CODE_MAX);
  localparam int unsigned GROUPS = CODE_MAX / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned SMALL = 128;
  localparam int unsigned SMALL_W = $clog2(SMALL);
  localparam int unsigned SMALL_GROUPS = SMALL / GROUP;
  localparam int unsigned SMALL_GROUP_W = $clog2(SMALL_GROUPS);
  localparam int unsigned SETS = 3;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned SUM_W = LLR_CH_W + 1;
  localparam int unsigned WIDE_W = LLR_CH_W + 2;

  localparam logic signed [LLR_CH_W:0] CH_HIGH = (LLR_CH_W + 1)'(LLR_CH_MAX);

  // --------------------------------------------------------------------------
  // Short-code tables
  // --------------------------------------------------------------------------

  // Below N = 256 a sub-block holds fewer than eight LLRs, so the code bits of
  // one output group come from scattered positions. The sub-block pattern
  // puts the eight of every group in different banks, so a group is still one
  // read, at a row of its own in each bank.
  typedef logic [SMALL_GROUPS-1:0][GROUP-1:0][SMALL_W-1:0] small_source_t;
  typedef logic [SMALL_GROUPS-1:0][BANKS-1:0][ROW_W-1:0] small_row_t;

  // circular-buffer position of each code bit of a group, N = 2^n_log2
  function automatic small_source_t small_source(input int unsigned n_log2);
    small_source_t             map;
    logic          [31:0][4:0] inverse;
    int unsigned               size;
    int unsigned               bit_index;
    size = 1 << (n_log2 - 5);
    for (int i = 0; i < 32; i++) begin
      inverse[gw_tables_pkg::SUBBLOCK_PATTERN[i]] = 5'(i);
    end
    map = '0;
    for (int group = 0; group < (1 << n_log2) / GROUP; group++) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        bit_index = group * GROUP + lane;
        map[group][lane] = SMALL_W'(inverse[bit_index/size] * size + bit_index % size);
      end
    end
    return map;
  endfunction

  function automatic small_row_t small_rows(input small_source_t map);
    small_row_t rows;
    rows = '0;
    for (int group = 0; group < SMALL_GROUPS; group++) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        rows[group][int'(map[group][lane])%BANKS] = ROW_W'(int'(map[group][lane]) / BANKS);
      end
    end
    return rows;
  endfunction

  function automatic bit small_banks_distinct();
    small_source_t map;
    for (int n_log2 = 5; n_log2 < 8; n_log2++) begin
      map = small_source(n_log2);
      for (int group = 0; group < (1 << n_log2) / GROUP; group++) begin
        for (int lane = 1; lane < GROUP; lane++) begin
          for (int other = 0; other < lane; other++) begin
            if ((int'(map[group][lane]) % BANKS) == (int'(map[group][other]) % BANKS)) return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  localparam small_source_t SOURCE_32 = small_source(5);
  localparam small_source_t SOURCE_64 = small_source(6);
  localparam small_source_t SOURCE_128 = small_source(7);
  localparam small_row_t ROWS_32 = small_rows(SOURCE_32);
  localparam small_row_t ROWS_64 = small_rows(SOURCE_64);
  localparam small_row_t ROWS_128 = small_rows(SOURCE_128);

  localparam bit SMALL_BANKS_DISTINCT = small_banks_distinct();

  if (!SMALL_BANKS_DISTINCT) begin : g_bank_check
    $error("a short-code output group reads one bank twice");
  end

  // --------------------------------------------------------------------------
  // Staging sets
  // --------------------------------------------------------------------------

  // Three sets of banks are used in turn. One job folds into a set while the
  // one before it waits for, or is in, its write-out, so an E = N job never
  // waits for the write-out of the job two places ahead.
  typedef enum logic [1:0] {
    SET_FREE = 2'd0,
    SET_FILL = 2'd1,
    SET_FULL = 2'd2,
    SET_DUMP = 2'd3
  } set_state_e;

  set_state_e [ SETS-1:0]             set_state_q;
  set_state_e [ SETS-1:0]             set_state_d;
  logic       [SET_W-1:0]             fill_next_q;
  logic       [SET_W-1:0]             fill_set_q;
  logic       [SET_W-1:0]             dump_next_q;
  logic       [SET_W-1:0]             dump_set_q;
  logic                               dump_take;
  logic                               dump_finish;
  logic                               dump_release;

  // job settings of each set
  logic       [ SETS-1:0][NLOG_W-1:0] set_n_log2_q;
  rm_mode_e   [ SETS-1:0]             set_rm_mode_q;
  logic       [ SETS-1:0][   E_W-1:0] set_e_len_q;
  logic       [ SETS-1:0][   E_W-1:0] set_offset_q;
  logic       [ SETS-1:0]             set_half_q;
  logic       [ SETS-1:0][CORE_W-1:0] set_core_q;

  function automatic logic [SET_W-1:0] after(input logic [SET_W-1:0] set);
    return (set == SET_W'(SETS - 1)) ? '0 : set + SET_W'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_n_log2_q  <= '{default: NLOG_W'(5)};
      set_rm_mode_q <= '{default: RM_REPEAT};
      set_e_len_q   <= '0;
      set_offset_q  <= '0;
      set_half_q    <= '0;
      set_core_q    <= '0;
    end else if (start_i) begin
      set_n_log2_q[fill_next_q]  <= n_log2_i;
      set_rm_mode_q[fill_next_q] <= rm_mode_i;
      set_e_len_q[fill_next_q]   <= e_len_i;
      set_offset_q[fill_next_q]  <= E_W'((E_W + 1)'(1) << n_log2_i) - e_len_i;
      set_half_q[fill_next_q]    <= half_i;
      set_core_q[fill_next_q]    <= core_i;
    end
  end

  // --------------------------------------------------------------------------
  // Input stage
  // --------------------------------------------------------------------------

  logic                           in_valid_q;
  logic                           in_last_q;
  logic [SET_W-1:0]               in_set_q;
  logic [LANES-1:0]               in_mask_q;
  logic [LANES-1:0][   POS_W-1:0] in_pos_q;
  logic [LANES-1:0][LLR_CH_W-1:0] in_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_last_q  <= 1'b0;
      in_set_q   <= '0;
      in_mask_q  <= '0;
      in_pos_q   <= '0;
      in_data_q  <= '0;
    end else begin
      in_valid_q <= chunk_valid_i;
      in_last_q  <= chunk_valid_i && chunk_last_i;
      in_mask_q  <= chunk_valid_i ? chunk_mask_i : '0;
      if (chunk_valid_i) begin
        in_set_q  <= fill_set_q;
        in_pos_q  <= chunk_pos_i;
        in_data_q <= chunk_data_i;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lane merge
  // --------------------------------------------------------------------------

  // Lanes of one chunk that fold onto one position are reduced to the last
  // of them, which carries the saturating-add map of all of them in order.
  logic                           merge_valid;
  logic                           merge_last;
  logic [SET_W-1:0]               merge_set;
  logic [LANES-1:0]               merge_mask;
  logic [LANES-1:0][   POS_W-1:0] merge_pos;
  logic [LANES-1:0][   SUM_W-1:0] merge_sum;
  logic [LANES-1:0][LLR_CH_W-1:0] merge_low;
  logic [LANES-1:0][LLR_CH_W-1:0] merge_high;

  gw_recovery_merge #(
      .LANES(LANES),
      .POS_W(POS_W),
      .TAG_W(SET_W + 1)
  ) u_merge (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_q),
      .tag_i  ({in_last_q, in_set_q}),
      .mask_i (in_mask_q),
      .pos_i  (in_pos_q),
      .data_i (in_data_q),
      .valid_o(merge_valid),
      .tag_o  ({merge_last, merge_set}),
      .mask_o (merge_mask),
      .pos_o  (merge_pos),
      .sum_o  (merge_sum),
      .low_o  (merge_low),
      .high_o (merge_high)
  );

  // --------------------------------------------------------------------------
  // Lane to bank crossbar
  // --------------------------------------------------------------------------

  // The chunk source never sends two positions of one bank in a cycle, so a
  // bank takes at most one merged lane and the select is an OR.
  logic [BANKS-1:0]               map_valid;
  logic [BANKS-1:0][   ROW_W-1:0] map_row;
  logic [BANKS-1:0][   SUM_W-1:0] map_sum;
  logic [BANKS-1:0][LLR_CH_W-1:0] map_low;
  logic [BANKS-1:0][LLR_CH_W-1:0] map_high;

  always_comb begin
    map_valid = '0;
    map_row   = '0;
    map_sum   = '0;
    map_low   = '0;
    map_high  = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (merge_mask[lane] && (merge_pos[lane][BANK_W-1:0] == BANK_W'(bank))) begin
          map_valid[bank] = 1'b1;
          map_row[bank]   = map_row[bank] | merge_pos[lane][POS_W-1:BANK_W];
          map_sum[bank]   = map_sum[bank] | merge_sum[lane];
          map_low[bank]   = map_low[bank] | merge_low[lane];
          map_high[bank]  = map_high[bank] | merge_high[lane];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read-modify-write
  // --------------------------------------------------------------------------

  logic [ SETS-1:0][   BANKS-1:0][ROWS-1:0] written_q;
  logic                                     a_last_q;
  logic [SET_W-1:0]                         a_set_q;
  logic [BANKS-1:0]                         a_valid_q;
  logic [BANKS-1:0][   ROW_W-1:0]           a_row_q;
  logic [BANKS-1:0][   SUM_W-1:0]           a_sum_q;
  logic [BANKS-1:0][LLR_CH_W-1:0]           a_low_q;
  logic [BANKS-1:0][LLR_CH_W-1:0]           a_high_q;
  logic [BANKS-1:0]                         a_add;

  logic                                     b_last_q;
  logic [SET_W-1:0]                         b_set_q;
  logic [BANKS-1:0]                         b_valid_q;
  logic [BANKS-1:0]                         b_add_q;
  logic [BANKS-1:0][   ROW_W-1:0]           b_row_q;
  logic [BANKS-1:0][   SUM_W-1:0]           b_sum_q;
  logic [BANKS-1:0][LLR_CH_W-1:0]           b_low_q;
  logic [BANKS-1:0][LLR_CH_W-1:0]           b_high_q;
  logic [BANKS-1:0]                         b_forward_q;
  logic [BANKS-1:0][LLR_CH_W-1:0]           b_forward_data_q;
  logic [BANKS-1:0][LLR_CH_W-1:0]           bank_wdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_written
    assign a_add[bank] = written_q[a_set_q][bank][a_row_q[bank]];
  end

  // A position can come back in the very next chunk of the channel
  // interleaver order, while its first write is still in stage B. The
  // stage-B value is forwarded because the RAM returns the old contents.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q        <= '0;
      a_last_q         <= 1'b0;
      a_set_q          <= '0;
      a_valid_q        <= '0;
      a_row_q          <= '0;
      a_sum_q          <= '0;
      a_low_q          <= '0;
      a_high_q         <= '0;
      b_last_q         <= 1'b0;
      b_set_q          <= '0;
      b_valid_q        <= '0;
      b_add_q          <= '0;
      b_row_q          <= '0;
      b_sum_q          <= '0;
      b_low_q          <= '0;
      b_high_q         <= '0;
      b_forward_q      <= '0;
      b_forward_data_q <= '0;
    end else begin
      a_last_q  <= merge_valid && merge_last;
      a_set_q   <= merge_set;
      a_valid_q <= map_valid;
      a_row_q   <= map_row;
      a_sum_q   <= map_sum;
      a_low_q   <= map_low;
      a_high_q  <= map_high;
      b_last_q  <= a_last_q;
      b_set_q   <= a_set_q;
      b_valid_q <= a_valid_q;
      b_add_q   <= a_add;
      b_row_q   <= a_row_q;
      b_sum_q   <= a_sum_q;
      b_low_q   <= a_low_q;
      b_high_q  <= a_high_q;
      for (int bank = 0; bank < BANKS; bank++) begin
        b_forward_q[bank] <= b_valid_q[bank] && (b_set_q == a_set_q) &&
                             (b_row_q[bank] == a_row_q[bank]);
        b_forward_data_q[bank] <= bank_wdata[bank];
        if (a_valid_q[bank]) begin
          written_q[a_set_q][bank][a_row_q[bank]] <= 1'b1;
        end
      end
      if (start_i) begin
        written_q[fill_next_q] <= '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Staging banks
  // --------------------------------------------------------------------------

  logic                           dump_read;
  logic [BANKS-1:0][   ROW_W-1:0] dump_row;
  logic [SET_W-1:0]               ret_set_q;
  logic [BANKS-1:0][LLR_CH_W-1:0] bank_rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank

    logic        [LLR_CH_W-1:0]               old_value;
    logic signed [  WIDE_W-1:0]               prior;
    logic signed [  WIDE_W-1:0]               sum;
    logic        [    SETS-1:0][LLR_CH_W-1:0] set_rdata;

    // A position not yet written starts from 0, which equals taking its
    // first LLR as is, because channel LLRs lie within the saturation bounds.
    assign old_value = b_forward_q[bank] ? b_forward_data_q[bank] : set_rdata[b_set_q];
    assign prior = b_add_q[bank] ? WIDE_W'(signed'(old_value)) : '0;
    assign sum = prior + WIDE_W'(signed'(b_sum_q[bank]));

    always_comb begin
      if (sum < WIDE_W'(signed'(b_low_q[bank]))) begin
        bank_wdata[bank] = b_low_q[bank];
      end else if (sum > WIDE_W'(signed'(b_high_q[bank]))) begin
        bank_wdata[bank] = b_high_q[bank];
      end else begin
        bank_wdata[bank] = sum[LLR_CH_W-1:0];
      end
    end

    for (genvar set = 0; set < SETS; set++) begin : g_set
      logic fill_read;
      logic dump_here;
      assign fill_read = a_valid_q[bank] && (a_set_q == SET_W'(set));
      assign dump_here = dump_read && (dump_set_q == SET_W'(set));

      gw_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(LLR_CH_W)
      ) u_ram (
          .clk_i  (clk_i),
          .we_i   (b_valid_q[bank] && (b_set_q == SET_W'(set))),
          .waddr_i(b_row_q[bank]),
          .wdata_i(bank_wdata[bank]),
          .re_i   (dump_here || fill_read),
          .raddr_i(dump_here ? dump_row[bank] : a_row_q[bank]),
          .rdata_o(set_rdata[set])
      );

      `GW_ASSERT_NEVER(read_clash, dump_here && fill_read, clk_i, rst_ni)
    end

    assign bank_rdata[bank] = set_rdata[ret_set_q];

  end

  assign busy_o = in_valid_q || merge_valid || (a_valid_q != '0) || (b_valid_q != '0);

  // --------------------------------------------------------------------------
  // Set states
  // --------------------------------------------------------------------------

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      set_state_d[set] = set_state_q[set];
      if (dump_release && (dump_set_q == SET_W'(set))) set_state_d[set] = SET_FREE;
      if (start_i && (fill_next_q == SET_W'(set))) set_state_d[set] = SET_FILL;
      if (b_last_q && (b_set_q == SET_W'(set))) set_state_d[set] = SET_FULL;
      if (dump_take && (dump_next_q == SET_W'(set))) set_state_d[set] = SET_DUMP;
      if (abort_i && (fill_set_q == SET_W'(set))) set_state_d[set] = SET_FREE;
    end
  end

  // A failed job gives its set back, and the next job takes the same set so
  // that fills and write-outs keep one order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_state_q <= '{default: SET_FREE};
      fill_next_q <= '0;
      fill_set_q  <= '0;
    end else begin
      set_state_q <= set_state_d;
      if (start_i) begin
        fill_set_q  <= fill_next_q;
        fill_next_q <= after(fill_next_q);
      end else if (abort_i) begin
        fill_next_q <= fill_set_q;
      end
    end
  end

  // A set can be filled again from the cycle of its last read, because the
  // new job's first write comes four cycles later and the returning read
  // keeps its settings in flops.
  assign start_ready_o = (set_state_q[fill_next_q] == SET_FREE) ||
                         (dump_release && (dump_set_q == fill_next_q));

  // --------------------------------------------------------------------------
  // Dump sequencing
  // --------------------------------------------------------------------------

  typedef enum logic {
    DUMP_IDLE = 1'b0,
    DUMP_READ = 1'b1
  } dump_state_e;

  dump_state_e                                state_q;
  logic        [      GROUP_W-1:0]            group_q;
  logic                                       ret_valid_q;
  logic        [      GROUP_W-1:0]            ret_group_q;
  logic        [        GROUP-1:0][POS_W-1:0] ret_pos_q;

  // settings of the set being read, and of the set whose read returns
  logic        [       NLOG_W-1:0]            next_n_log2;
  logic        [       NLOG_W-1:0]            dump_n_log2_q;
  logic        [      GROUP_W-1:0]            dump_last_group_q;
  logic                                       dump_small;
  logic        [SMALL_GROUP_W-1:0]            dump_small_group;
  logic        [        GROUP-1:0][POS_W-1:0] dump_pos;
  logic        [       NLOG_W-1:0]            ret_n_log2_q;
  rm_mode_e                                   ret_rm_mode_q;
  logic        [          E_W-1:0]            ret_e_len_q;
  logic        [          E_W-1:0]            ret_offset_q;
  logic        [       CORE_W-1:0]            ret_core_q;
  logic                                       ret_half_q;
  logic                                       ret_last_q;
  logic                                       ret_small;

  assign next_n_log2 = set_n_log2_q[dump_next_q];
  assign dump_small = (dump_n_log2_q < NLOG_W'(8));
  assign dump_small_group = group_q[SMALL_GROUP_W-1:0];
  assign ret_small = (ret_n_log2_q < NLOG_W'(8));

  assign dump_read = (state_q == DUMP_READ);
  assign dump_finish = dump_read && (group_q == dump_last_group_q);
  assign dump_release = dump_finish;

  // positions of the group being read and the row each bank reads them from
  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      dump_pos[lane] = POS_W'({group_q, 3'(lane)});
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      dump_row[bank] = ROW_W'(group_q >> (BANK_W - 3));
    end
    if (dump_small) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        case (dump_n_log2_q)
          NLOG_W'(5): dump_pos[lane] = POS_W'(SOURCE_32[dump_small_group][lane]);
          NLOG_W'(6): dump_pos[lane] = POS_W'(SOURCE_64[dump_small_group][lane]);
          default:    dump_pos[lane] = POS_W'(SOURCE_128[dump_small_group][lane]);
        endcase
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        case (dump_n_log2_q)
          NLOG_W'(5): dump_row[bank] = ROWS_32[dump_small_group][bank];
          NLOG_W'(6): dump_row[bank] = ROWS_64[dump_small_group][bank];
          default:    dump_row[bank] = ROWS_128[dump_small_group][bank];
        endcase
      end
    end
  end

  // Write-outs follow each other without a gap. A set may start its
  // write-out in the cycle of its last fill write, as the read comes after it.
  always_comb begin
    dump_take = 1'b0;
    if ((set_state_q[dump_next_q] == SET_FULL) || (b_last_q && (b_set_q == dump_next_q))) begin
      dump_take = (state_q == DUMP_IDLE) || dump_finish;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= DUMP_IDLE;
      group_q           <= '0;
      dump_next_q       <= '0;
      dump_set_q        <= '0;
      dump_n_log2_q     <= NLOG_W'(5);
      dump_last_group_q <= '0;
      ret_valid_q       <= 1'b0;
      ret_group_q       <= '0;
      ret_pos_q         <= '0;
      ret_set_q         <= '0;
      ret_n_log2_q      <= NLOG_W'(5);
      ret_rm_mode_q     <= RM_REPEAT;
      ret_e_len_q       <= '0;
      ret_offset_q      <= '0;
      ret_core_q        <= '0;
      ret_half_q        <= 1'b0;
      ret_last_q        <= 1'b0;
    end else begin
      ret_valid_q   <= dump_read;
      ret_group_q   <= group_q;
      ret_pos_q     <= dump_pos;
      ret_set_q     <= dump_set_q;
      ret_n_log2_q  <= dump_n_log2_q;
      ret_rm_mode_q <= set_rm_mode_q[dump_set_q];
      ret_e_len_q   <= set_e_len_q[dump_set_q];
      ret_offset_q  <= set_offset_q[dump_set_q];
      ret_core_q    <= set_core_q[dump_set_q];
      ret_half_q    <= set_half_q[dump_set_q];
      ret_last_q    <= dump_finish;

      if (dump_read) begin
        group_q <= group_q + GROUP_W'(1);
        if (dump_finish) begin
          group_q <= '0;
          state_q <= DUMP_IDLE;
        end
      end

      if (abort_i) begin
        dump_next_q <= fill_set_q;
      end

      if (dump_take) begin
        state_q           <= DUMP_READ;
        group_q           <= '0;
        dump_set_q        <= dump_next_q;
        dump_next_q       <= after(dump_next_q);
        dump_n_log2_q     <= next_n_log2;
        dump_last_group_q <= GROUP_W'((((POS_W + 1)'(1) << next_n_log2) >> 3) - (POS_W + 1)'(1));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Puncture and shortening fill
  // --------------------------------------------------------------------------

  logic [GROUP-1:0][LLR_CH_W-1:0] filled;

  always_comb begin
    for (int lane = 0; lane < GROUP; lane++) begin
      logic [E_W-1:0] position;
      position     = E_W'(ret_pos_q[lane]);
      filled[lane] = bank_rdata[ret_pos_q[lane][BANK_W-1:0]];
      if ((ret_rm_mode_q == RM_PUNCT) && (position < ret_offset_q)) begin
        filled[lane] = '0;
      end
      if ((ret_rm_mode_q == RM_SHORTEN) && (position >= ret_e_len_q)) begin
        filled[lane] = CH_HIGH[LLR_CH_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Group writes
  // --------------------------------------------------------------------------

  logic                    emit;
  logic    [   CORE_W-1:0] emit_core;
  logic                    emit_last;
  logic    [  GROUP_W-1:0] large_group;
  logic    [          4:0] block;
  logic    [  GROUP_W-1:0] block_offset;
  logic    [          1:0] large_shift;
  llr_wr_t                 emit_wr;
  logic    [NUM_CORES-1:0] out_valid_q;
  llr_wr_t [NUM_CORES-1:0] out_q;
  logic                    done_q;
  logic    [   CORE_W-1:0] done_core_q;
  logic                    done_half_q;

  assign emit = ret_valid_q;

  // for N >= 256 one stored group maps onto one code-bit group, and a short
  // code's group was read in code-bit order
  always_comb begin
    large_shift  = 2'(ret_n_log2_q - NLOG_W'(8));
    block        = 5'(ret_group_q >> large_shift);
    block_offset = ret_group_q & ((GROUP_W'(1) << large_shift) - GROUP_W'(1));
    large_group  = (GROUP_W'(gw_tables_pkg::SUBBLOCK_PATTERN[block]) << large_shift) | block_offset;
  end

  always_comb begin
    emit_core    = ret_core_q;
    emit_wr.half = ret_half_q;
    emit_wr.addr = GROUP_ADDR_W'(ret_small ? ret_group_q : large_group);
    emit_wr.data = filled;
    emit_last    = ret_last_q;
  end

  // Every core has its own write register, loaded only for its own writes.
  // One shared register drove the inputs of both cores and missed the clock
  // before placement, and distinct enables keep synthesis from merging them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      out_q       <= '0;
      done_q      <= 1'b0;
      done_core_q <= '0;
      done_half_q <= 1'b0;
    end else begin
      done_q <= emit && emit_last;
      for (int core = 0; core < NUM_CORES; core++) begin
        out_valid_q[core] <= emit && (emit_core == CORE_W'(core));
        if (emit && (emit_core == CORE_W'(core))) begin
          out_q[core] <= emit_wr;
        end
      end
      if (emit) begin
        done_core_q <= emit_core;
        done_half_q <= emit_wr.half;
      end
    end
  end

  // no job waits for or is in its write-out
  always_comb begin
    idle_o = (state_q == DUMP_IDLE) && !ret_valid_q && (out_valid_q == '0) && !done_q;
    for (int set = 0; set < SETS; set++) begin
      if ((set_state_q[set] == SET_FULL) || (set_state_q[set] == SET_DUMP)) idle_o = 1'b0;
    end
  end

  assign wr_valid_o  = out_valid_q;
  assign wr_o        = out_q;
  assign done_o      = done_q;
  assign done_core_o = done_core_q;
  assign done_half_o = done_half_q;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  logic [LANES-1:0] lane_clash;
  logic [BANKS-1:0] bank_hits;
  logic [BANKS-1:0] group_banks;

  always_comb begin
    lane_clash = '0;
    for (int lane = 1; lane < LANES; lane++) begin
      for (int other = 0; other < lane; other++) begin
        if (chunk_mask_i[lane] && chunk_mask_i[other] &&
            (chunk_pos_i[lane][BANK_W-1:0] == chunk_pos_i[other][BANK_W-1:0]) &&
            (chunk_pos_i[lane] != chunk_pos_i[other])) begin
          lane_clash[lane] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    bank_hits = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (merge_mask[lane]) begin
        bank_hits[merge_pos[lane][BANK_W-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    group_banks = '0;
    for (int lane = 0; lane < GROUP; lane++) begin
      group_banks[ret_pos_q[lane][BANK_W-1:0]] = 1'b1;
    end
  end

  `GW_ASSERT_NEVER(start_not_free, start_i && !start_ready_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(start_core_range, start_i && (32'(core_i) >= NUM_CORES), clk_i, rst_ni)
  `GW_ASSERT_NEVER(emit_core_range, emit && (32'(emit_core) >= NUM_CORES), clk_i, rst_ni)
  `GW_ASSERT_NEVER(abort_while_busy, abort_i && busy_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(abort_not_filling, abort_i && (set_state_q[fill_set_q] != SET_FILL), clk_i,
                   rst_ni)
  `GW_ASSERT_NEVER(last_not_filling, b_last_q && (set_state_q[b_set_q] != SET_FILL), clk_i, rst_ni)
  `GW_ASSERT_NEVER(chunk_not_filling, chunk_valid_i && (set_state_q[fill_set_q] != SET_FILL),
                   clk_i, rst_ni)
  `GW_ASSERT_NEVER(bank_collision, chunk_valid_i && (lane_clash != '0), clk_i, rst_ni)
  `GW_ASSERT_NEVER(merged_bank_shared, $countones(bank_hits) != $countones(merge_mask), clk_i,
                   rst_ni)
  `GW_ASSERT_NEVER(group_bank_clash, ret_valid_q && ($countones(group_banks) != GROUP), clk_i,
                   rst_ni)
  `GW_ASSERT_NEVER(group_past_code,
                   ret_valid_q && ({1'b0, ret_pos_q[0]} >= ((POS_W + 1)'(1) << ret_n_log2_q)),
                   clk_i, rst_ni)

endmodule
