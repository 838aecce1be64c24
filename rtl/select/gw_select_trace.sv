// ============================================================================
// gw_select_trace.sv : traceback of the chosen path and result output
// ============================================================================

module gw_select_trace
  import gw_pkg::*;
  import gw_path_pkg::*;
#(
    parameter int unsigned LMAX     = gw_cfg_pkg::LMAX,
    parameter int unsigned NMAX_DEC = gw_cfg_pkg::NMAX_DEC
) (
    input logic clk_i,
    input logic rst_ni,

    // finished selections
    input logic     ctx_push_i,
    input sel_ctx_t ctx_i,

    // information table of the traced slot
    output logic                     info_re_o,
    output logic                     info_slot_o,
    output logic       [INFO_AW-1:0] info_addr_o,
    input  info_word_t               info_i,

    // path memory
    output logic                       tb_bank_o,
    output logic                       tb_row_re_o,
    output logic        [  ROW_AW-1:0] tb_row_addr_o,
    input  path_row_t                  tb_row_i,
    output logic                       tb_uword_re_o,
    output logic        [UWORD_AW-1:0] tb_uword_addr_o,
    input  path_uword_t                tb_uword_i,

    // result
    output logic                       res_valid_o,
    input  logic                       res_ready_i,
    output core_res_t                  res_o,
    output logic                       pay_valid_o,
    input  logic                       pay_ready_i,
    output logic      [MEM_DATA_W-1:0] pay_data_o,
    output logic                       pay_last_o,
    output logic                       slot_free_o,
    output logic                       slot_free_idx_o
);

  `include "gw_assert.svh"

  // --------------------------------------------------------------------------
  // Pending selections, one per job slot at most
  // --------------------------------------------------------------------------

  sel_ctx_t [1:0] queue_q;
  logic     [1:0] queue_cnt_q;
  logic           pop;
  sel_ctx_t       ctx;

  assign ctx = queue_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_cnt_q <= '0;
    end else begin
      queue_cnt_q <= queue_cnt_q + 2'(ctx_push_i) - 2'(pop);
    end
  end

  // The head entry drives the payload and slot-free outputs, so it is reset
  // to keep them known while their valids are low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
    end else begin
      if (pop) begin
        queue_q[0] <= queue_q[1];
      end
      if (ctx_push_i) begin
        if (pop) begin
          queue_q[queue_cnt_q-2'd1] <= ctx_i;
        end else begin
          queue_q[queue_cnt_q[0]] <= ctx_i;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Traceback walk
  // --------------------------------------------------------------------------

  typedef enum logic [2:0] {
    TB_IDLE,
    TB_ROW,
    TB_UWORD,
    TB_BITS,
    TB_FLUSH,
    TB_HEAD,
    TB_BEATS
  } tb_state_e;

  tb_state_e                   state_q;
  tb_state_e                   state_d;
  logic      [       ROW_AW:0] row_q;
  logic      [       ROW_AW:0] row_d;
  logic      [ DEC_BITS_W-1:0] dec_q;
  logic      [ DEC_BITS_W-1:0] dec_d;
  logic      [     SLOT_W-1:0] path_q;
  logic      [     SLOT_W-1:0] path_d;
  path_row_t                   node_q;
  logic      [NODE_LEAVES-1:0] ubits_q;
  logic      [            2:0] uword_q;
  logic      [ NODE_IDX_W-1:0] bit_q;
  logic      [       BEAT_W:0] beat_q;
  logic      [       BEAT_W:0] beats;

  logic                        emit;
  logic                        emit_bit;
  logic                        node_load;
  logic                        uword_take;
  logic      [            3:0] node_words;
  logic      [   NODE_IDX_W:0] node_bits;

  assign beats      = (BEAT_W + 1)'((ctx.a_seg + A_W'(MEM_DATA_W - 1)) >> $clog2(MEM_DATA_W));
  assign node_words = (node_q.stage <= 3'd3) ? 4'd1 : 4'((1 << node_q.stage) / UWORD_BITS);
  assign node_bits  = (NODE_IDX_W + 1)'(1 << node_q.stage);

  always_comb begin
    state_d         = state_q;
    row_d           = row_q;
    dec_d           = dec_q;
    path_d          = path_q;
    emit            = 1'b0;
    emit_bit        = 1'b0;
    node_load       = 1'b0;
    uword_take      = 1'b0;
    tb_row_re_o     = 1'b0;
    tb_row_addr_o   = row_q[ROW_AW-1:0];
    tb_uword_re_o   = 1'b0;
    tb_uword_addr_o = node_q.ubase + UWORD_AW'(uword_q);
    pop             = 1'b0;

    case (state_q)
      TB_IDLE: begin
        if (queue_cnt_q != '0) begin
          tb_row_re_o   = 1'b1;
          tb_row_addr_o = ROW_AW'(ctx.rows - 1'b1);
          row_d         = ctx.rows - 1'b1;
          dec_d         = ctx.decided - 1'b1;
          path_d        = ctx.chosen;
          state_d       = TB_ROW;
        end
      end

      // one leaf or repetition row per cycle
      TB_ROW: begin
        if (!tb_row_i.rate1) begin
          emit     = 1'b1;
          emit_bit = tb_row_i.ubit[path_q[PATH_W-1:0]];
          dec_d    = dec_q - 1'b1;
          path_d   = tb_row_i.parent[path_q[PATH_W-1:0]];
          if (row_q == '0) begin
            state_d = TB_FLUSH;
          end else begin
            row_d         = row_q - 1'b1;
            tb_row_re_o   = 1'b1;
            tb_row_addr_o = ROW_AW'(row_q - 1'b1);
          end
        end else begin
          node_load       = 1'b1;
          tb_uword_re_o   = 1'b1;
          tb_uword_addr_o = tb_row_i.ubase;
          state_d         = TB_UWORD;
        end
      end

      // gather the traced slot's u bits of a Rate-1 node
      TB_UWORD: begin
        uword_take = 1'b1;
        if (4'(uword_q) + 4'd1 == node_words) begin
          state_d = TB_BITS;
        end else begin
          tb_uword_re_o   = 1'b1;
          tb_uword_addr_o = node_q.ubase + UWORD_AW'(uword_q) + UWORD_AW'(1);
        end
      end

      TB_BITS: begin
        emit     = 1'b1;
        emit_bit = ubits_q[bit_q];
        dec_d    = dec_q - 1'b1;
        // an SPC node has no entry for its frozen u_0
        if (bit_q == NODE_IDX_W'(node_q.spc)) begin
          path_d = node_q.parent[path_q[PATH_W-1:0]];
          if (row_q == '0) begin
            state_d = TB_FLUSH;
          end else begin
            row_d         = row_q - 1'b1;
            tb_row_re_o   = 1'b1;
            tb_row_addr_o = ROW_AW'(row_q - 1'b1);
            state_d       = TB_ROW;
          end
        end
      end

      // last payload bit lands in this cycle
      TB_FLUSH: begin
        state_d = TB_HEAD;
      end

      TB_HEAD: begin
        if (res_ready_i) begin
          state_d = TB_BEATS;
        end
      end

      TB_BEATS: begin
        if (pay_ready_i && (beat_q + 1'b1 == beats)) begin
          pop     = 1'b1;
          state_d = TB_IDLE;
        end
      end

      default: state_d = TB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TB_IDLE;
      row_q   <= '0;
      dec_q   <= '0;
      path_q  <= '0;
      uword_q <= '0;
      bit_q   <= '0;
      beat_q  <= '0;
    end else begin
      state_q <= state_d;
      row_q   <= row_d;
      dec_q   <= dec_d;
      path_q  <= path_d;
      if (node_load) begin
        uword_q <= '0;
      end else if (uword_take) begin
        uword_q <= uword_q + 3'd1;
      end
      if (uword_take && (4'(uword_q) + 4'd1 == node_words)) begin
        bit_q <= NODE_IDX_W'(node_bits - 1'b1);
      end else if (state_q == TB_BITS) begin
        bit_q <= bit_q - 1'b1;
      end
      if (state_q == TB_HEAD) begin
        beat_q <= '0;
      end else if ((state_q == TB_BEATS) && pay_ready_i) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (node_load) begin
      node_q <= tb_row_i;
    end
    if (uword_take) begin
      ubits_q[uword_q*UWORD_BITS+:UWORD_BITS] <= tb_uword_i[path_q[PATH_W-1:0]];
    end
  end

  assign tb_bank_o = ctx.slot;

  // --------------------------------------------------------------------------
  // Payload placement
  // --------------------------------------------------------------------------

  logic                 place_q;
  logic                 place_bit_q;
  logic  [         1:0] place_sel_q;
  logic  [PAY_BITS-1:0] payload_q;
  info_t                place_entry;

  assign info_re_o   = emit;
  assign info_slot_o = ctx.slot;
  assign info_addr_o = INFO_AW'(dec_q >> 2);
  assign place_entry = info_i[place_sel_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_q <= 1'b0;
    end else begin
      place_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      place_bit_q <= emit_bit;
      place_sel_q <= dec_q[1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == TB_IDLE) && (queue_cnt_q != '0)) begin
      payload_q <= '0;
    end else if (place_q && place_bit_q && place_entry.payload) begin
      payload_q[place_entry.payload_idx[$clog2(PAY_BITS)-1:0]] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Result header and payload beats
  // --------------------------------------------------------------------------

  always_comb begin
    res_o.slot       = ctx.slot;
    res_o.status     = ctx.status;
    res_o.rnti_idx   = ctx.rnti_idx;
    res_o.metric     = ctx.metric;
    res_o.gap        = ctx.gap;
    res_o.a_seg      = ctx.a_seg;
    res_o.list_used  = ctx.list_used;
    res_o.mismatches = ctx.mismatches;
  end

  assign res_valid_o     = (state_q == TB_HEAD);
  assign pay_valid_o     = (state_q == TB_BEATS);
  assign pay_last_o      = (beat_q + 1'b1 == beats);
  assign slot_free_o     = pop;
  assign slot_free_idx_o = ctx.slot;

  if (PAY_BEATS > 1) begin : g_beats
    assign pay_data_o = payload_q[beat_q[BEAT_W-1:0]*MEM_DATA_W+:MEM_DATA_W];
  end else begin : g_one_beat
    assign pay_data_o = MEM_DATA_W'(payload_q);
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_HANDSHAKE(res_hs_a, res_valid_o, res_ready_i, res_o, clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(pay_hs_a, pay_valid_o, pay_ready_i, {pay_data_o, pay_last_o}, clk_i, rst_ni)
  `GW_ASSERT_NEVER(queue_full_a, ctx_push_i && (queue_cnt_q == 2'd2) && !pop, clk_i, rst_ni)
  `GW_ASSERT_NEVER(queue_slot_a,
                   ctx_push_i && (queue_cnt_q != '0) && (queue_q[0].slot == ctx_i.slot), clk_i,
                   rst_ni)
  `GW_ASSERT_NEVER(bits_left_a, (state_q == TB_FLUSH) && (dec_q != '1), clk_i, rst_ni)
  `GW_ASSERT_NEVER(
      payload_range_a,
      place_q && place_bit_q && place_entry.payload && (place_entry.payload_idx >= (A_W + 1)'(ctx.a_seg)),
      clk_i, rst_ni)
  `GW_ASSERT_NEVER(empty_job_a, ctx_push_i && ((ctx_i.rows == '0) || (ctx_i.a_seg == '0)), clk_i,
                   rst_ni)

endmodule
