// ============================================================================
// gw_intake.sv : LLR stream intake and soft combiner
// ============================================================================

`include "gw_assert.svh"

module gw_intake (
    input logic clk_i,
    input logic rst_ni,

    // LLR stream
    input logic [63:0] s_axis_tdata_i,
    input logic [3:0] s_axis_tuser_i,
    input logic s_axis_tlast_i,
    input logic s_axis_tvalid_i,
    output logic s_axis_tready_o,

    // tag table
    input logic tag_cfg_we_i,
    input logic [3:0] tag_cfg_idx_i,
    input gw_pkg::tag_cfg_t tag_cfg_i,
    input logic tag_arm_wait_i,
    input logic [3:0] tag_arm_wait_idx_i,
    output gw_pkg::tag_state_t [gw_pkg::NUM_TAGS-1:0] tag_state_o,
    input logic [gw_pkg::NUM_TAGS-1:0][4:0] tag_readers_i,

    // memory
    output logic mem_ar_valid_o,
    input logic mem_ar_ready_i,
    output gw_pkg::mem_cmd_t mem_ar_o,
    input logic mem_r_valid_i,
    output logic mem_r_ready_o,
    input gw_pkg::mem_rdata_t mem_r_i,
    output logic mem_aw_valid_o,
    input logic mem_aw_ready_i,
    output gw_pkg::mem_cmd_t mem_aw_o,
    output logic mem_w_valid_o,
    input logic mem_w_ready_i,
    output gw_pkg::mem_wdata_t mem_w_o,
    input logic mem_b_valid_i,
    output logic mem_b_ready_o,
    input logic [1:0] mem_b_resp_i,
    output logic [gw_pkg::NUM_ERR-1:0] err_o,
    output logic [3:0] err_tag_o
);

  import gw_pkg::*;

  localparam int unsigned BEAT_LLRS = 8;
  localparam int unsigned COUNT_W = E_W - 2;

  // --------------------------------------------------------------------------
  // Tag table
  // --------------------------------------------------------------------------

  localparam int unsigned SETTLE = 3;

  tag_cfg_t [NUM_TAGS-1:0]                cfg_q;
  logic     [NUM_TAGS-1:0][TAG_GEN_W-1:0] gen_q;
  logic     [NUM_TAGS-1:0]                armed_q;
  logic     [NUM_TAGS-1:0]                writing_q;
  logic     [NUM_TAGS-1:0]                error_q;
  logic     [NUM_TAGS-1:0]                bad_q;
  logic     [NUM_TAGS-1:0]                readers_q;
  logic     [NUM_TAGS-1:0][          1:0] settle_q;

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_state
    assign tag_state_o[tag] = '{
            gen: gen_q[tag],
            armed: armed_q[tag],
            writing: writing_q[tag],
            error: error_q[tag]
        };
  end

  // The reader counts come from the scheduler's flops and go straight into
  // flops here, so neither side has logic on the crossing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readers_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) readers_q[t] <= (tag_readers_i[t] != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Stream front
  // --------------------------------------------------------------------------

  localparam int unsigned BEAT_SLOTS = 2;

  logic               ready_q;
  logic               active_q;
  logic               dropping_q;
  logic               start_q;
  logic [        3:0] seg_tag_q;
  logic [COUNT_W-1:0] seg_beats_q;
  logic [COUNT_W-1:0] seg_expect_q;
  logic [        3:0] pack_tag_q;
  logic               unarmed_q;

  logic [        3:0] tag;
  logic               arm_here;
  logic               tag_free;
  logic               open;
  logic               drop_first;
  logic               pack_room;
  logic               pack_idle;
  logic               write_start_room;
  logic               take;
  logic               take_data;
  logic               beat_final;
  logic               early;
  logic               late;
  logic [COUNT_W-1:0] open_expect;
  logic               first_beat;
  logic               ready_d;

  assign tag = s_axis_tuser_i;
  assign arm_here = (tag_cfg_we_i && (tag_cfg_idx_i == tag)) ||
                    (tag_arm_wait_i && (tag_arm_wait_idx_i == tag));
  assign open_expect = COUNT_W'((cfg_q[tag].len + (E_W + 1)'(BEAT_LLRS - 1)) >> 3);

  // A first beat is decided from registered tag state in the cycle it is
  // offered, and TREADY, a flop, rises in the next cycle. A buffer in front
  // of this check would take the beat before its tag had been seen.
  assign tag_free = armed_q[tag] && !writing_q[tag] && !readers_q[tag] && (settle_q[tag] == '0) &&
      !arm_here;
  assign open = !active_q && s_axis_tvalid_i && tag_free && pack_idle && write_start_room;
  assign drop_first = !active_q && s_axis_tvalid_i && !armed_q[tag] && !arm_here;

  assign s_axis_tready_o = ready_q;

  assign first_beat = active_q && !dropping_q && (seg_beats_q == '0);
  assign take = s_axis_tvalid_i && ready_q;
  assign take_data = take && active_q && !dropping_q;
  assign early = take_data && s_axis_tlast_i && (seg_beats_q + COUNT_W'(1) != seg_expect_q);
  assign late = take_data && !s_axis_tlast_i && (seg_beats_q + COUNT_W'(1) == seg_expect_q);
  assign beat_final = s_axis_tlast_i || (seg_beats_q + COUNT_W'(1) == seg_expect_q);

  // beat buffer behind the tag check
  logic [BEAT_SLOTS-1:0][63:0] beat_data_q;
  logic [BEAT_SLOTS-1:0]       beat_final_q;
  logic                        beat_head_q;
  logic [           1:0]       beat_count_q;
  logic [           1:0]       beat_count_d;
  logic                        beat_push;
  logic                        beat_pop;
  logic                        beat_tail;

  assign beat_push    = take_data;
  assign beat_pop     = (beat_count_q != '0) && pack_room;
  assign beat_tail    = beat_head_q ^ (beat_count_q != '0);
  assign beat_count_d = beat_count_q + 2'(beat_push) - 2'(beat_pop);

  // TLAST closes the stream until the next segment is decided
  always_comb begin
    ready_d = 1'b0;
    if (open || drop_first) begin
      ready_d = 1'b1;
    end else if (active_q && !(take && s_axis_tlast_i)) begin
      ready_d = dropping_q || late || (beat_count_d < 2'(BEAT_SLOTS));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_head_q  <= 1'b0;
      beat_count_q <= '0;
    end else begin
      beat_count_q <= beat_count_d;
      if (beat_pop) begin
        beat_head_q <= !beat_head_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_push) begin
      beat_data_q[beat_tail]  <= s_axis_tdata_i;
      beat_final_q[beat_tail] <= beat_final;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      active_q     <= 1'b0;
      dropping_q   <= 1'b0;
      start_q      <= 1'b0;
      seg_tag_q    <= '0;
      seg_beats_q  <= '0;
      seg_expect_q <= '0;
      pack_tag_q   <= '0;
      unarmed_q    <= 1'b0;
    end else begin
      ready_q <= ready_d;
      start_q <= open;

      if (open) begin
        active_q     <= 1'b1;
        dropping_q   <= 1'b0;
        seg_tag_q    <= tag;
        seg_beats_q  <= '0;
        seg_expect_q <= open_expect;
        pack_tag_q   <= tag;
      end else if (drop_first) begin
        active_q   <= 1'b1;
        dropping_q <= 1'b1;
        unarmed_q  <= 1'b1;
        seg_tag_q  <= tag;
      end

      if (take) begin
        unarmed_q <= 1'b0;
      end

      if (take && active_q) begin
        seg_beats_q <= seg_beats_q + COUNT_W'(!dropping_q);
        if (late) begin
          dropping_q <= 1'b1;
        end
        if (s_axis_tlast_i) begin
          active_q   <= 1'b0;
          dropping_q <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Packing and writes
  // --------------------------------------------------------------------------

  logic                  packed_valid;
  logic [MEM_DATA_W-1:0] packed_data;
  logic [MEM_STRB_W-1:0] packed_strb;
  logic                  write_room;
  logic                  read_error;
  logic                  done_valid;
  logic [           3:0] done_tag;
  logic                  done_ok;
  logic                  mem_error;
  logic [           3:0] mem_error_tag;

  gw_intake_pack u_pack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_q),
      .addr_i        (cfg_q[seg_tag_q].addr),
      .len_i         (cfg_q[seg_tag_q].len),
      .accumulate_i  (cfg_q[seg_tag_q].accumulate),
      .room_o        (pack_room),
      .beat_valid_i  (beat_pop),
      .beat_data_i   (beat_data_q[beat_head_q]),
      .beat_final_i  (beat_final_q[beat_head_q]),
      .idle_o        (pack_idle),
      .mem_ar_valid_o(mem_ar_valid_o),
      .mem_ar_ready_i(mem_ar_ready_i),
      .mem_ar_o      (mem_ar_o),
      .mem_r_valid_i (mem_r_valid_i),
      .mem_r_ready_o (mem_r_ready_o),
      .mem_r_i       (mem_r_i),
      .read_error_o  (read_error),
      .out_room_i    (write_room),
      .out_valid_o   (packed_valid),
      .out_data_o    (packed_data),
      .out_strb_o    (packed_strb)
  );

  gw_intake_write u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_q),
      .tag_i          (seg_tag_q),
      .addr_i         (cfg_q[seg_tag_q].addr),
      .len_i          (cfg_q[seg_tag_q].len),
      .start_room_o   (write_start_room),
      .room_o         (write_room),
      .beat_valid_i   (packed_valid),
      .beat_data_i    (packed_data),
      .beat_strb_i    (packed_strb),
      .mem_aw_valid_o (mem_aw_valid_o),
      .mem_aw_ready_i (mem_aw_ready_i),
      .mem_aw_o       (mem_aw_o),
      .mem_w_valid_o  (mem_w_valid_o),
      .mem_w_ready_i  (mem_w_ready_i),
      .mem_w_o        (mem_w_o),
      .mem_b_valid_i  (mem_b_valid_i),
      .mem_b_ready_o  (mem_b_ready_o),
      .mem_b_resp_i   (mem_b_resp_i),
      .done_valid_o   (done_valid),
      .done_tag_o     (done_tag),
      .done_ok_o      (done_ok),
      .mem_error_o    (mem_error),
      .mem_error_tag_o(mem_error_tag)
  );

  // --------------------------------------------------------------------------
  // Tag state updates
  // --------------------------------------------------------------------------

  logic       in_progress;
  logic       bad_length;
  logic       arm_refused;
  logic       length_error;
  logic [3:0] length_tag;

  assign in_progress  = writing_q[tag_cfg_idx_i] || (active_q && (seg_tag_q == tag_cfg_idx_i));
  assign bad_length   = (tag_cfg_i.len == '0) || (tag_cfg_i.len > (E_W + 1)'(EMAX));
  assign arm_refused  = tag_cfg_we_i && (in_progress || readers_q[tag_cfg_idx_i] || bad_length);
  assign length_error = (take && unarmed_q) || early || late;
  assign length_tag   = seg_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q     <= '0;
      gen_q     <= '0;
      armed_q   <= '0;
      writing_q <= '0;
      error_q   <= '0;
      bad_q     <= '0;
      settle_q  <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (settle_q[t] != '0) settle_q[t] <= settle_q[t] - 2'd1;
      end

      if (tag_cfg_we_i && !arm_refused) begin
        cfg_q[tag_cfg_idx_i]   <= tag_cfg_i;
        armed_q[tag_cfg_idx_i] <= 1'b1;
        error_q[tag_cfg_idx_i] <= 1'b0;
      end

      if (open) begin
        bad_q[tag] <= 1'b0;
      end
      if (take_data && first_beat) begin
        writing_q[seg_tag_q] <= 1'b1;
      end

      if (length_error) begin
        error_q[length_tag] <= 1'b1;
        bad_q[length_tag]   <= 1'b1;
      end
      if (read_error) begin
        error_q[pack_tag_q] <= 1'b1;
        bad_q[pack_tag_q]   <= 1'b1;
      end
      if (mem_error) begin
        error_q[mem_error_tag] <= 1'b1;
      end

      // A segment with any error keeps its generation. The tag then stays
      // closed until the scheduler's reader count, two flops away, has
      // caught up with the new state.
      if (done_valid) begin
        writing_q[done_tag] <= 1'b0;
        settle_q[done_tag]  <= 2'(SETTLE);
        if (done_ok && !bad_q[done_tag]) begin
          gen_q[done_tag] <= gen_q[done_tag] + TAG_GEN_W'(1);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Error pulses
  // --------------------------------------------------------------------------

  logic [NUM_ERR-1:0] err_q;
  logic [        3:0] err_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q     <= '0;
      err_tag_q <= '0;
    end else begin
      err_q                <= '0;
      err_q[ERR_TAG_LEN]   <= length_error;
      err_q[ERR_TAG_MEM]   <= mem_error || read_error;
      err_q[ERR_TAG_REARM] <= arm_refused;
      if (mem_error) begin
        err_tag_q <= mem_error_tag;
      end else if (read_error) begin
        err_tag_q <= pack_tag_q;
      end
      if (length_error) begin
        err_tag_q <= length_tag;
      end
      if (arm_refused) begin
        err_tag_q <= tag_cfg_idx_i;
      end
    end
  end

  assign err_o     = err_q;
  assign err_tag_o = err_tag_q;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  `GW_ASSERT_NEVER(open_while_writing, open && writing_q[tag], clk_i, rst_ni)
  `GW_ASSERT_NEVER(open_with_readers, open && readers_q[tag], clk_i, rst_ni)
  `GW_ASSERT(first_beat_follows, start_q |-> (take_data && first_beat), clk_i, rst_ni)
  `GW_ASSERT_NEVER(done_not_writing, done_valid && !writing_q[done_tag], clk_i, rst_ni)
  `GW_ASSERT_NEVER(ready_outside_segment, ready_q && !active_q, clk_i, rst_ni)
  `GW_ASSERT_NEVER(beat_overflow, beat_push && (beat_count_q == 2'(BEAT_SLOTS)), clk_i, rst_ni)
  `GW_ASSERT_KNOWN(tready_known, s_axis_tready_o, clk_i, rst_ni)
  `GW_COVER(accumulate_open, open && cfg_q[tag].accumulate, clk_i, rst_ni)
  `GW_COVER(late_segment, late, clk_i, rst_ni)
  `GW_COVER(early_segment, early, clk_i, rst_ni)

`ifndef SYNTHESIS

  // arm with TAG_LEN outside 1 to EMAX
  logic arm_outside;

  assign arm_outside = tag_cfg_we_i && !(tag_cfg_i.len inside {[1 : EMAX]});

  `GW_ASSERT(arm_length_refused, arm_outside |=> err_q[ERR_TAG_REARM], clk_i, rst_ni)
  `GW_ASSERT(arm_length_tag, arm_outside |=> (err_tag_q == $past(tag_cfg_idx_i)), clk_i, rst_ni)
  `GW_ASSERT(arm_length_kept, arm_outside |=> $stable(cfg_q) && $stable(armed_q), clk_i, rst_ni)

`endif

endmodule
