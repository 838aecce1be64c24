// ============================================================================
// gw_result_writer.sv : record, payload and completion writes
// ============================================================================

`include "gw_assert.svh"

module gw_result_writer
  import gw_pkg::*;
  import gw_result_pkg::*;
#(
    parameter int unsigned  NUM_CORES = gw_cfg_pkg::NUM_CORES,
    parameter int unsigned  PAY_BEATS = 4,
    localparam int unsigned PAY_AW    = $clog2(JOB_SLOTS * PAY_BEATS)
) (
    input logic clk_i,
    input logic rst_ni,

    // tasks
    input  logic      task_valid_i,
    output logic      task_ready_o,
    input  res_task_t task_i,
    output logic      task_done_o,

    // payload buffers
    output logic [NUM_CORES-1:0]                 pay_re_o,
    output logic [   PAY_AW-1:0]                 pay_raddr_o,
    input  logic [NUM_CORES-1:0][MEM_DATA_W-1:0] pay_rdata_i,

    // completion ring
    input  logic [    ADDR_W-1:0] cpl_addr_i,
    input  logic [RING_IDX_W-1:0] cpl_size_i,
    input  logic [RING_IDX_W-1:0] cpl_cons_i,
    output logic [RING_IDX_W-1:0] cpl_prod_o,

    // memory
    output logic             mem_aw_valid_o,
    input  logic             mem_aw_ready_i,
    output mem_cmd_t         mem_aw_o,
    output logic             mem_w_valid_o,
    input  logic             mem_w_ready_i,
    output mem_wdata_t       mem_w_o,
    input  logic             mem_b_valid_i,
    output logic             mem_b_ready_o,
    input  logic       [1:0] mem_b_resp_i,

    // outcome
    output logic                     cpl_written_o,
    output res_events_t              events_o,
    output logic                     err_o,
    output logic        [ADDR_W-1:0] err_addr_o,
    output logic                     idle_o
);

  localparam int unsigned BEAT_BITS = MEM_DATA_W;
  localparam int unsigned BEATS_W = 5;
  localparam int unsigned FILL_W = $clog2(BEAT_BITS);
  localparam int unsigned NBITS_W = FILL_W + 1;
  localparam int unsigned PBEAT_W = $clog2(PAY_BEATS);
  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned LIVE_W = $clog2(RES_LIVE + 1);
  localparam int unsigned PAGE_W = 12;

  typedef enum logic [2:0] {
    PH_REC0  = 3'd0,
    PH_REC1  = 3'd1,
    PH_PAY   = 3'd2,
    PH_FLUSH = 3'd3,
    PH_CPL   = 3'd4
  } phase_e;

  typedef enum logic [1:0] {
    ITEM_BEAT  = 2'd0,
    ITEM_CHUNK = 2'd1,
    ITEM_FLUSH = 2'd2
  } item_e;

  typedef struct packed {
    logic [ADDR_W-1:0]  addr;
    logic [BEATS_W-1:0] total;
    logic [BEATS_W-1:0] split;
  } aw_entry_t;

  typedef struct packed {
    logic              is_cpl;
    logic              two_bursts;
    cpl_t              cpl;
    logic [ADDR_W-1:0] addr;
  } track_t;

  // beats left before the 4 KB page ends, 1 to 256
  function automatic logic [8:0] page_room(input logic [ADDR_W-1:0] addr);
    return 9'd256 - 9'(addr[PAGE_W-1:4]);
  endfunction

  // --------------------------------------------------------------------------
  // Completion ring pointers and live results
  // --------------------------------------------------------------------------

  logic [RING_IDX_W-1:0] cpl_mask;
  logic [RING_IDX_W-1:0] cpl_issue_q;
  logic [RING_IDX_W-1:0] cpl_prod_q;
  logic                  ring_room;
  logic [    LIVE_W-1:0] live_q;

  assign cpl_mask  = cpl_size_i - RING_IDX_W'(1);
  assign ring_room = ((cpl_issue_q + RING_IDX_W'(1)) & cpl_mask) != cpl_cons_i;

  // --------------------------------------------------------------------------
  // Task start
  // --------------------------------------------------------------------------

  logic                    s1_busy_q;
  phase_e                  phase_q;
  res_task_t               task_q;
  cpl_t                    cpl_beat_q;
  logic                    pend_empty;
  cpl_t                    pend_head;
  logic                    aw_full;
  logic                    cpl_start;
  logic                    res_start;
  aw_entry_t               aw_push;
  logic                    aw_push_valid;
  track_t                  track_push;
  logic      [BEATS_W-1:0] res_total;
  logic      [ ADDR_W-1:0] cpl_entry_addr;

  assign cpl_entry_addr = {cpl_addr_i[ADDR_W-1:4], 4'd0} + (ADDR_W'(cpl_issue_q) << 4);
  assign cpl_start = !s1_busy_q && !pend_empty && ring_room && !aw_full;
  assign res_start      = !s1_busy_q && !cpl_start && task_valid_i && !aw_full
                       && (32'(live_q) < RES_LIVE);
  assign task_ready_o = res_start;

  assign res_total = BEATS_W'(2) + (task_i.has_payload ?
                                    BEATS_W'((A_W'(task_i.a_len) + A_W'(BEAT_BITS - 1)) >> FILL_W) :
                                    BEATS_W'(0));

  always_comb begin
    aw_push_valid = cpl_start || res_start;
    track_push    = '0;
    aw_push       = '0;
    if (cpl_start) begin
      aw_push.addr      = cpl_entry_addr;
      aw_push.total     = BEATS_W'(1);
      aw_push.split     = BEATS_W'(1);
      track_push.is_cpl = 1'b1;
      track_push.cpl    = pend_head;
      track_push.addr   = cpl_entry_addr;
    end else begin
      aw_push.addr = task_i.cpl.result_addr;
      aw_push.total = res_total;
      aw_push.split = (9'(res_total) > page_room(task_i.cpl.result_addr)) ?
          BEATS_W'(page_room(task_i.cpl.result_addr)) : res_total;
      track_push.two_bursts = 9'(res_total) > page_room(task_i.cpl.result_addr);
      track_push.cpl = task_i.cpl;
      track_push.addr = task_i.cpl.result_addr;
    end
  end

  // --------------------------------------------------------------------------
  // Beat sequencer
  // --------------------------------------------------------------------------

  logic                          w_room;
  logic                          issue;
  logic                          seg_q;
  logic  [          PBEAT_W-1:0] beat_q;
  logic  [              A_W-1:0] left_q;
  logic                          last_chunk;
  logic                          task_end;
  logic                          s2_valid_q;
  item_e                         s2_kind_q;
  logic  [        BEAT_BITS-1:0] s2_data_q;
  logic  [           CORE_W-1:0] s2_core_q;
  logic  [          NBITS_W-1:0] s2_bits_q;
  logic                          s2_drop_q;
  logic                          s2_first_q;
  logic  [          BEATS_W-1:0] s2_total_q;
  logic  [          BEATS_W-1:0] s2_split_q;
  logic  [          BEATS_W-1:0] track_total_q;
  logic  [          BEATS_W-1:0] track_split_q;
  logic  [$clog2(W_DEPTH+1)-1:0] w_count;
  logic                          chunk_drop;
  logic  [          NBITS_W-1:0] chunk_bits;
  logic  [           CORE_W-1:0] chunk_core;
  logic                          chunk_slot;

  assign w_room = (32'(w_count) + 32'(s2_valid_q)) < W_DEPTH;
  assign issue = s1_busy_q && w_room;
  assign chunk_drop = task_q.filler && !seg_q && (beat_q == '0);
  assign chunk_bits = ((left_q > A_W'(BEAT_BITS)) ? NBITS_W'(BEAT_BITS) : NBITS_W'(left_q))
                    - NBITS_W'(chunk_drop);
  assign chunk_core = seg_q ? task_q.src2_core : task_q.src1_core;
  assign chunk_slot = seg_q ? task_q.src2_slot : task_q.src1_slot;
  assign last_chunk = (left_q <= A_W'(BEAT_BITS)) && (!task_q.segmented || seg_q);
  assign task_end   = issue && ((phase_q == PH_FLUSH) || (phase_q == PH_CPL)
                             || ((phase_q == PH_REC1) && !task_q.has_payload));

  always_comb begin
    pay_raddr_o = PAY_AW'({chunk_slot, beat_q});
    for (int core = 0; core < NUM_CORES; core++) begin
      pay_re_o[core] = issue && (phase_q == PH_PAY) && (chunk_core == CORE_W'(core));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_busy_q <= 1'b0;
      phase_q   <= PH_REC0;
      seg_q     <= 1'b0;
      beat_q    <= '0;
      left_q    <= '0;
    end else if (cpl_start) begin
      s1_busy_q <= 1'b1;
      phase_q   <= PH_CPL;
    end else if (res_start) begin
      s1_busy_q <= 1'b1;
      phase_q   <= PH_REC0;
      seg_q     <= 1'b0;
      beat_q    <= '0;
      left_q    <= task_i.a_seg;
    end else if (issue) begin
      unique case (phase_q)
        PH_REC0: phase_q <= PH_REC1;
        PH_REC1: begin
          if (task_q.has_payload) begin
            phase_q <= PH_PAY;
          end else begin
            s1_busy_q <= 1'b0;
          end
        end
        PH_PAY: begin
          if (left_q > A_W'(BEAT_BITS)) begin
            left_q <= left_q - A_W'(BEAT_BITS);
            beat_q <= beat_q + PBEAT_W'(1);
          end else if (last_chunk) begin
            phase_q <= PH_FLUSH;
          end else begin
            seg_q  <= 1'b1;
            beat_q <= '0;
            left_q <= task_q.a_seg;
          end
        end
        default: s1_busy_q <= 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_start) begin
      task_q        <= task_i;
      track_total_q <= aw_push.total;
      track_split_q <= aw_push.split;
    end
    if (cpl_start) begin
      cpl_beat_q <= pend_head;
    end
  end

  assign task_done_o = task_end && (phase_q != PH_CPL);

  // --------------------------------------------------------------------------
  // Item register
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s2_first_q <= (phase_q == PH_REC0) || (phase_q == PH_CPL);
      s2_core_q  <= chunk_core;
      s2_bits_q  <= chunk_bits;
      s2_drop_q  <= chunk_drop;
      s2_total_q <= (phase_q == PH_CPL) ? BEATS_W'(1) : track_total_q;
      s2_split_q <= (phase_q == PH_CPL) ? BEATS_W'(1) : track_split_q;
      unique case (phase_q)
        PH_REC0: begin
          s2_kind_q <= ITEM_BEAT;
          s2_data_q <= task_q.record[BEAT_BITS-1:0];
        end
        PH_REC1: begin
          s2_kind_q <= ITEM_BEAT;
          s2_data_q <= task_q.record[2*BEAT_BITS-1:BEAT_BITS];
        end
        PH_PAY: begin
          s2_kind_q <= ITEM_CHUNK;
          s2_data_q <= '0;
        end
        PH_FLUSH: begin
          s2_kind_q <= ITEM_FLUSH;
          s2_data_q <= '0;
        end
        default: begin
          s2_kind_q <= ITEM_BEAT;
          s2_data_q <= BEAT_BITS'(cpl_beat_q);
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Payload packer
  // --------------------------------------------------------------------------

  logic [  BEAT_BITS-1:0] acc_q;
  logic [     FILL_W-1:0] fill_q;
  logic [  BEAT_BITS-1:0] chunk_data;
  logic [  BEAT_BITS-1:0] chunk;
  logic [2*BEAT_BITS-1:0] joined;
  logic [      NBITS_W:0] fill_sum;
  logic                   out_valid;
  logic [  BEAT_BITS-1:0] out_data;
  logic [    BEATS_W-1:0] out_index_q;
  logic [    BEATS_W-1:0] out_total_q;
  logic [    BEATS_W-1:0] out_split_q;
  logic [    BEATS_W-1:0] out_index;
  logic [    BEATS_W-1:0] out_total;
  logic [    BEATS_W-1:0] out_split;
  logic                   out_last;

  // payload buffer of the chunk's core
  always_comb begin
    chunk_data = pay_rdata_i[0];
    for (int core = 1; core < NUM_CORES; core++) begin
      if (s2_core_q == CORE_W'(core)) begin
        chunk_data = pay_rdata_i[core];
      end
    end
  end

  // The filler bit of segment 1 is its bit 0, so the first chunk is shifted
  // down by one before it joins the stream. The core clears payload bits past
  // A, so the chunk needs no mask.
  assign chunk    = chunk_data >> s2_drop_q;
  assign joined   = {{BEAT_BITS{1'b0}}, acc_q} | ({{BEAT_BITS{1'b0}}, chunk} << fill_q);
  assign fill_sum = (NBITS_W + 1)'(fill_q) + (NBITS_W + 1)'(s2_bits_q);

  always_comb begin
    out_valid = 1'b0;
    out_data  = '0;
    if (s2_valid_q) begin
      unique case (s2_kind_q)
        ITEM_BEAT: begin
          out_valid = 1'b1;
          out_data  = s2_data_q;
        end
        ITEM_CHUNK: begin
          out_valid = fill_sum >= (NBITS_W + 1)'(BEAT_BITS);
          out_data  = joined[BEAT_BITS-1:0];
        end
        default: begin
          out_valid = (fill_q != '0);
          out_data  = acc_q;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q  <= '0;
      fill_q <= '0;
    end else if (s2_valid_q && (s2_kind_q == ITEM_CHUNK)) begin
      if (fill_sum >= (NBITS_W + 1)'(BEAT_BITS)) begin
        acc_q  <= joined[2*BEAT_BITS-1:BEAT_BITS];
        fill_q <= FILL_W'(fill_sum - (NBITS_W + 1)'(BEAT_BITS));
      end else begin
        acc_q  <= joined[BEAT_BITS-1:0];
        fill_q <= FILL_W'(fill_sum);
      end
    end else if (s2_valid_q && (s2_kind_q == ITEM_FLUSH)) begin
      acc_q  <= '0;
      fill_q <= '0;
    end
  end

  // burst ends for WLAST
  assign out_index = s2_first_q ? '0 : out_index_q;
  assign out_total = s2_first_q ? s2_total_q : out_total_q;
  assign out_split = s2_first_q ? s2_split_q : out_split_q;
  assign out_last  = (out_index == out_split - BEATS_W'(1)) || (out_index == out_total - BEATS_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_index_q <= '0;
      out_total_q <= '0;
      out_split_q <= '0;
    end else if (s2_valid_q) begin
      out_total_q <= out_total;
      out_split_q <= out_split;
      out_index_q <= out_valid ? out_index + BEATS_W'(1) : out_index;
    end
  end

  // --------------------------------------------------------------------------
  // Write data and address
  // --------------------------------------------------------------------------

  logic               w_empty;
  logic [BEAT_BITS:0] w_head;

  gw_host_fifo #(
      .WIDTH(BEAT_BITS + 1),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (out_valid),
      .data_i ({out_data, out_last}),
      .pop_i  (mem_w_valid_o && mem_w_ready_i),
      .data_o (w_head),
      .empty_o(w_empty),
      .full_o (),
      .count_o(w_count)
  );

  assign mem_w_valid_o = !w_empty;
  assign mem_w_o.data  = w_head[BEAT_BITS:1];
  assign mem_w_o.strb  = '1;
  assign mem_w_o.last  = w_head[0];

  aw_entry_t aw_head;
  logic      aw_empty;
  logic      aw_second_q;
  logic      aw_pop;

  gw_host_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_push_valid),
      .data_i (aw_push),
      .pop_i  (aw_pop),
      .data_o (aw_head),
      .empty_o(aw_empty),
      .full_o (aw_full),
      .count_o()
  );

  assign mem_aw_valid_o = !aw_empty;
  assign mem_aw_o.addr  = aw_second_q ? {aw_head.addr[ADDR_W-1:PAGE_W] + (ADDR_W - PAGE_W)'(1), {PAGE_W{1'b0}}}
                                      : aw_head.addr;
  assign mem_aw_o.len   = aw_second_q ? MEM_LEN_W'(BEATS_W'(aw_head.total - aw_head.split - BEATS_W'(1)))
                                      : MEM_LEN_W'(BEATS_W'(aw_head.split - BEATS_W'(1)));
  assign aw_pop         = mem_aw_valid_o && mem_aw_ready_i && (aw_second_q || (aw_head.total == aw_head.split));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_second_q <= 1'b0;
    end else if (mem_aw_valid_o && mem_aw_ready_i) begin
      aw_second_q <= !aw_pop;
    end
  end

  // --------------------------------------------------------------------------
  // Responses and completions
  // --------------------------------------------------------------------------

  track_t track_head;
  logic   track_empty;
  logic   b_seen_q;
  logic   b_err_q;
  logic   b_final;
  logic   b_error;
  logic   resolve_ok;
  logic   resolve_err;
  logic   resolve_cpl;
  logic   pend_full;

  gw_host_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(RES_LIVE)
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_push_valid),
      .data_i (track_push),
      .pop_i  (b_final),
      .data_o (track_head),
      .empty_o(track_empty),
      .full_o (),
      .count_o()
  );

  assign mem_b_ready_o = 1'b1;
  assign b_final       = mem_b_valid_i && (!track_head.two_bursts || b_seen_q);
  assign b_error       = b_err_q || mem_b_resp_i[1];
  assign resolve_ok    = b_final && !track_head.is_cpl && !b_error;
  assign resolve_err   = b_final && b_error;
  assign resolve_cpl   = b_final && track_head.is_cpl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_seen_q <= 1'b0;
      b_err_q  <= 1'b0;
    end else if (mem_b_valid_i) begin
      b_seen_q <= !b_final;
      b_err_q  <= b_final ? 1'b0 : b_error;
    end
  end

  gw_host_fifo #(
      .WIDTH($bits(cpl_t)),
      .DEPTH(RES_LIVE)
  ) u_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (resolve_ok),
      .data_i (track_head.cpl),
      .pop_i  (cpl_start),
      .data_o (pend_head),
      .empty_o(pend_empty),
      .full_o (pend_full),
      .count_o()
  );

  // A failed completion write still uses up its entry, so the entries
  // already issued behind it keep their places.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_issue_q   <= '0;
      cpl_prod_q    <= '0;
      live_q        <= '0;
      cpl_written_o <= 1'b0;
      events_o      <= '0;
      err_o         <= 1'b0;
      err_addr_o    <= '0;
    end else begin
      if (cpl_start) begin
        cpl_issue_q <= (cpl_issue_q + RING_IDX_W'(1)) & cpl_mask;
      end
      if (resolve_cpl) begin
        cpl_prod_q <= (cpl_prod_q + RING_IDX_W'(1)) & cpl_mask;
      end
      live_q <= live_q + LIVE_W'(res_start) - LIVE_W'(resolve_cpl || (resolve_err && !track_head.is_cpl));

      cpl_written_o <= resolve_cpl;
      events_o.done     <= resolve_cpl && ((track_head.cpl.status == ST_OK) ||
                                           (track_head.cpl.status == ST_CRC_FAIL));
      events_o.crc_fail <= resolve_cpl && (track_head.cpl.status == ST_CRC_FAIL);
      events_o.reject   <= resolve_cpl && (track_head.cpl.status != ST_OK) &&
                                          (track_head.cpl.status != ST_CRC_FAIL);
      events_o.deadline <= resolve_cpl && (track_head.cpl.status == ST_DEADLINE);
      events_o.miss <= 1'b0;
      err_o <= resolve_err;
      if (resolve_err) begin
        err_addr_o <= track_head.addr;
      end
    end
  end

  assign cpl_prod_o = cpl_prod_q;
  assign idle_o     = (live_q == '0) && !s1_busy_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_NEVER(a_b_unexpected, mem_b_valid_i && track_empty, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_pending_overflow, resolve_ok && pend_full, clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(a_aw_out, mem_aw_valid_o, mem_aw_ready_i, mem_aw_o, clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(a_w_out, mem_w_valid_o, mem_w_ready_i, mem_w_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_chunk_clear,
                   s2_valid_q && (s2_kind_q == ITEM_CHUNK) && ((chunk >> s2_bits_q) != '0), clk_i,
                   rst_ni)
  `GW_ASSERT(a_task_core1,
             (task_valid_i && task_i.has_payload) |-> (32'(task_i.src1_core) < NUM_CORES), clk_i,
             rst_ni)
  `GW_ASSERT(a_task_core2,
             (task_valid_i && task_i.segmented) |-> (32'(task_i.src2_core) < NUM_CORES), clk_i,
             rst_ni)
  `GW_ASSERT(a_task_hold, (task_valid_i && !task_ready_o) |=> task_valid_i, clk_i, rst_ni)
  `GW_ASSERT(a_pay_beats, (issue && (phase_q == PH_PAY)) |-> (32'(beat_q) < PAY_BEATS), clk_i,
             rst_ni)

endmodule
