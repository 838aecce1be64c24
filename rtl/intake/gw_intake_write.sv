// ============================================================================
// gw_intake_write.sv : LLR buffer write bursts and responses
// ============================================================================

`include "gw_assert.svh"

module gw_intake_write #(
    parameter int unsigned DATA_DEPTH = 32,
    parameter int unsigned MAX_BURST  = 16,
    parameter int unsigned SEGMENTS   = 4,
    parameter int unsigned BURSTS     = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // segment start
    input  logic                      start_i,
    input  logic [               3:0] tag_i,
    input  logic [gw_pkg::ADDR_W-1:0] addr_i,
    input  logic [     gw_pkg::E_W:0] len_i,
    output logic                      start_room_o,

    // packed beats
    output logic                          room_o,
    input  logic                          beat_valid_i,
    input  logic [gw_pkg::MEM_DATA_W-1:0] beat_data_i,
    input  logic [gw_pkg::MEM_STRB_W-1:0] beat_strb_i,

    output logic                     mem_aw_valid_o,
    input  logic                     mem_aw_ready_i,
    output gw_pkg::mem_cmd_t         mem_aw_o,
    output logic                     mem_w_valid_o,
    input  logic                     mem_w_ready_i,
    output gw_pkg::mem_wdata_t       mem_w_o,
    input  logic                     mem_b_valid_i,
    output logic                     mem_b_ready_o,
    input  logic               [1:0] mem_b_resp_i,

    // segment completion
    output logic       done_valid_o,
    output logic [3:0] done_tag_o,
    output logic       done_ok_o,
    output logic       mem_error_o,
    output logic [3:0] mem_error_tag_o
);

  import gw_pkg::*;

  localparam int unsigned BEATS_W = E_W - 3;
  localparam int unsigned DATA_CNT_W = $clog2(DATA_DEPTH + 3);
  localparam int unsigned SEG_PTR_W = $clog2(SEGMENTS);
  localparam int unsigned BURST_PTR_W = $clog2(BURSTS);

  // --------------------------------------------------------------------------
  // Beat queue
  // --------------------------------------------------------------------------

  logic                             data_valid;
  logic [MEM_DATA_W+MEM_STRB_W-1:0] data_head;
  logic                             data_pop;
  logic [           DATA_CNT_W-1:0] data_count;

  // two beats of margin for the beat produced in the cycle the room is read
  assign room_o = (32'(data_count) + 2) <= DATA_DEPTH;

  gw_intake_fifo #(
      .DEPTH(DATA_DEPTH),
      .WIDTH(MEM_DATA_W + MEM_STRB_W)
  ) u_data_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (beat_valid_i),
      .data_i ({beat_strb_i, beat_data_i}),
      .valid_o(data_valid),
      .data_o (data_head),
      .pop_i  (data_pop),
      .count_o(data_count)
  );

  // --------------------------------------------------------------------------
  // Segment queue
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [3:0]         tag;
    logic [ADDR_W-1:0]  addr;
    logic [BEATS_W-1:0] beats;
  } segment_t;

  segment_t [ SEGMENTS-1:0] segments_q;
  logic     [SEG_PTR_W-1:0] seg_wr_q;
  logic     [SEG_PTR_W-1:0] seg_rd_q;
  logic     [  SEG_PTR_W:0] seg_count_q;
  logic                     seg_done;

  assign start_room_o = (seg_count_q < (SEG_PTR_W + 1)'(SEGMENTS));

  // --------------------------------------------------------------------------
  // Burst issue
  // --------------------------------------------------------------------------

  logic     [ ADDR_W-1:0] addr_q;
  logic     [BEATS_W-1:0] left_q;
  logic                   loaded_q;
  logic                   aw_valid_q;
  mem_cmd_t               aw_q;
  logic                   in_burst_q;
  logic     [MEM_LEN_W:0] w_left_q;
  logic     [        8:0] to_boundary;
  logic     [BEATS_W-1:0] burst_beats;
  logic                   issue;
  logic                   last_burst;

  typedef struct packed {
    logic [3:0] tag;
    logic       last;
  } burst_t;

  burst_t [     BURSTS-1:0] bursts_q;
  logic   [BURST_PTR_W-1:0] burst_wr_q;
  logic   [BURST_PTR_W-1:0] burst_rd_q;
  logic   [  BURST_PTR_W:0] burst_count_q;
  logic                     aw_last_q;
  logic   [            3:0] load_tag_q;
  logic   [            3:0] aw_tag_q;

  assign to_boundary = 9'd256 - 9'(addr_q[11:4]);

  always_comb begin
    burst_beats = left_q;
    if (burst_beats > BEATS_W'(MAX_BURST)) burst_beats = BEATS_W'(MAX_BURST);
    if (burst_beats > BEATS_W'(to_boundary)) burst_beats = BEATS_W'(to_boundary);
  end

  // A burst is requested only once all its beats are queued, so the granted
  // write channel is never held waiting for the stream.
  assign last_burst = (burst_beats == left_q);
  assign issue      = loaded_q && !aw_valid_q && !in_burst_q &&
                      (32'(data_count) >= 32'(burst_beats)) &&
                      (burst_count_q < (BURST_PTR_W + 1)'(BURSTS));
  assign seg_done = issue && last_burst;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segments_q    <= '0;
      seg_wr_q      <= '0;
      seg_rd_q      <= '0;
      seg_count_q   <= '0;
      addr_q        <= '0;
      left_q        <= '0;
      loaded_q      <= 1'b0;
      aw_valid_q    <= 1'b0;
      aw_q          <= '0;
      in_burst_q    <= 1'b0;
      w_left_q      <= '0;
      bursts_q      <= '0;
      burst_wr_q    <= '0;
      burst_count_q <= '0;
      aw_last_q     <= 1'b0;
      load_tag_q    <= '0;
      aw_tag_q      <= '0;
    end else begin
      // segment queue
      if (start_i) begin
        segments_q[seg_wr_q] <= '{
            tag: tag_i,
            addr: addr_i,
            beats: BEATS_W'((len_i + (E_W + 1)'(15)) >> 4)
        };
        seg_wr_q <= seg_wr_q + SEG_PTR_W'(1);
      end
      seg_count_q <= seg_count_q + (SEG_PTR_W + 1)'(start_i) - (SEG_PTR_W + 1)'(seg_done);

      // next segment into the burst planner
      if (!loaded_q && (seg_count_q != '0)) begin
        loaded_q   <= 1'b1;
        addr_q     <= segments_q[seg_rd_q].addr;
        left_q     <= segments_q[seg_rd_q].beats;
        load_tag_q <= segments_q[seg_rd_q].tag;
      end

      if (issue) begin
        aw_valid_q <= 1'b1;
        aw_q.addr  <= addr_q;
        aw_q.len   <= MEM_LEN_W'(burst_beats - BEATS_W'(1));
        addr_q     <= addr_q + ADDR_W'({burst_beats, 4'd0});
        left_q     <= left_q - burst_beats;
        aw_last_q  <= last_burst;
        aw_tag_q   <= load_tag_q;
        if (last_burst) begin
          loaded_q <= 1'b0;
          seg_rd_q <= seg_rd_q + SEG_PTR_W'(1);
        end
      end

      if (aw_valid_q && mem_aw_ready_i) begin
        aw_valid_q           <= 1'b0;
        in_burst_q           <= 1'b1;
        w_left_q             <= (MEM_LEN_W + 1)'(aw_q.len) + (MEM_LEN_W + 1)'(1);
        bursts_q[burst_wr_q] <= '{tag: aw_tag_q, last: aw_last_q};
        burst_wr_q           <= burst_wr_q + BURST_PTR_W'(1);
      end

      if (data_pop) begin
        w_left_q <= w_left_q - (MEM_LEN_W + 1)'(1);
        if (w_left_q == (MEM_LEN_W + 1)'(1)) begin
          in_burst_q <= 1'b0;
        end
      end

      burst_count_q <= burst_count_q + (BURST_PTR_W + 1)'(aw_valid_q && mem_aw_ready_i) -
                       (BURST_PTR_W + 1)'(mem_b_valid_i && mem_b_ready_o);
    end
  end

  assign mem_aw_valid_o = aw_valid_q;
  assign mem_aw_o       = aw_q;

  // --------------------------------------------------------------------------
  // Write data
  // --------------------------------------------------------------------------

  assign mem_w_valid_o  = in_burst_q && data_valid;
  assign mem_w_o.data   = data_head[MEM_DATA_W-1:0];
  assign mem_w_o.strb   = data_head[MEM_DATA_W+:MEM_STRB_W];
  assign mem_w_o.last   = (w_left_q == (MEM_LEN_W + 1)'(1));
  assign data_pop       = mem_w_valid_o && mem_w_ready_i;

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  logic b_ready_q;
  logic segment_bad_q;
  logic b_done;
  logic b_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q     <= 1'b0;
      burst_rd_q    <= '0;
      segment_bad_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
      if (b_done) begin
        burst_rd_q    <= burst_rd_q + BURST_PTR_W'(1);
        segment_bad_q <= bursts_q[burst_rd_q].last ? 1'b0 : (segment_bad_q || b_bad);
      end
    end
  end

  assign mem_b_ready_o   = b_ready_q;
  assign b_done          = mem_b_valid_i && mem_b_ready_o;
  assign b_bad           = mem_b_resp_i[1];
  assign done_valid_o    = b_done && bursts_q[burst_rd_q].last;
  assign done_tag_o      = bursts_q[burst_rd_q].tag;
  assign done_ok_o       = !segment_bad_q && !b_bad;
  assign mem_error_o     = b_done && b_bad;
  assign mem_error_tag_o = bursts_q[burst_rd_q].tag;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  `GW_ASSERT_HANDSHAKE(aw_hs, mem_aw_valid_o, mem_aw_ready_i, mem_aw_o, clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(w_hs, mem_w_valid_o, mem_w_ready_i, mem_w_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(segment_overflow, start_i && !start_room_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(beat_overflow, beat_valid_i && (32'(data_count) >= DATA_DEPTH + 2), clk_i,
                   rst_ni)
  `GW_ASSERT_NEVER(response_underflow, b_done && (burst_count_q == '0), clk_i, rst_ni)

endmodule
