// ============================================================================
// gw_recovery_fetch.sv : LLR read bursts and byte realignment
// ============================================================================

`include "gw_assert.svh"

module gw_recovery_fetch #(
    parameter  int unsigned FIFO_DEPTH = 32,
    parameter  int unsigned MAX_BURST  = 8,
    parameter  int unsigned LANES      = 16,
    parameter  int unsigned JOBS       = 5,
    localparam int unsigned TAKE_W     = $clog2(LANES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // read issue, one job at a time, up to JOBS jobs open
    input  logic                      issue_i,
    output logic                      issue_ready_o,
    input  logic [gw_pkg::ADDR_W-1:0] addr_i,
    input  logic [   gw_pkg::E_W-1:0] e_len_i,
    input  logic                      restart_i,

    output logic               mem_ar_valid_o,
    input  logic               mem_ar_ready_i,
    output gw_pkg::mem_cmd_t   mem_ar_o,
    input  logic               mem_r_valid_i,
    output logic               mem_r_ready_o,
    input  gw_pkg::mem_rdata_t mem_r_i,

    // consumer, in issue order
    input  logic                                    begin_i,
    input  logic [       3:0]                       head_i,
    input  logic [       2:0]                       shift_i,
    input  logic [TAKE_W-1:0]                       take_i,
    input  logic                                    end_i,
    output logic [       5:0]                       avail_o,
    output logic [ LANES-1:0][gw_pkg::LLR_CH_W-1:0] data_o,
    output logic                                    error_o,
    output logic                                    drained_o
);

  import gw_pkg::*;

  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned CNT_W = PTR_W + 1;
  localparam int unsigned BEATS_W = E_W - 2;
  localparam int unsigned BEAT_LLRS = MEM_DATA_W / LLR_MEM_W;
  localparam int unsigned WINDOW = 2 * BEAT_LLRS;
  localparam int unsigned HOLD = 4;
  localparam int unsigned JOB_W = $clog2(JOBS + 1);

  localparam logic signed [LLR_MEM_W-1:0] CH_HIGH = LLR_MEM_W'(LLR_CH_MAX);
  localparam logic signed [LLR_MEM_W-1:0] CH_LOW = -CH_HIGH;

  // --------------------------------------------------------------------------
  // Burst issue
  // --------------------------------------------------------------------------

  logic                                ready_q;
  logic     [ ADDR_W-1:0]              beat_addr_q;
  logic     [BEATS_W-1:0]              beats_left_q;
  logic                                ar_valid_q;
  mem_cmd_t                            ar_q;
  logic     [  CNT_W-1:0]              reserved_q;
  logic     [        5:0]              bursts_q;

  logic     [BEATS_W-1:0]              beats_total;
  logic     [        8:0]              to_boundary;
  logic     [BEATS_W-1:0]              burst_beats;
  logic                                issue;
  logic                                ar_done;
  logic                                r_beat;
  logic                                r_done;
  logic                                r_bad;
  logic                                push;
  logic                                pop;

  // beats still to return and error flag of the open jobs, oldest first
  logic     [  JOB_W-1:0]              jobs_q;
  logic     [  JOB_W-1:0]              jobs_d;
  logic     [   JOBS-1:0][BEATS_W-1:0] owed_q;
  logic     [   JOBS-1:0][BEATS_W-1:0] owed_d;
  logic     [   JOBS-1:0]              failed_q;
  logic     [   JOBS-1:0]              failed_d;
  logic     [   JOBS-1:0]              owner;

  assign beats_total = BEATS_W'(({1'b0, e_len_i} + (E_W + 1)'(addr_i[3:0]) + (E_W + 1)'(15)) >> 4);
  assign to_boundary = 9'd256 - 9'(beat_addr_q[11:4]);

  always_comb begin
    burst_beats = beats_left_q;
    if (burst_beats > BEATS_W'(MAX_BURST)) burst_beats = BEATS_W'(MAX_BURST);
    if (burst_beats > BEATS_W'(to_boundary)) burst_beats = BEATS_W'(to_boundary);
  end

  assign issue_ready_o = (beats_left_q == '0) && (failed_q == '0) && (32'(jobs_q) < JOBS);

  assign issue   = ready_q && !ar_valid_q && (failed_q == '0) && (beats_left_q != '0) &&
                   ((32'(reserved_q) + 32'(burst_beats)) <= FIFO_DEPTH);
  assign ar_done = ar_valid_q && mem_ar_ready_i;
  assign r_beat = mem_r_valid_i && mem_r_ready_o;
  assign r_done = r_beat && mem_r_i.last;
  assign r_bad = mem_r_i.resp[1];

  // After any error nothing more is queued. The open jobs are restarted
  // from their first beat once every burst has returned.
  assign push = r_beat && !r_bad && (failed_q == '0);

  // A returned beat belongs to the oldest job that is still owed beats,
  // because every job reads on one ID and beats return in order.
  always_comb begin
    owner = '0;
    for (int job = JOBS - 1; job >= 0; job--) begin
      if (owed_q[job] != '0) owner = JOBS'(1) << job;
    end
  end

  always_comb begin
    owed_d   = owed_q;
    failed_d = failed_q;
    jobs_d   = jobs_q;

    if (r_beat) begin
      for (int job = 0; job < JOBS; job++) begin
        if (owner[job]) begin
          owed_d[job] = owed_q[job] - BEATS_W'(1);
          if (r_bad) failed_d[job] = 1'b1;
        end
      end
    end

    if (end_i) begin
      owed_d   = {BEATS_W'(0), owed_d[JOBS-1:1]};
      failed_d = {1'b0, failed_d[JOBS-1:1]};
      jobs_d   = jobs_d - JOB_W'(1);
    end

    if (issue_i) begin
      owed_d[jobs_d] = beats_total;
      jobs_d         = jobs_d + JOB_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      beat_addr_q  <= '0;
      beats_left_q <= '0;
      ar_valid_q   <= 1'b0;
      ar_q         <= '0;
      reserved_q   <= '0;
      bursts_q     <= '0;
      jobs_q       <= '0;
      owed_q       <= '0;
      failed_q     <= '0;
    end else begin
      ready_q <= 1'b1;

      if (restart_i) begin
        beats_left_q <= '0;
        reserved_q   <= '0;
        jobs_q       <= '0;
        owed_q       <= '0;
        failed_q     <= '0;
      end else begin
        jobs_q   <= jobs_d;
        owed_q   <= owed_d;
        failed_q <= failed_d;

        if (issue_i) begin
          beat_addr_q  <= {addr_i[ADDR_W-1:4], 4'd0};
          beats_left_q <= beats_total;
        end else if (issue) begin
          beat_addr_q  <= beat_addr_q + ADDR_W'({burst_beats, 4'd0});
          beats_left_q <= beats_left_q - burst_beats;
        end

        reserved_q <= reserved_q + (issue ? CNT_W'(burst_beats) : '0) - CNT_W'(pop);
      end

      if (issue) begin
        ar_valid_q <= 1'b1;
        ar_q.addr  <= beat_addr_q;
        ar_q.len   <= MEM_LEN_W'(burst_beats - BEATS_W'(1));
      end else if (ar_done) begin
        ar_valid_q <= 1'b0;
      end

      bursts_q <= bursts_q + 6'(ar_done) - 6'(r_done);
    end
  end

  assign mem_ar_valid_o = ar_valid_q;
  assign mem_ar_o       = ar_q;
  assign mem_r_ready_o  = ready_q;
  assign error_o        = failed_q[0];
  assign drained_o      = !ar_valid_q && (bursts_q == '0);

  // --------------------------------------------------------------------------
  // Read data queue
  // --------------------------------------------------------------------------

  logic [     PTR_W-1:0]                 wr_ptr_q;
  logic [     PTR_W-1:0]                 rd_ptr_q;
  logic [     CNT_W-1:0]                 count_q;
  logic [MEM_DATA_W-1:0]                 ram_rdata;

  logic [           2:0]                 window_beats_q;
  logic [           3:0]                 head_q;
  logic                                  pending_q;
  logic [      HOLD-1:0][MEM_DATA_W-1:0] window_q;
  logic [           4:0]                 head_sum;
  logic [           1:0]                 beats_used;
  logic [           2:0]                 beats_after_pop;

  // The pop looks at the window after this cycle's take, so a take that
  // frees a beat refills it at once. Two more beats let the next job's
  // first two beats wait behind the end of the current one, so its first
  // take is not cut short by its start offset.
  assign pop = (count_q != '0) && ((beats_after_pop + 3'(pending_q)) < 3'(HOLD));

  gw_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(MEM_DATA_W)
  ) u_queue (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(wr_ptr_q),
      .wdata_i(mem_r_i.data),
      .re_i   (pop),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (restart_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + PTR_W'(1);
      if (pop) rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // --------------------------------------------------------------------------
  // Realignment window
  // --------------------------------------------------------------------------

  // the last take of a job also drops the rest of its last beat
  assign head_sum        = 5'(head_q) + 5'(take_i);
  assign beats_used      = end_i ? 2'((6'(head_sum) + 6'd15) >> 4) : 2'(head_sum[4]);
  assign beats_after_pop = window_beats_q - 3'(beats_used);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_beats_q <= '0;
      head_q         <= '0;
      pending_q      <= 1'b0;
      window_q       <= '0;
    end else if (restart_i) begin
      window_beats_q <= '0;
      head_q         <= '0;
      pending_q      <= 1'b0;
    end else begin
      pending_q <= pop;
      head_q    <= begin_i ? head_i : head_sum[3:0];

      for (int beat = 0; beat < HOLD; beat++) begin
        if (beat + int'(beats_used) < HOLD) window_q[beat] <= window_q[beat+int'(beats_used)];
      end
      if (pending_q) begin
        window_q[beats_after_pop] <= ram_rdata;
      end
      window_beats_q <= beats_after_pop + 3'(pending_q);
    end
  end

  assign avail_o = (window_beats_q == '0) ? '0 :
                   (window_beats_q == 3'd1) ? 6'd16 - 6'(head_q) : 6'd32 - 6'(head_q);

  // --------------------------------------------------------------------------
  // Shift and saturation
  // --------------------------------------------------------------------------

  logic [WINDOW-1:0][LLR_MEM_W-1:0] window_llrs;

  assign window_llrs = window_q[1:0];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [LLR_MEM_W-1:0] raw;
      logic signed [LLR_MEM_W-1:0] shifted;
      raw     = window_llrs[5'(head_q)+5'(lane)];
      shifted = raw >>> shift_i;
      if (shifted > CH_HIGH) begin
        data_o[lane] = CH_HIGH[LLR_CH_W-1:0];
      end else if (shifted < CH_LOW) begin
        data_o[lane] = CH_LOW[LLR_CH_W-1:0];
      end else begin
        data_o[lane] = shifted[LLR_CH_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  `GW_ASSERT_HANDSHAKE(ar_hs, mem_ar_valid_o, mem_ar_ready_i, mem_ar_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(take_over_avail, 6'(take_i) > avail_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(take_over_lanes, 32'(take_i) > LANES, clk_i, rst_ni)
  `GW_ASSERT_NEVER(queue_overflow, push && (count_q == CNT_W'(FIFO_DEPTH)), clk_i, rst_ni)
  `GW_ASSERT_NEVER(burst_underflow, r_done && (bursts_q == '0) && !ar_done, clk_i, rst_ni)
  `GW_ASSERT_NEVER(window_overflow, (4'(window_beats_q) + 4'(pending_q)) > 4'(HOLD), clk_i, rst_ni)
  `GW_ASSERT_NEVER(issue_not_ready, issue_i && !issue_ready_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(beat_not_owed, r_beat && (owed_q == '0), clk_i, rst_ni)
  `GW_ASSERT_NEVER(end_with_beats_owed, end_i && (owed_q[0] != '0), clk_i, rst_ni)
  `GW_ASSERT_NEVER(end_without_job, end_i && (jobs_q == '0), clk_i, rst_ni)
  `GW_ASSERT_NEVER(end_without_take, end_i && (take_i == '0), clk_i, rst_ni)
  `GW_ASSERT_NEVER(too_many_jobs, 32'(jobs_q) > JOBS, clk_i, rst_ni)
  `GW_ASSERT_NEVER(restart_in_flight, restart_i && !drained_o, clk_i, rst_ni)

  // nothing is owed to or failed on a job that is not open
  for (genvar job = 0; job < JOBS; job++) begin : g_job_checks
    `GW_ASSERT_NEVER(state_past_open,
                     (32'(jobs_q) <= job) && ((owed_q[job] != '0) || failed_q[job]), clk_i, rst_ni)
  end

endmodule
