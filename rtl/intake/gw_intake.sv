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

  tag_cfg_t [NUM_TAGS-1:0]                cfg_q;
  logic     [NUM_TAGS-1:0][TAG_GEN_W-1:0] gen_q;
  logic     [NUM_TAGS-1:0]                armed_q;
  logic     [NUM_TAGS-1:0]                writing_q;
  logic     [NUM_TAGS-1:0]                error_q;
  logic     [NUM_TAGS-1:0]                bad_q;
  logic     [NUM_TAGS-1:0]                settle_q;

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_state
    assign tag_state_o[tag] = '{
            gen: gen_q[tag],
            armed: armed_q[tag],
            writing: writing_q[tag],
            error: error_q[tag]
        };
  end

  // --------------------------------------------------------------------------
  // Stream front
  // --------------------------------------------------------------------------

  logic               ready_q;
  logic               active_q;
  logic               dropping_q;
  logic [        3:0] seg_tag_q;
  logic [COUNT_W-1:0] seg_beats_q;
  logic [COUNT_W-1:0] seg_expect_q;
  logic [        3:0] pack_tag_q;
  logic               unarmed_q;

  logic [        3:0] tag;
  logic               arm_here;
  logic               tag_busy;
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
  logic               first_hold;

  assign tag = s_axis_tuser_i;
  assign arm_here = (tag_cfg_we_i && (tag_cfg_idx_i == tag)) ||
                    (tag_arm_wait_i && (tag_arm_wait_idx_i == tag));
  assign open_expect = COUNT_W'((cfg_q[tag].len + (E_W + 1)'(BEAT_LLRS - 1)) >> 3);

  // The reader count follows an arm one cycle late, so a tag armed in the
  // last cycle is left alone for that cycle. A generation change needs no
  // such hold, because the first beat checks the readers again.
  assign tag_busy = writing_q[tag] || (tag_readers_i[tag] != '0) || settle_q[tag] || arm_here;

  // Opening a segment takes one cycle with TREADY low. The packer then
  // starts from a clean state and TREADY never depends on TVALID or TUSER.
  // The hold conditions are checked again at the first beat, because a
  // reader can appear in between.
  assign open       = ready_q && !active_q && s_axis_tvalid_i && armed_q[tag] && !tag_busy &&
                      pack_idle && write_start_room;
  assign drop_first = ready_q && !active_q && s_axis_tvalid_i && !armed_q[tag] && !arm_here;

  always_comb begin
    s_axis_tready_o = 1'b0;
    if (ready_q && active_q) begin
      s_axis_tready_o = dropping_q || (pack_room && (!first_beat || !first_hold));
    end
  end

  assign first_beat = active_q && !dropping_q && (seg_beats_q == '0);
  assign first_hold = (tag_readers_i[seg_tag_q] != '0) || settle_q[seg_tag_q];

  assign take       = s_axis_tvalid_i && s_axis_tready_o;
  assign take_data  = take && active_q && !dropping_q;
  assign early      = take_data && s_axis_tlast_i && (seg_beats_q + COUNT_W'(1) != seg_expect_q);
  assign late       = take_data && !s_axis_tlast_i && (seg_beats_q + COUNT_W'(1) == seg_expect_q);
  assign beat_final = s_axis_tlast_i || (seg_beats_q + COUNT_W'(1) == seg_expect_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      active_q     <= 1'b0;
      dropping_q   <= 1'b0;
      seg_tag_q    <= '0;
      seg_beats_q  <= '0;
      seg_expect_q <= '0;
      pack_tag_q   <= '0;
      unarmed_q    <= 1'b0;
    end else begin
      ready_q <= 1'b1;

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
      .start_i       (open),
      .addr_i        (cfg_q[tag].addr),
      .len_i         (cfg_q[tag].len),
      .accumulate_i  (cfg_q[tag].accumulate),
      .room_o        (pack_room),
      .beat_valid_i  (take_data),
      .beat_data_i   (s_axis_tdata_i),
      .beat_final_i  (beat_final),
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
      .start_i        (open),
      .tag_i          (tag),
      .addr_i         (cfg_q[tag].addr),
      .len_i          (cfg_q[tag].len),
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
  logic       arm_refused;
  logic       length_error;
  logic [3:0] length_tag;

  assign in_progress  = writing_q[tag_cfg_idx_i] || (active_q && (seg_tag_q == tag_cfg_idx_i));
  assign arm_refused  = tag_cfg_we_i && (in_progress || (tag_readers_i[tag_cfg_idx_i] != '0));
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
      settle_q <= '0;

      if (tag_cfg_we_i && !arm_refused) begin
        cfg_q[tag_cfg_idx_i]    <= tag_cfg_i;
        armed_q[tag_cfg_idx_i]  <= 1'b1;
        error_q[tag_cfg_idx_i]  <= 1'b0;
        settle_q[tag_cfg_idx_i] <= 1'b1;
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

      // a segment with any error keeps its generation
      if (done_valid) begin
        writing_q[done_tag] <= 1'b0;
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

  `GW_ASSERT_NEVER(arm_length_range,
                   tag_cfg_we_i && ((tag_cfg_i.len == '0) || (tag_cfg_i.len > (E_W + 1)'(EMAX))),
                   clk_i, rst_ni)
  `GW_ASSERT_NEVER(open_while_writing, open && writing_q[tag], clk_i, rst_ni)
  `GW_ASSERT_NEVER(first_beat_with_readers, take_data && first_beat && first_hold, clk_i, rst_ni)
  `GW_ASSERT_NEVER(done_not_writing, done_valid && !writing_q[done_tag], clk_i, rst_ni)
  `GW_ASSERT_NEVER(open_with_readers, open && (tag_readers_i[tag] != '0), clk_i, rst_ni)
  `GW_ASSERT_KNOWN(tready_known, s_axis_tready_o, clk_i, rst_ni)
  `GW_COVER(accumulate_open, open && cfg_q[tag].accumulate, clk_i, rst_ni)
  `GW_COVER(late_segment, late, clk_i, rst_ni)
  `GW_COVER(early_segment, early, clk_i, rst_ni)

endmodule
