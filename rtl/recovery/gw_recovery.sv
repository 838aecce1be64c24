// ============================================================================
// gw_recovery.sv : Rate recovery into a core LLR buffer
// ============================================================================

`include "gw_assert.svh"

module gw_recovery #(
    parameter int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES
) (
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid_i,
    output logic req_ready_o,
    input gw_pkg::rec_req_t req_i,
    output logic done_valid_o,
    output gw_pkg::rec_done_t done_o,

    // memory
    output logic mem_ar_valid_o,
    input logic mem_ar_ready_i,
    output gw_pkg::mem_cmd_t mem_ar_o,
    input logic mem_r_valid_i,
    output logic mem_r_ready_o,
    input gw_pkg::mem_rdata_t mem_r_i,

    // core LLR buffers
    output logic [NUM_CORES-1:0] llr_wr_valid_o,
    output gw_pkg::llr_wr_t [NUM_CORES-1:0] llr_wr_o,
    output logic [gw_pkg::NUM_ERR-1:0] err_o
);

  import gw_pkg::*;

  localparam int unsigned CODE_MAX = gw_cfg_pkg::NMAX_DEC;
  localparam int unsigned POS_W = $clog2(CODE_MAX);
  localparam int unsigned BANKS = 64;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned LANES = MEM_DATA_W / LLR_MEM_W;
  localparam int unsigned TAKE_W = $clog2(LANES + 1);
  localparam int unsigned SIDE_W = 7;
  localparam int unsigned TRI_MAX = 1 << SIDE_W;
  localparam int unsigned QUEUE = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);
  localparam int unsigned COUNT_W = $clog2(QUEUE + 1);

  // --------------------------------------------------------------------------
  // Triangle sizes
  // --------------------------------------------------------------------------

  typedef logic [TRI_MAX-1:0][E_W:0] tri_table_t;

  function automatic tri_table_t triangle_sizes();
    tri_table_t sizes;
    for (int t = 0; t < TRI_MAX; t++) begin
      sizes[t] = (E_W + 1)'(t * (t + 1) / 2);
    end
    return sizes;
  endfunction

  localparam tri_table_t TRIANGLE = triangle_sizes();

  // --------------------------------------------------------------------------
  // Request and sequencing
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_LOAD  = 2'd1,
    ST_DRAIN = 2'd2
  } state_e;

  typedef enum logic [1:0] {
    PREP_SIDE = 2'd0,
    PREP_GAP  = 2'd1,
    PREP_TAIL = 2'd2
  } prep_e;

  typedef struct packed {
    rec_req_t          req;
    logic [SIDE_W:0]   side;
    logic [SIDE_W-1:0] last_row;
    logic [SIDE_W:0]   last_len;
    logic [SIDE_W:0]   col_left;
  } job_t;

  // waiting jobs, oldest at the head
  job_t      [  QUEUE-1:0]               queue_q;
  logic      [QUEUE_W-1:0]               head_q;
  logic      [COUNT_W-1:0]               count_q;
  logic      [COUNT_W-1:0]               prepped_q;
  logic      [COUNT_W-1:0]               issued_q;
  logic      [QUEUE_W-1:0]               tail;
  logic      [QUEUE_W-1:0]               prep_index;
  logic      [QUEUE_W-1:0]               issue_index;
  job_t                                  head_job;
  job_t                                  prep_job;
  job_t                                  issue_job;

  // triangle of the job being prepared
  prep_e                                 prep_q;
  logic                                  prep_busy;
  logic                                  prep_done;
  logic      [   SIDE_W:0]               prep_side_q;
  logic      [ SIDE_W-1:0]               prep_gap_q;

  // current job
  state_e                                state_q;
  rec_req_t                              req_q;
  logic                                  ready_q;
  logic                                  accept;
  logic                                  issue;
  logic                                  launch;
  logic                                  job_end;
  logic                                  drain_done;
  logic      [    E_W-1:0]               mask_q;
  logic                                  single_row_q;

  // triangle of the channel interleaver
  logic      [   SIDE_W:0]               side_q;
  logic      [ SIDE_W-1:0]               last_row_q;
  logic      [   SIDE_W:0]               last_len_q;

  // stream position, offset included
  logic      [    E_W-1:0]               e_left_q;
  logic      [   SIDE_W:0]               col_q;
  logic      [   SIDE_W:0]               col_left_q;
  logic      [   SIDE_W:0]               col_left_d;
  logic      [    LANES:0]               col_top_q;
  logic      [    LANES:0]               in_col_q;
  logic      [    LANES:0][     E_W-1:0] row_start_q;
  logic      [   SIDE_W:0]               row_step_q;
  logic      [    E_W-1:0]               base_q;
  logic      [    E_W-1:0]               next_base_q;
  logic      [   SIDE_W:0]               next_len_q;

  // datapath hand-offs
  logic      [ TAKE_W-1:0]               take;
  logic      [        5:0]               avail;
  logic      [  LANES-1:0][LLR_CH_W-1:0] fetch_data;
  logic                                  fetch_ready;
  logic                                  fetch_error;
  logic                                  fetch_drained;
  logic                                  fold_ready;
  logic                                  fold_busy;
  logic                                  fold_idle;
  logic                                  fold_done;
  logic      [ CORE_W-1:0]               fold_done_core;
  logic                                  fold_done_half;

  logic                                  done_valid_q;
  rec_done_t                             done_q;

  assign tail = head_q + QUEUE_W'(count_q);
  assign prep_index = head_q + QUEUE_W'(prepped_q);
  assign issue_index = head_q + QUEUE_W'(issued_q);
  assign head_job = queue_q[head_q];
  assign prep_job = queue_q[prep_index];
  assign issue_job = queue_q[issue_index];

  assign accept = req_valid_i && req_ready_o;
  assign req_ready_o = ready_q && (count_q != COUNT_W'(QUEUE));
  assign prep_busy = (prepped_q != count_q);
  assign prep_done = prep_busy && (prep_q == PREP_TAIL);
  assign issue = (issued_q != count_q) && fetch_ready;
  assign job_end = (state_q == ST_LOAD) && (take != '0) && (E_W'(take) == e_left_q);
  assign launch      = (prepped_q != '0) && (issued_q != '0) && fold_ready &&
                       ((state_q == ST_IDLE) || job_end);

  // a failed job reports once its bursts are back and every older job is out
  assign drain_done = (state_q == ST_DRAIN) && fetch_drained && !fold_busy && fold_idle;

  // --------------------------------------------------------------------------
  // Lane positions
  // --------------------------------------------------------------------------

  // In stream order the channel interleaver walks down a column, so lane k
  // sits k rows below the head. Row i + k starts k*d - k(k-1)/2 entries after
  // row i, with d = T - i. A take may run on into the next column, where lane
  // k sits k - col_left rows below the top and row m starts m*T - m(m-1)/2
  // entries after it.
  logic [   LANES:0][  E_W-1:0] lane_e;
  logic [   LANES:0][  E_W-1:0] next_row;
  logic [   LANES:0][  E_W-1:0] next_e;
  logic [ LANES-1:0][POS_W-1:0] lane_pos;
  logic [TAKE_W-1:0]            limit;
  logic [TAKE_W-1:0]            distinct;
  logic [SIDE_W+1:0]            span_left;

  // lane k is the top of the next column where col_top[k] is set
  always_comb begin
    for (int k = 0; k <= LANES; k++) begin
      next_row[k] = '0;
      for (int m = 0; m <= k; m++) begin
        if (col_top_q[k-m]) next_row[k] = row_start_q[m];
      end
      next_e[k] = next_base_q + next_row[k];
    end
  end

  always_comb begin
    for (int k = 0; k <= LANES; k++) begin
      if (!req_q.ibil) begin
        lane_e[k] = base_q + E_W'(k);
      end else if (in_col_q[k]) begin
        lane_e[k] = base_q + E_W'(k) * E_W'(row_step_q) - E_W'(k * (k - 1) / 2);
      end else begin
        lane_e[k] = next_e[k];
      end
    end
    for (int k = 0; k < LANES; k++) begin
      lane_pos[k] = POS_W'(lane_e[k] & mask_q);
    end
  end

  assign span_left = (SIDE_W + 2)'(col_left_q) + (SIDE_W + 2)'(next_len_q);

  always_comb begin
    limit = (e_left_q > E_W'(LANES)) ? TAKE_W'(LANES) : TAKE_W'(e_left_q);
    if (req_q.ibil && (span_left < (SIDE_W + 2)'(limit))) begin
      limit = TAKE_W'(span_left);
    end
    if (6'(limit) > avail) begin
      limit = TAKE_W'(avail);
    end
  end

  // Lanes up to the first one whose bank an earlier lane already uses. Up
  // to N = 64 a bank holds a single position, and lanes that meet there are
  // merged in the fold. Above it they stop the take, because comparing whole
  // positions would put the top carries of the lane positions on this path.
  always_comb begin
    distinct = TAKE_W'(LANES);
    for (int k = LANES - 1; k > 0; k--) begin
      for (int j = 0; j < k; j++) begin
        if (!single_row_q && (lane_pos[k][BANK_W-1:0] == lane_pos[j][BANK_W-1:0])) begin
          distinct = TAKE_W'(k);
        end
      end
    end
  end

  always_comb begin
    take = '0;
    if ((state_q == ST_LOAD) && !fetch_error) begin
      take = (distinct < limit) ? distinct : limit;
    end
  end

  // --------------------------------------------------------------------------
  // Column lengths
  // --------------------------------------------------------------------------

  logic [SIDE_W:0] after_next_len;
  logic [SIDE_W:0] third_len;
  logic [SIDE_W:0] head_next_len;
  logic [SIDE_W:0] side_count;
  logic [   E_W:0] side_size;
  logic [     3:0] tail_rows;

  // column j holds min(T - j, last_row + (j < last_len)) rows
  function automatic logic [SIDE_W:0] column_length(
      input logic [SIDE_W:0] col, input logic [SIDE_W:0] side, input logic [SIDE_W-1:0] last_row,
      input logic [SIDE_W:0] last_len);
    logic [SIDE_W:0] by_side;
    logic [SIDE_W:0] by_fill;
    by_side = (col < side) ? side - col : '0;
    by_fill = (SIDE_W + 1)'(last_row) + (SIDE_W + 1)'(col < last_len);
    return (by_side < by_fill) ? by_side : by_fill;
  endfunction

  assign after_next_len = column_length(col_q + (SIDE_W + 1)'(2), side_q, last_row_q, last_len_q);
  assign third_len = column_length(col_q + (SIDE_W + 1)'(3), side_q, last_row_q, last_len_q);
  assign head_next_len = column_length(
      (SIDE_W + 1)'(1), head_job.side, head_job.last_row, head_job.last_len
  );

  // T is one more than the number of triangles smaller than E
  always_comb begin
    side_count = (SIDE_W + 1)'(1);
    for (int t = 1; t < TRI_MAX; t++) begin
      side_count = side_count + (SIDE_W + 1)'(TRIANGLE[t] < (E_W + 1)'(prep_job.req.e_len));
    end
  end

  assign side_size = ((E_W + 1)'(prep_side_q) * ((E_W + 1)'(prep_side_q) + (E_W + 1)'(1))) >> 1;

  // rows left empty at the end of the triangle
  always_comb begin
    tail_rows = '0;
    for (int t = 1; t < 16; t++) begin
      tail_rows = tail_rows + 4'(TRIANGLE[t] <= (E_W + 1)'(prep_gap_q));
    end
  end

  // --------------------------------------------------------------------------
  // Rows left in the column
  // --------------------------------------------------------------------------

  // The count is also kept decoded, so the lane positions of the next take do
  // not wait for a compare against it.
  always_comb begin
    col_left_d = col_left_q;
    if (launch) begin
      col_left_d = head_job.col_left;
    end else if ((state_q == ST_LOAD) && !fetch_error && (take != '0) && req_q.ibil) begin
      if ((SIDE_W + 1)'(take) < col_left_q) begin
        col_left_d = col_left_q - (SIDE_W + 1)'(take);
      end else if ((SIDE_W + 2)'(take) < span_left) begin
        col_left_d = (SIDE_W + 1)'(span_left - (SIDE_W + 2)'(take));
      end else begin
        col_left_d = after_next_len;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_left_q <= '0;
      col_top_q  <= (LANES + 1)'(1);
      in_col_q   <= '0;
    end else begin
      col_left_q <= col_left_d;
      for (int k = 0; k <= LANES; k++) begin
        col_top_q[k] <= (col_left_d == (SIDE_W + 1)'(k));
        in_col_q[k]  <= ((SIDE_W + 1)'(k) < col_left_d);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Job queue
  // --------------------------------------------------------------------------

  // Up to four jobs wait behind the one that loads, so the read latency is
  // hidden behind short jobs. Their triangles are worked out one after
  // another, and their reads are issued in order as soon as the reads ahead
  // of them are out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      queue_q     <= '0;
      head_q      <= '0;
      count_q     <= '0;
      prepped_q   <= '0;
      issued_q    <= '0;
      prep_q      <= PREP_SIDE;
      prep_side_q <= '0;
      prep_gap_q  <= '0;
    end else begin
      ready_q   <= 1'b1;
      count_q   <= count_q + COUNT_W'(accept) - COUNT_W'(launch);
      prepped_q <= prepped_q + COUNT_W'(prep_done) - COUNT_W'(launch);
      issued_q  <= issued_q + COUNT_W'(issue) - COUNT_W'(launch);

      // a failed job's restart clears the reads of every waiting job
      if (drain_done) issued_q <= '0;

      if (launch) head_q <= head_q + QUEUE_W'(1);

      if (accept) queue_q[tail].req <= req_i;

      // triangle side T, nulls M = T(T+1)/2 - E, then the last row
      case (prep_q)
        PREP_SIDE: begin
          if (prep_busy) begin
            prep_side_q <= side_count;
            prep_q      <= PREP_GAP;
          end
        end
        PREP_GAP: begin
          prep_gap_q <= SIDE_W'(side_size - (E_W + 1)'(prep_job.req.e_len));
          prep_q     <= PREP_TAIL;
        end
        PREP_TAIL: begin
          queue_q[prep_index].side <= prep_side_q;
          queue_q[prep_index].last_row <= SIDE_W'(prep_side_q - (SIDE_W + 1)'(1) -
                                                  (SIDE_W + 1)'(tail_rows));
          queue_q[prep_index].last_len <= (SIDE_W + 1)'(tail_rows) + (SIDE_W + 1)'(1) -
                                          (SIDE_W + 1)'((E_W + 1)'(prep_gap_q) - TRIANGLE[tail_rows]);
          queue_q[prep_index].col_left <= prep_side_q - (SIDE_W + 1)'(tail_rows);
          prep_q <= PREP_SIDE;
        end
        default: prep_q <= PREP_SIDE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Current job
  // --------------------------------------------------------------------------

  logic [E_W-1:0] head_offset;
  logic [E_W-1:0] head_mask;

  assign head_offset = (head_job.req.rm_mode == RM_PUNCT) ?
      E_W'((E_W + 1)'(1) << head_job.req.n_log2) - head_job.req.e_len : '0;
  assign head_mask = (head_job.req.rm_mode == RM_REPEAT) ?
      E_W'(((E_W + 1)'(1) << head_job.req.n_log2) - (E_W + 1)'(1)) : '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      req_q        <= '0;
      mask_q       <= '0;
      single_row_q <= 1'b0;
      side_q       <= '0;
      last_row_q   <= '0;
      last_len_q   <= '0;
      e_left_q     <= '0;
      col_q        <= '0;
      row_step_q   <= '0;
      row_start_q  <= '0;
      base_q       <= '0;
      next_base_q  <= '0;
      next_len_q   <= '0;
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= 1'b0;

      if (fold_done) begin
        done_valid_q <= 1'b1;
        done_q       <= '{core: fold_done_core, half: fold_done_half, error: 1'b0};
      end

      case (state_q)
        ST_LOAD: begin
          if (fetch_error) begin
            state_q <= ST_DRAIN;
          end else if (take != '0) begin
            e_left_q <= e_left_q - E_W'(take);
            base_q   <= lane_e[take];
            if (req_q.ibil) begin
              if ((SIDE_W + 1)'(take) < col_left_q) begin
                row_step_q <= row_step_q - (SIDE_W + 1)'(take);
              end else if ((SIDE_W + 2)'(take) < span_left) begin
                // the take ended in the next column
                col_q       <= col_q + (SIDE_W + 1)'(1);
                row_step_q  <= side_q + col_left_q - (SIDE_W + 1)'(take);
                next_base_q <= next_base_q + E_W'(1);
                next_len_q  <= after_next_len;
              end else begin
                // the take used up the next column as well
                col_q       <= col_q + (SIDE_W + 1)'(2);
                row_step_q  <= side_q;
                base_q      <= next_base_q + E_W'(1);
                next_base_q <= next_base_q + E_W'(2);
                next_len_q  <= third_len;
              end
            end
            if (job_end) begin
              state_q <= ST_IDLE;
            end
          end
        end

        // keep taking and dropping beats until every burst has returned
        ST_DRAIN: begin
          if (drain_done) begin
            done_valid_q <= 1'b1;
            done_q       <= '{core: req_q.core, half: req_q.half, error: 1'b1};
            state_q      <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase

      if (launch) begin
        state_q      <= ST_LOAD;
        req_q        <= head_job.req;
        mask_q       <= head_mask;
        single_row_q <= (head_job.req.n_log2 <= NLOG_W'(BANK_W));
        side_q       <= head_job.side;
        last_row_q   <= head_job.last_row;
        last_len_q   <= head_job.last_len;
        e_left_q     <= head_job.req.e_len;
        col_q        <= '0;
        for (int m = 0; m <= LANES; m++) begin
          row_start_q[m] <= E_W'(m) * E_W'(head_job.side) - E_W'(m * (m - 1) / 2);
        end
        row_step_q  <= head_job.side;
        base_q      <= head_offset;
        next_base_q <= head_offset + E_W'(1);
        next_len_q  <= head_next_len;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fetch
  // --------------------------------------------------------------------------

  gw_recovery_fetch #(
      .LANES(LANES),
      .JOBS (QUEUE + 1)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (issue),
      .issue_ready_o (fetch_ready),
      .addr_i        (issue_job.req.llr_addr),
      .e_len_i       (issue_job.req.e_len),
      .restart_i     (drain_done),
      .mem_ar_valid_o(mem_ar_valid_o),
      .mem_ar_ready_i(mem_ar_ready_i),
      .mem_ar_o      (mem_ar_o),
      .mem_r_valid_i (mem_r_valid_i),
      .mem_r_ready_o (mem_r_ready_o),
      .mem_r_i       (mem_r_i),
      .begin_i       (launch),
      .head_i        (head_job.req.llr_addr[3:0]),
      .shift_i       (req_q.llr_shift),
      .take_i        (take),
      .end_i         (job_end),
      .avail_o       (avail),
      .data_o        (fetch_data),
      .error_o       (fetch_error),
      .drained_o     (fetch_drained)
  );

  // --------------------------------------------------------------------------
  // Fold and write-out
  // --------------------------------------------------------------------------

  logic [LANES-1:0] take_mask;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      take_mask[k] = (TAKE_W'(k) < take);
    end
  end

  gw_recovery_fold #(
      .NUM_CORES(NUM_CORES),
      .CODE_MAX(CODE_MAX),
      .BANKS(BANKS),
      .LANES(LANES)
  ) u_fold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (launch),
      .start_ready_o(fold_ready),
      .n_log2_i     (head_job.req.n_log2),
      .rm_mode_i    (head_job.req.rm_mode),
      .e_len_i      (head_job.req.e_len),
      .half_i       (head_job.req.half),
      .core_i       (head_job.req.core),
      .abort_i      (drain_done),
      .chunk_valid_i(take != '0),
      .chunk_last_i (job_end),
      .chunk_mask_i (take_mask),
      .chunk_pos_i  (lane_pos),
      .chunk_data_i (fetch_data),
      .busy_o       (fold_busy),
      .idle_o       (fold_idle),
      .done_o       (fold_done),
      .done_core_o  (fold_done_core),
      .done_half_o  (fold_done_half),
      .wr_valid_o   (llr_wr_valid_o),
      .wr_o         (llr_wr_o)
  );

  assign done_valid_o = done_valid_q;
  assign done_o       = done_q;

  always_comb begin
    err_o                = '0;
    err_o[ERR_LLR_FETCH] = done_valid_q && done_q.error;
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  `GW_ASSERT_HANDSHAKE(req_hs, req_valid_i, req_ready_o, req_i, clk_i, rst_ni)
  `GW_ASSERT_NEVER(e_out_of_range, accept && ((req_i.e_len == '0) || (req_i.e_len > E_W'(EMAX))),
                   clk_i, rst_ni)
  `GW_ASSERT_NEVER(n_out_of_range,
                   accept && ((req_i.n_log2 < NLOG_W'(5)) || ((32'(1) << req_i.n_log2) > CODE_MAX)),
                   clk_i, rst_ni)
  `GW_ASSERT_NEVER(
      mode_mismatch,
      accept && ((req_i.rm_mode == RM_REPEAT) != (32'(req_i.e_len) >= (32'(1) << req_i.n_log2))),
      clk_i, rst_ni)
  `GW_ASSERT_ONEHOT0(core_valid, llr_wr_valid_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(core_out_of_range, accept && (32'(req_i.core) >= NUM_CORES), clk_i, rst_ni)
  `GW_ASSERT_NEVER(launch_while_loading, launch && (state_q == ST_LOAD) && !job_end, clk_i, rst_ni)
  `GW_ASSERT_NEVER(fold_done_in_drain, fold_done && drain_done, clk_i, rst_ni)
  `GW_ASSERT_NEVER(queue_counts,
                   (32'(count_q) > QUEUE) || (prepped_q > count_q) || (issued_q > count_q), clk_i,
                   rst_ni)
  `GW_ASSERT_NEVER(launch_unready, launch && ((prepped_q == '0) || (issued_q == '0)), clk_i, rst_ni)
  `GW_ASSERT_NEVER(issue_in_drain, issue && ((state_q == ST_DRAIN) || drain_done), clk_i, rst_ni)
  `GW_ASSERT_NEVER(take_past_next_column, req_q.ibil && ((SIDE_W + 2)'(take) > span_left), clk_i,
                   rst_ni)
  `GW_ASSERT_NEVER(column_past_side, (state_q == ST_LOAD) && req_q.ibil && (col_q >= side_q),
                   clk_i, rst_ni)

  // the decoded row count follows the count
  for (genvar k = 0; k <= LANES; k++) begin : g_column_checks
    `GW_ASSERT_NEVER(column_top_decode, col_top_q[k] != (col_left_q == (SIDE_W + 1)'(k)), clk_i,
                     rst_ni)
    `GW_ASSERT_NEVER(in_column_decode, in_col_q[k] != ((SIDE_W + 1)'(k) < col_left_q), clk_i,
                     rst_ni)
  end

  `GW_COVER(back_to_back, launch && job_end, clk_i, rst_ni)
  `GW_COVER(next_fails_first, (state_q == ST_LOAD) && fetch_error && (issued_q != '0), clk_i,
            rst_ni)
  `GW_COVER(take_spans_columns,
            (state_q == ST_LOAD) && req_q.ibil && ((SIDE_W + 1)'(take) > col_left_q), clk_i, rst_ni)
  `GW_COVER(queue_full_issued, (32'(count_q) == QUEUE) && (issued_q == count_q), clk_i, rst_ni)
  `GW_COVER(bank_limited_take, (state_q == ST_LOAD) && (take != '0) && (distinct < limit), clk_i,
            rst_ni)

endmodule
