// ============================================================================
// gw_intake_pack.sv : stream beat packing and saturating accumulate
// ============================================================================

`include "gw_assert.svh"

module gw_intake_pack #(
    parameter int unsigned READ_DEPTH = 32,
    parameter int unsigned MAX_BURST  = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // segment start
    input logic                      start_i,
    input logic [gw_pkg::ADDR_W-1:0] addr_i,
    input logic [     gw_pkg::E_W:0] len_i,
    input logic                      accumulate_i,

    // stream beats of the segment
    output logic        room_o,
    input  logic        beat_valid_i,
    input  logic [63:0] beat_data_i,
    input  logic        beat_final_i,
    output logic        idle_o,

    // accumulate reads
    output logic               mem_ar_valid_o,
    input  logic               mem_ar_ready_i,
    output gw_pkg::mem_cmd_t   mem_ar_o,
    input  logic               mem_r_valid_i,
    output logic               mem_r_ready_o,
    input  gw_pkg::mem_rdata_t mem_r_i,
    output logic               read_error_o,

    // packed memory beats
    input  logic                          out_room_i,
    output logic                          out_valid_o,
    output logic [gw_pkg::MEM_DATA_W-1:0] out_data_o,
    output logic [gw_pkg::MEM_STRB_W-1:0] out_strb_o
);

  import gw_pkg::*;

  localparam int unsigned BEATS_W = E_W - 3;
  localparam int unsigned COUNT_W = $clog2(READ_DEPTH + 3);
  localparam int unsigned LLRS = MEM_DATA_W / LLR_MEM_W;

  // --------------------------------------------------------------------------
  // Segment state
  // --------------------------------------------------------------------------

  logic                  active_q;
  logic                  accumulate_q;
  logic [         E_W:0] len_q;
  logic [   BEATS_W-1:0] beats_left_q;
  logic [         E_W:0] byte_q;
  logic                  half_q;
  logic [          63:0] low_q;
  logic                  padding_q;

  logic                  produce;
  logic                  produce_pad;
  logic                  need_read;
  logic                  read_valid;
  logic [MEM_DATA_W-1:0] read_data;
  logic [MEM_DATA_W-1:0] fresh;
  logic [MEM_STRB_W-1:0] fresh_mask;

  assign need_read   = accumulate_q;
  assign room_o      = active_q && !padding_q && out_room_i && (!need_read || read_valid);
  assign produce     = beat_valid_i && (half_q || beat_final_i);
  assign produce_pad = active_q && padding_q && out_room_i && (!need_read || read_valid);
  assign idle_o      = !active_q;

  always_comb begin
    if (half_q) begin
      fresh      = {beat_data_i, low_q};
      fresh_mask = '1;
    end else begin
      fresh      = {64'd0, beat_data_i};
      fresh_mask = {8'h00, 8'hff};
    end
    if (produce_pad) begin
      fresh_mask = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      accumulate_q <= 1'b0;
      len_q        <= '0;
      beats_left_q <= '0;
      byte_q       <= '0;
      half_q       <= 1'b0;
      low_q        <= '0;
      padding_q    <= 1'b0;
    end else if (start_i) begin
      active_q     <= 1'b1;
      accumulate_q <= accumulate_i;
      len_q        <= len_i;
      beats_left_q <= BEATS_W'((len_i + (E_W + 1)'(15)) >> 4);
      byte_q       <= '0;
      half_q       <= 1'b0;
      padding_q    <= 1'b0;
    end else begin
      if (beat_valid_i && !produce) begin
        low_q  <= beat_data_i;
        half_q <= 1'b1;
      end

      if (produce || produce_pad) begin
        half_q       <= 1'b0;
        byte_q       <= byte_q + (E_W + 1)'(LLRS);
        beats_left_q <= beats_left_q - BEATS_W'(1);
        if (beats_left_q == BEATS_W'(1)) begin
          active_q <= 1'b0;
        end else if (beat_valid_i && beat_final_i) begin
          padding_q <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Saturating accumulate
  // --------------------------------------------------------------------------

  always_comb begin
    out_data_o = '0;
    out_strb_o = '0;
    for (int lane = 0; lane < LLRS; lane++) begin
      logic signed [  LLR_MEM_W:0] sum;
      logic        [LLR_MEM_W-1:0] value;
      sum   = '0;
      value = fresh[lane*LLR_MEM_W+:LLR_MEM_W];
      if (accumulate_q) begin
        sum = (LLR_MEM_W + 1)'(signed'(value)) + (LLR_MEM_W + 1)'(signed'(read_data[lane*LLR_MEM_W+:LLR_MEM_W]));
        if (sum > (LLR_MEM_W + 1)'(signed'(LLR_MAX))) begin
          value = LLR_MEM_W'(LLR_MAX);
        end else if (sum < -(LLR_MEM_W + 1)'(signed'(LLR_MAX)) - (LLR_MEM_W + 1)'(1)) begin
          value = {1'b1, {(LLR_MEM_W - 1) {1'b0}}};
        end else begin
          value = sum[LLR_MEM_W-1:0];
        end
      end
      out_data_o[lane*LLR_MEM_W+:LLR_MEM_W] = value;
      out_strb_o[lane] = fresh_mask[lane] && ((byte_q + (E_W + 1)'(lane)) < len_q);
    end
  end

  assign out_valid_o = produce || produce_pad;

  // --------------------------------------------------------------------------
  // Read bursts
  // --------------------------------------------------------------------------

  logic     [ ADDR_W-1:0] read_addr_q;
  logic     [BEATS_W-1:0] read_left_q;
  logic                   ar_valid_q;
  mem_cmd_t               ar_q;
  logic     [COUNT_W-1:0] reserved_q;
  logic     [        8:0] to_boundary;
  logic     [BEATS_W-1:0] burst_beats;
  logic                   issue;
  logic                   read_pop;
  logic                   ready_q;
  logic     [COUNT_W-1:0] read_count;

  assign to_boundary = 9'd256 - 9'(read_addr_q[11:4]);
  assign read_pop    = need_read && (produce || produce_pad);

  always_comb begin
    burst_beats = read_left_q;
    if (burst_beats > BEATS_W'(MAX_BURST)) burst_beats = BEATS_W'(MAX_BURST);
    if (burst_beats > BEATS_W'(to_boundary)) burst_beats = BEATS_W'(to_boundary);
  end

  assign issue = !ar_valid_q && (read_left_q != '0) &&
                 ((32'(reserved_q) + 32'(burst_beats)) <= READ_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      read_addr_q <= '0;
      read_left_q <= '0;
      ar_valid_q  <= 1'b0;
      ar_q        <= '0;
      reserved_q  <= '0;
    end else begin
      ready_q <= 1'b1;
      if (start_i) begin
        read_addr_q <= addr_i;
        read_left_q <= accumulate_i ? BEATS_W'((len_i + (E_W + 1)'(15)) >> 4) : '0;
      end else if (issue) begin
        ar_valid_q  <= 1'b1;
        ar_q.addr   <= read_addr_q;
        ar_q.len    <= MEM_LEN_W'(burst_beats - BEATS_W'(1));
        read_addr_q <= read_addr_q + ADDR_W'({burst_beats, 4'd0});
        read_left_q <= read_left_q - burst_beats;
      end
      if (ar_valid_q && mem_ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
      reserved_q <= reserved_q + (issue && !start_i ? COUNT_W'(burst_beats) : '0) - COUNT_W'(read_pop);
    end
  end

  assign mem_ar_valid_o = ar_valid_q;
  assign mem_ar_o       = ar_q;
  assign mem_r_ready_o  = ready_q;
  assign read_error_o   = mem_r_valid_i && mem_r_ready_o && mem_r_i.resp[1];

  gw_intake_fifo #(
      .DEPTH(READ_DEPTH),
      .WIDTH(MEM_DATA_W)
  ) u_read_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (mem_r_valid_i && mem_r_ready_o),
      .data_i (mem_r_i.data),
      .valid_o(read_valid),
      .data_o (read_data),
      .pop_i  (read_pop),
      .count_o(read_count)
  );

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  `GW_ASSERT_HANDSHAKE(ar_hs, mem_ar_valid_o, mem_ar_ready_i, mem_ar_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(beat_without_room, beat_valid_i && !room_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(start_while_active, start_i && active_q, clk_i, rst_ni)
  `GW_ASSERT_NEVER(read_underflow, read_pop && !read_valid, clk_i, rst_ni)

endmodule
