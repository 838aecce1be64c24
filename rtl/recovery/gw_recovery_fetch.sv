// ============================================================================
// gw_recovery_fetch.sv : LLR read bursts and byte realignment
// ============================================================================

`include "gw_assert.svh"

module gw_recovery_fetch #(
    parameter int unsigned FIFO_DEPTH = 32,
    parameter int unsigned MAX_BURST  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      start_i,
    input logic [gw_pkg::ADDR_W-1:0] addr_i,
    input logic [   gw_pkg::E_W-1:0] e_len_i,
    input logic [               2:0] shift_i,

    output logic               mem_ar_valid_o,
    input  logic               mem_ar_ready_i,
    output gw_pkg::mem_cmd_t   mem_ar_o,
    input  logic               mem_r_valid_i,
    output logic               mem_r_ready_o,
    input  gw_pkg::mem_rdata_t mem_r_i,

    input  logic [                   3:0]                       take_i,
    output logic [                   5:0]                       avail_o,
    output logic [gw_pkg::GROUP_LLRS-1:0][gw_pkg::LLR_CH_W-1:0] data_o,
    output logic                                                error_o,
    output logic                                                drained_o
);

  import gw_pkg::*;

  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned CNT_W = PTR_W + 1;
  localparam int unsigned BEATS_W = E_W - 2;
  localparam int unsigned BEAT_LLRS = MEM_DATA_W / LLR_MEM_W;
  localparam int unsigned WINDOW = 2 * BEAT_LLRS;

  localparam logic signed [LLR_MEM_W-1:0] CH_HIGH = LLR_MEM_W'(LLR_CH_MAX);
  localparam logic signed [LLR_MEM_W-1:0] CH_LOW = -CH_HIGH;

  // --------------------------------------------------------------------------
  // Burst issue
  // --------------------------------------------------------------------------

  logic                   ready_q;
  logic     [ ADDR_W-1:0] beat_addr_q;
  logic     [BEATS_W-1:0] beats_left_q;
  logic                   ar_valid_q;
  mem_cmd_t               ar_q;
  logic     [  CNT_W-1:0] reserved_q;
  logic     [        5:0] bursts_q;
  logic                   error_q;

  logic     [BEATS_W-1:0] beats_total;
  logic     [        8:0] to_boundary;
  logic     [BEATS_W-1:0] burst_beats;
  logic                   issue;
  logic                   ar_done;
  logic                   r_done;
  logic                   r_bad;
  logic                   push;
  logic                   pop;

  assign beats_total = BEATS_W'(({1'b0, e_len_i} + (E_W + 1)'(addr_i[3:0]) + (E_W + 1)'(15)) >> 4);
  assign to_boundary = 9'd256 - 9'(beat_addr_q[11:4]);

  always_comb begin
    burst_beats = beats_left_q;
    if (burst_beats > BEATS_W'(MAX_BURST)) burst_beats = BEATS_W'(MAX_BURST);
    if (burst_beats > BEATS_W'(to_boundary)) burst_beats = BEATS_W'(to_boundary);
  end

  assign issue   = ready_q && !ar_valid_q && !error_q && (beats_left_q != '0) &&
                   ((32'(reserved_q) + 32'(burst_beats)) <= FIFO_DEPTH);
  assign ar_done = ar_valid_q && mem_ar_ready_i;
  assign r_done = mem_r_valid_i && mem_r_ready_o && mem_r_i.last;
  assign r_bad = mem_r_i.resp[1];
  assign push = mem_r_valid_i && mem_r_ready_o && !error_q && !r_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      beat_addr_q  <= '0;
      beats_left_q <= '0;
      ar_valid_q   <= 1'b0;
      ar_q         <= '0;
      reserved_q   <= '0;
      bursts_q     <= '0;
      error_q      <= 1'b0;
    end else begin
      ready_q <= 1'b1;

      if (start_i) begin
        beat_addr_q  <= {addr_i[ADDR_W-1:4], 4'd0};
        beats_left_q <= beats_total;
        reserved_q   <= '0;
        error_q      <= 1'b0;
      end else begin
        if (issue) begin
          ar_valid_q   <= 1'b1;
          ar_q.addr    <= beat_addr_q;
          ar_q.len     <= MEM_LEN_W'(burst_beats - BEATS_W'(1));
          beat_addr_q  <= beat_addr_q + ADDR_W'({burst_beats, 4'd0});
          beats_left_q <= beats_left_q - burst_beats;
        end else if (ar_done) begin
          ar_valid_q <= 1'b0;
        end

        reserved_q <= reserved_q + (issue ? CNT_W'(burst_beats) : '0) - CNT_W'(pop);

        if (mem_r_valid_i && mem_r_ready_o && r_bad) begin
          error_q <= 1'b1;
        end
      end

      bursts_q <= bursts_q + 6'(ar_done) - 6'(r_done);
    end
  end

  assign mem_ar_valid_o = ar_valid_q;
  assign mem_ar_o       = ar_q;
  assign mem_r_ready_o  = ready_q;
  assign error_o        = error_q;
  assign drained_o      = error_q && !ar_valid_q && (bursts_q == '0);

  // --------------------------------------------------------------------------
  // Read data queue
  // --------------------------------------------------------------------------

  logic [     PTR_W-1:0]                 wr_ptr_q;
  logic [     PTR_W-1:0]                 rd_ptr_q;
  logic [     CNT_W-1:0]                 count_q;
  logic [MEM_DATA_W-1:0]                 ram_rdata;

  logic [           1:0]                 window_beats_q;
  logic [           3:0]                 head_q;
  logic                                  pending_q;
  logic [           1:0][MEM_DATA_W-1:0] window_q;
  logic [           4:0]                 head_sum;
  logic                                  beat_used;
  logic [           1:0]                 beats_after_pop;

  // The pop looks at the window after this cycle's take, so a take that
  // frees a beat refills it at once. Without that an unaligned run stalls
  // one cycle in three.
  assign pop = (count_q != '0) && ((2'(beats_after_pop) + 2'(pending_q)) < 2'd2);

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
    end else if (start_i) begin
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

  assign head_sum        = 5'(head_q) + 5'(take_i);
  assign beat_used       = head_sum[4];
  assign beats_after_pop = window_beats_q - 2'(beat_used);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_beats_q <= '0;
      head_q         <= '0;
      pending_q      <= 1'b0;
      window_q       <= '0;
    end else if (start_i) begin
      window_beats_q <= '0;
      head_q         <= addr_i[3:0];
      pending_q      <= 1'b0;
    end else begin
      pending_q <= pop;
      head_q    <= head_sum[3:0];

      if (beat_used) begin
        window_q[0] <= window_q[1];
      end
      if (pending_q) begin
        window_q[beats_after_pop[0]] <= ram_rdata;
      end
      window_beats_q <= beats_after_pop + 2'(pending_q);
    end
  end

  assign avail_o = (window_beats_q == '0) ? '0 : 6'({window_beats_q, 4'd0}) - 6'(head_q);

  // --------------------------------------------------------------------------
  // Shift and saturation
  // --------------------------------------------------------------------------

  logic [WINDOW-1:0][LLR_MEM_W-1:0] window_llrs;

  assign window_llrs = window_q;

  always_comb begin
    for (int lane = 0; lane < GROUP_LLRS; lane++) begin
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
  `GW_ASSERT_NEVER(queue_overflow, push && (count_q == CNT_W'(FIFO_DEPTH)), clk_i, rst_ni)
  `GW_ASSERT_NEVER(burst_underflow, r_done && (bursts_q == '0) && !ar_done, clk_i, rst_ni)
  `GW_ASSERT_NEVER(window_overflow, (2'(window_beats_q) + 2'(pending_q)) > 2'd2, clk_i, rst_ni)

endmodule
