// ============================================================================
// gw_enc.sv : Polar encoder and rate matcher
// ============================================================================

module gw_enc #(
  parameter int unsigned NMAX_ENC = gw_cfg_pkg::NMAX_ENC
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // job control
  input  logic                 job_valid_i,
  output logic                 job_ready_o,
  input  gw_pkg::enc_job_t     job_i,
  output logic                 loaded_o,
  input  logic                 start_i,
  input  logic                 drop_i,
  output logic                 done_o,
  output logic                 idle_o,

  // frozen map from code construction
  input  logic                 map_wr_valid_i,
  input  gw_pkg::slot_wr_t     map_wr_i,

  // memory
  output logic                 mem_ar_valid_o,
  input  logic                 mem_ar_ready_i,
  output gw_pkg::mem_cmd_t     mem_ar_o,
  input  logic                 mem_r_valid_i,
  output logic                 mem_r_ready_o,
  input  gw_pkg::mem_rdata_t   mem_r_i,
  output logic                 mem_aw_valid_o,
  input  logic                 mem_aw_ready_i,
  output gw_pkg::mem_cmd_t     mem_aw_o,
  output logic                 mem_w_valid_o,
  input  logic                 mem_w_ready_i,
  output gw_pkg::mem_wdata_t   mem_w_o,
  input  logic                 mem_b_valid_i,
  output logic                 mem_b_ready_o,
  input  logic [1:0]           mem_b_resp_i,

  // result
  output logic                 res_valid_o,
  input  logic                 res_ready_i,
  output gw_pkg::enc_res_t     res_o,
  output logic [gw_pkg::NUM_ERR-1:0] err_o
);

  import gw_pkg::*;

  `include "gw_assert.svh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned VEC_W      = NMAX_ENC;
  localparam int unsigned PAY_BEATS  = 14;
  localparam int unsigned PAY_W      = PAY_BEATS * MEM_DATA_W;
  localparam int unsigned ILV_MAX    = 164;
  localparam int unsigned ILV_GROUPS = (ILV_MAX + 7) / 8;
  localparam int unsigned OUT_WORDS  = EMAX / MEM_DATA_W;
  localparam int unsigned MAP_WORDS  = 2 * VEC_W / NODES_PER_WR;
  localparam int unsigned VEC_AW     = $clog2(VEC_W);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_FETCH,
    ST_LOADED,
    ST_RUN,
    ST_WRITE,
    ST_RESP,
    ST_REPORT
  } state_e;

  typedef enum logic [3:0] {
    PH_SETUP,
    PH_SEG_INIT,
    PH_CRC_WORD,
    PH_CRC_TAIL,
    PH_CRC_APPEND,
    PH_ILV,
    PH_UFILL,
    PH_XFORM,
    PH_SUBBLK,
    PH_OUT,
    PH_FLUSH,
    PH_DONE
  } phase_e;

  // --------------------------------------------------------------------------
  // CRC helpers
  // --------------------------------------------------------------------------

  // CRC register kept left-aligned in 24 bits, so the feedback bit is always
  // bit 23 whatever the CRC length.
  function automatic logic [23:0] crc_poly(input crc_type_e crc_type);
    case (crc_type)
      CRC_11:  return 24'(gw_tables_pkg::CRC11_POLY) << 13;
      CRC_6:   return 24'(gw_tables_pkg::CRC6_POLY) << 18;
      default: return 24'(gw_tables_pkg::CRC24C_POLY);
    endcase
  endfunction

  function automatic logic [23:0] crc_bit(input logic [23:0] crc, input logic data, input logic [23:0] poly);
    return (crc << 1) ^ ((crc[23] ^ data) ? poly : 24'd0);
  endfunction

  function automatic logic [23:0] crc_word(input logic [23:0] crc, input logic [31:0] word,
                                           input logic [23:0] poly);
    logic [23:0] result;
    result = crc;
    for (int unsigned position = 0; position < 32; position++) begin
      result = crc_bit(result, word[position], poly);
    end
    return result;
  endfunction

  // register after the 24 leading ones of a DCI
  function automatic logic [23:0] crc_ones();
    logic [23:0] result;
    result = '0;
    for (int unsigned position = 0; position < 24; position++) begin
      result = crc_bit(result, 1'b1, 24'(gw_tables_pkg::CRC24C_POLY));
    end
    return result;
  endfunction

  localparam logic [23:0] CRC_ONES = crc_ones();

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  state_e                      state_q;
  phase_e                      phase_q;
  enc_job_t                    job_q;
  logic                        seg_q;
  logic [12:0]                 count_q;
  logic                        mem_err_q;
  logic                        drop_q;

  logic [PAY_W-1:0]            pay_q;
  logic [3:0]                  ar_beats_q;
  logic [3:0]                  r_beats_q;
  logic [23:0]                 crc_q;
  logic [VEC_W-1:0]            c_q;
  logic [10:0]                 wptr_q;
  logic [ILV_MAX-1:0]          cil_q;
  logic [7:0]                  cil_count_q;
  logic [VEC_W-1:0]            src_q;
  logic [VEC_W-1:0]            vec_q;
  logic [4:0]                  pc_acc_q;
  logic [2:0]                  class_base_q;
  logic [9:0]                  out_pos_q;
  logic [MEM_DATA_W-1:0]       pack_q;
  logic [6:0]                  pack_fill_q;
  logic [6:0]                  out_words_q;
  logic [6:0]                  wr_beats_q;
  logic [4:0]                  burst_left_q;
  logic                        aw_done_q;
  logic                        w_pending_q;
  logic [3:0]                  b_pending_q;
  logic [CYCLES_W-1:0]         countdown_q;

  // --------------------------------------------------------------------------
  // Job parameters
  // --------------------------------------------------------------------------

  code_params_t                params;
  logic                        is_dci;
  logic [10:0]                 n_full;
  logic [4:0]                  rows;
  logic [4:0]                  crc_len;
  logic [23:0]                 poly;
  logic [6:0]                  pay_beats;
  logic [6:0]                  out_beats;
  logic [9:0]                  offset;
  logic [7:0]                  ilv_skip;
  logic [3:0]                  xform_len;
  logic [12:0]                 out_len;
  logic                        tri_last;

  assign params    = job_q.params;
  assign is_dci    = (job_q.job_type == JOB_ENC_DCI);
  assign n_full    = 11'd1 << params.n_log2;
  assign rows      = (params.n_log2 <= 4'd6) ? 5'd1 : 5'(n_full >> 6);
  assign crc_len   = crc_length(params.crc_type);
  assign poly      = crc_poly(params.crc_type);
  assign pay_beats = 7'((job_q.a_len + 11'd127) >> 7);
  assign ilv_skip  = 8'(ILV_MAX) - 8'(params.k);
  assign xform_len = (params.n_log2 > 4'd6) ? params.n_log2 - 4'd5 : 4'd1;
  assign offset    = (params.rm_mode == RM_PUNCT) ? 10'(n_full - 11'(params.e_seg)) : 10'd0;
  assign out_len   = 13'((params.e_seg + 14'd63) >> 6);

  logic [E_W:0] coded_bits;
  assign coded_bits = params.segmented ? {params.e_seg, 1'b0} : {1'b0, job_q.e_len};
  assign out_beats  = 7'((coded_bits + (E_W + 1)'(127)) >> 7);

  // The write bursts start long after the job is taken, so they use a
  // registered copy of the beat count and the adder stays out of the output
  // cone.
  logic [6:0] out_beats_q;

  always_ff @(posedge clk_i) begin
    out_beats_q <= out_beats;
  end

  // --------------------------------------------------------------------------
  // Transform and sub-block interleaver networks
  // --------------------------------------------------------------------------

  logic [VEC_W-1:0] xform_next;
  logic [VEC_W-1:0] subblock_next;

  gw_enc_xform #(
    .VEC_W (VEC_W)
  ) u_xform (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    ((state_q == ST_RUN) && ((phase_q == PH_XFORM) || (phase_q == PH_SUBBLK))),
    .vec_i      (vec_q),
    .step_i     (count_q),
    .n_log2_i   (params.n_log2),
    .xform_o    (xform_next),
    .subblock_o (subblock_next)
  );

  // --------------------------------------------------------------------------
  // Frozen map
  // --------------------------------------------------------------------------

  logic                        map_we;
  logic                        map_re;
  logic [$clog2(MAP_WORDS)-1:0] map_raddr;
  logic [MEM_DATA_W-1:0]       map_rdata;
  logic [63:0][1:0]            row_types;

  assign map_we = map_wr_valid_i && (map_wr_i.mem == SLOT_MEM_NODEMAP) &&
                  (map_wr_i.addr < SLOT_ADDR_W'(MAP_WORDS));

  gw_ram_1r1w #(
    .DEPTH (MAP_WORDS),
    .WIDTH (MEM_DATA_W)
  ) u_map (
    .clk_i   (clk_i),
    .we_i    (map_we),
    .waddr_i (map_wr_i.addr[$clog2(MAP_WORDS)-1:0]),
    .wdata_i (map_wr_i.data[MEM_DATA_W-1:0]),
    .re_i    (map_re),
    .raddr_i (map_raddr),
    .rdata_o (map_rdata)
  );

  // leaves sit at nodes N to 2N-1, so N = 32 has them in the upper half of word 0
  assign map_re    = (state_q == ST_RUN) && (phase_q == PH_UFILL) && (count_q < 13'(rows));
  assign map_raddr = (params.n_log2 == 4'd5) ? '0 :
                     $clog2(MAP_WORDS)'(32'(n_full >> 6) + 32'(count_q));
  assign row_types = (params.n_log2 == 4'd5) ? {64'd0, map_rdata[127:64]} : map_rdata;

  // --------------------------------------------------------------------------
  // Row fill
  // --------------------------------------------------------------------------

  logic [63:0] fill_row;
  logic [6:0]  fill_taken;
  logic [4:0]  fill_acc;

  gw_enc_ufill u_ufill (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      ((state_q == ST_RUN) && (phase_q == PH_UFILL) && (count_q != '0)),
    .leaf_type_i  (row_types),
    .source_i     (src_q[63:0]),
    .pc_acc_i     (pc_acc_q),
    .class_base_i (class_base_q),
    .u_o          (fill_row),
    .taken_o      (fill_taken),
    .pc_acc_o     (fill_acc)
  );

  // --------------------------------------------------------------------------
  // Input interleaver group
  // --------------------------------------------------------------------------

  logic [3:0]         ilv_count;
  logic [ILV_MAX-1:0] cil_next;

  gw_enc_ilv #(
    .VEC_W   (VEC_W),
    .ILV_MAX (ILV_MAX)
  ) u_ilv (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_i     ((state_q == ST_RUN) && (phase_q == PH_ILV)),
    .group_i     (count_q[4:0]),
    .skip_i      (ilv_skip),
    .c_i         (c_q),
    .cil_i       (cil_q),
    .cil_count_i (cil_count_q),
    .cil_o       (cil_next),
    .count_o     (ilv_count)
  );


  // --------------------------------------------------------------------------
  // Output selection and buffer
  // --------------------------------------------------------------------------

  logic                          tri_we;
  logic [MEM_DATA_W-1:0]         tri_word;
  logic                          out_we;
  logic                          out_re;
  logic [$clog2(OUT_WORDS)-1:0]  out_raddr;
  logic [MEM_DATA_W-1:0]         out_rdata;
  logic [MEM_DATA_W-1:0]         pack_next;
  logic [6:0]                    pack_fill_next;
  logic                          pack_full;

  gw_enc_out #(
    .VEC_W (VEC_W)
  ) u_out (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .vec_i            (vec_q),
    .n_log2_i         (params.n_log2),
    .uplink_i         (params.uplink),
    .e_seg_i          (params.e_seg),
    .rows_i           (rows),
    .offset_i         (offset),
    .count_i          (count_q),
    .out_pos_i        (out_pos_q),
    .tri_we_i         (tri_we),
    .tri_word_i       (tri_word),
    .out_i            ((state_q == ST_RUN) && (phase_q == PH_OUT)),
    .flush_i          ((state_q == ST_RUN) && (phase_q == PH_FLUSH)),
    .pack_i           (pack_q),
    .pack_fill_i      (pack_fill_q),
    .out_words_i      (out_words_q),
    .pack_next_o      (pack_next),
    .pack_fill_next_o (pack_fill_next),
    .pack_full_o      (pack_full),
    .out_we_o         (out_we),
    .out_re_i         (out_re),
    .out_raddr_i      (out_raddr),
    .out_rdata_o      (out_rdata)
  );

  // --------------------------------------------------------------------------
  // Uplink channel interleaver
  // --------------------------------------------------------------------------

  if (gw_cfg_pkg::ENC_TYPES[6]) begin : g_tri

    logic tri_busy;

    gw_enc_tri #(
      .VEC_W (VEC_W)
    ) u_tri (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .vec_i     (vec_q),
      .n_full_i  (n_full),
      .e_seg_i   (params.e_seg),
      .offset_i  (offset),
      .clear_i   ((state_q == ST_RUN) && (phase_q == PH_SETUP)),
      .load_i    ((state_q == ST_RUN) && (phase_q == PH_SUBBLK) && params.uplink),
      .flush_i   ((state_q == ST_RUN) && (phase_q == PH_FLUSH) && params.uplink),
      .busy_o    (tri_busy),
      .last_o    (tri_last),
      .word_we_o (tri_we),
      .word_o    (tri_word)
    );

    `GW_ASSERT(tri_in_out_a, tri_busy |-> ((state_q == ST_RUN) && (phase_q == PH_OUT) && params.uplink),
               clk_i, rst_ni)
    `GW_ASSERT(tri_last_in_out_a, tri_last |-> ((state_q == ST_RUN) && (phase_q == PH_OUT)), clk_i, rst_ni)

  end else begin : g_no_tri

    assign tri_last = 1'b0;
    assign tri_we   = 1'b0;
    assign tri_word = '0;

  end

  // --------------------------------------------------------------------------
  // Phase sequencing
  // --------------------------------------------------------------------------

  phase_e next_after_crc;
  assign next_after_crc = params.uplink ? PH_UFILL : PH_ILV;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      phase_q      <= PH_SETUP;
      job_q        <= '0;
      seg_q        <= 1'b0;
      count_q      <= '0;
      mem_err_q    <= 1'b0;
      drop_q       <= 1'b0;
      ar_beats_q   <= '0;
      r_beats_q    <= '0;
      countdown_q  <= '0;
      out_words_q  <= '0;
      pack_fill_q  <= '0;
      wr_beats_q   <= '0;
      burst_left_q <= '0;
      aw_done_q    <= 1'b0;
      w_pending_q  <= 1'b0;
      b_pending_q  <= '0;
    end else begin
      case (state_q)

        ST_IDLE: begin
          if (job_valid_i) begin
            job_q      <= job_i;
            mem_err_q  <= 1'b0;
            drop_q     <= 1'b0;
            ar_beats_q <= '0;
            r_beats_q  <= '0;
            state_q    <= ST_FETCH;
          end
        end

        ST_FETCH: begin
          if (mem_ar_valid_o && mem_ar_ready_i) begin
            ar_beats_q <= ar_beats_q + 4'(mem_ar_o.len) + 4'd1;
          end
          if (mem_r_valid_i) begin
            r_beats_q <= r_beats_q + 4'd1;
            if (mem_r_i.resp[1]) mem_err_q <= 1'b1;
            if (7'(r_beats_q) + 7'd1 == pay_beats) begin
              state_q <= (drop_q || drop_i) ? ST_IDLE : ST_LOADED;
            end
          end
          if (drop_i) drop_q <= 1'b1;
        end

        ST_LOADED: begin
          if (drop_i) begin
            state_q <= ST_IDLE;
          end else if (start_i) begin
            state_q     <= ST_RUN;
            phase_q     <= PH_SETUP;
            seg_q       <= 1'b0;
            count_q     <= '0;
            countdown_q <= enc_cycles(params);
            out_words_q <= '0;
            pack_fill_q <= '0;
          end
        end

        ST_RUN: begin
          countdown_q <= countdown_q - CYCLES_W'(1);
          count_q     <= count_q + 13'd1;
          if (out_we) out_words_q <= out_words_q + 7'd1;
          if (phase_q == PH_OUT) pack_fill_q <= pack_fill_next;

          case (phase_q)
            PH_SETUP: begin
              phase_q <= PH_SEG_INIT;
            end
            PH_SEG_INIT: begin
              count_q <= '0;
              if (params.a_seg >= A_W'(32)) begin
                phase_q <= PH_CRC_WORD;
              end else begin
                phase_q <= PH_CRC_TAIL;
              end
            end
            PH_CRC_WORD: begin
              if (count_q + 13'd1 == 13'(params.a_seg >> 5)) begin
                count_q <= '0;
                phase_q <= (params.a_seg[4:0] != '0) ? PH_CRC_TAIL : PH_CRC_APPEND;
              end
            end
            PH_CRC_TAIL: begin
              if (count_q + 13'd1 == 13'(params.a_seg[4:0])) begin
                count_q <= '0;
                phase_q <= PH_CRC_APPEND;
              end
            end
            PH_CRC_APPEND: begin
              if (count_q + 13'd1 == 13'(crc_len)) begin
                count_q <= '0;
                phase_q <= next_after_crc;
              end
            end
            PH_ILV: begin
              if (count_q + 13'd1 == 13'(ILV_GROUPS)) begin
                count_q <= '0;
                phase_q <= PH_UFILL;
              end
            end
            PH_UFILL: begin
              if (count_q == 13'(rows)) begin
                count_q <= '0;
                phase_q <= PH_XFORM;
              end
            end
            PH_XFORM: begin
              if (count_q + 13'd1 == 13'(xform_len)) begin
                count_q <= '0;
                phase_q <= PH_SUBBLK;
              end
            end
            PH_SUBBLK: begin
              count_q <= '0;
              phase_q <= PH_OUT;
            end
            PH_OUT: begin
              if (params.uplink ? tri_last : (count_q + 13'd1 == out_len)) begin
                count_q <= '0;
                if (params.segmented && !seg_q) begin
                  seg_q   <= 1'b1;
                  phase_q <= PH_SEG_INIT;
                end else begin
                  phase_q <= PH_FLUSH;
                end
              end
            end
            PH_FLUSH: begin
              phase_q <= PH_DONE;
            end
            default: begin
              state_q      <= ST_WRITE;
              wr_beats_q   <= '0;
              burst_left_q <= '0;
              aw_done_q    <= 1'b0;
              w_pending_q  <= 1'b0;
              b_pending_q  <= '0;
              if (mem_err_q) state_q <= ST_REPORT;
            end
          endcase
        end

        ST_WRITE: begin
          if (mem_aw_valid_o && mem_aw_ready_i) begin
            aw_done_q    <= 1'b1;
            burst_left_q <= 5'(mem_aw_o.len) + 5'd1;
          end
          if (out_re) w_pending_q <= 1'b1;
          if (mem_w_valid_o && mem_w_ready_i) begin
            w_pending_q  <= 1'b0;
            wr_beats_q   <= wr_beats_q + 7'd1;
            burst_left_q <= burst_left_q - 5'd1;
            if (mem_w_o.last) aw_done_q <= 1'b0;
            if (wr_beats_q + 7'd1 == out_beats_q) state_q <= ST_RESP;
          end
          if (mem_b_valid_i && mem_b_resp_i[1]) mem_err_q <= 1'b1;
          b_pending_q <= b_pending_q + 4'(mem_aw_valid_o && mem_aw_ready_i) - 4'(mem_b_valid_i);
        end

        ST_RESP: begin
          if (mem_b_valid_i && mem_b_resp_i[1]) mem_err_q <= 1'b1;
          b_pending_q <= b_pending_q - 4'(mem_b_valid_i);
          if (b_pending_q == 4'(mem_b_valid_i)) state_q <= ST_REPORT;
        end

        default: begin
          if (res_ready_i) state_q <= ST_IDLE;
        end

      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Datapath
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if ((state_q == ST_FETCH) && mem_r_valid_i) begin
      pay_q[MEM_DATA_W*r_beats_q+:MEM_DATA_W] <= mem_r_i.data;
    end

    if (state_q == ST_RUN) begin
      case (phase_q)
        PH_SETUP: begin
          if (params.filler) pay_q <= pay_q << 1;
          pack_q <= '0;
        end
        PH_SEG_INIT: begin
          crc_q        <= is_dci ? CRC_ONES : 24'd0;
          c_q          <= '0;
          wptr_q       <= '0;
          cil_q        <= '0;
          cil_count_q  <= '0;
          pc_acc_q     <= '0;
          class_base_q <= '0;
        end
        PH_CRC_WORD: begin
          crc_q              <= crc_word(crc_q, pay_q[31:0], poly);
          c_q[wptr_q[VEC_AW-1:0]+:32] <= pay_q[31:0];
          wptr_q             <= wptr_q + 11'd32;
          pay_q              <= pay_q >> 32;
        end
        PH_CRC_TAIL: begin
          crc_q         <= crc_bit(crc_q, pay_q[0], poly);
          c_q[wptr_q[VEC_AW-1:0]] <= pay_q[0];
          wptr_q        <= wptr_q + 11'd1;
          pay_q         <= pay_q >> 1;
        end
        PH_CRC_APPEND: begin
          c_q[wptr_q[VEC_AW-1:0]] <= crc_q[5'd23-5'(count_q)] ^
                         (is_dci && (count_q >= 13'd8) ? job_q.rnti[4'd15-4'(count_q-13'd8)] : 1'b0);
          wptr_q      <= wptr_q + 11'd1;
          if (count_q + 13'd1 == 13'(crc_len) && params.uplink) begin
            src_q <= c_q;
            src_q[wptr_q[VEC_AW-1:0]] <= crc_q[5'd23-5'(count_q)];
          end
        end
        PH_ILV: begin
          cil_q       <= cil_next;
          cil_count_q <= cil_count_q + 8'(ilv_count);
          if (count_q + 13'd1 == 13'(ILV_GROUPS)) src_q <= VEC_W'(cil_next);
        end
        PH_UFILL: begin
          if (count_q != '0) begin
            vec_q[64*(count_q-13'd1)+:64] <= fill_row;
            src_q        <= src_q >> fill_taken;
            pc_acc_q     <= fill_acc;
            class_base_q <= (class_base_q >= 3'd1) ? class_base_q - 3'd1 : 3'd4;
          end
          if (count_q == '0) vec_q <= '0;
        end
        PH_XFORM: begin
          vec_q <= xform_next;
        end
        PH_SUBBLK: begin
          vec_q     <= subblock_next;
          out_pos_q <= offset;
        end
        PH_OUT: begin
          pack_q    <= pack_full ? '0 : pack_next;
          out_pos_q <= (params.n_log2 == 4'd5) ? out_pos_q : 10'((11'(out_pos_q) + 11'd64) & (n_full - 11'd1));
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Memory port
  // --------------------------------------------------------------------------

  gw_enc_mem u_mem (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fetch_i        (state_q == ST_FETCH),
    .write_i        (state_q == ST_WRITE),
    .resp_i         (state_q == ST_RESP),
    .in_addr_i      (job_q.in_addr),
    .out_addr_i     (job_q.out_addr),
    .pay_beats_i    (pay_beats),
    .out_beats_i    (out_beats_q),
    .ar_beats_i     (ar_beats_q),
    .wr_beats_i     (wr_beats_q),
    .aw_done_i      (aw_done_q),
    .w_pending_i    (w_pending_q),
    .burst_left_i   (burst_left_q),
    .out_re_o       (out_re),
    .out_raddr_o    (out_raddr),
    .out_rdata_i    (out_rdata),
    .mem_ar_valid_o (mem_ar_valid_o),
    .mem_ar_ready_i (mem_ar_ready_i),
    .mem_ar_o       (mem_ar_o),
    .mem_r_ready_o  (mem_r_ready_o),
    .mem_aw_valid_o (mem_aw_valid_o),
    .mem_aw_ready_i (mem_aw_ready_i),
    .mem_aw_o       (mem_aw_o),
    .mem_w_valid_o  (mem_w_valid_o),
    .mem_w_ready_i  (mem_w_ready_i),
    .mem_w_o        (mem_w_o),
    .mem_b_ready_o  (mem_b_ready_o)
  );


  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------

  assign job_ready_o = (state_q == ST_IDLE);
  assign idle_o      = (state_q == ST_IDLE);
  assign loaded_o    = (state_q == ST_LOADED);
  assign done_o      = (state_q == ST_RUN) && (phase_q == PH_DONE);
  assign res_valid_o = (state_q == ST_REPORT);
  assign res_o       = '{status: mem_err_q ? ST_MEM_ERR : ST_OK};

  always_comb begin
    err_o               = '0;
    err_o[ERR_ENC_MEM]  = (mem_r_valid_i && mem_r_ready_o && mem_r_i.resp[1]) ||
                          (mem_b_valid_i && mem_b_ready_o && mem_b_resp_i[1]);
  end

  logic unused;
  assign unused = ^{mem_r_i.last, mem_b_resp_i[0], map_wr_i.slot, map_wr_i.data[SLOT_WR_W-1:MEM_DATA_W],
                    job_q.a_len[0]};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT(done_on_time, done_o |-> (countdown_q == CYCLES_W'(1)), clk_i, rst_ni)
  `GW_ASSERT(done_not_late, ((state_q == ST_RUN) && !done_o) |-> (countdown_q > CYCLES_W'(1)), clk_i,
             rst_ni)
  `GW_ASSERT(start_when_loaded, start_i |-> (state_q == ST_LOADED), clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(res_hold, res_valid_o, res_ready_i, res_o, clk_i, rst_ni)

  // Descriptors are not checked against NMAX_ENC, so it must hold the largest
  // code of every enabled encode type.
  localparam int unsigned EncNeed = gw_cfg_pkg::ENC_TYPES[6] ? 1024 :
                                    (gw_cfg_pkg::ENC_TYPES[5:4] != '0) ? 512 : 32;
  if ((VEC_W < EncNeed) || (VEC_W > NMAX) || (VEC_W != (1 << VEC_AW))) begin : g_param_check
    $error("gw_enc: NMAX_ENC must be a power of two that holds every enabled encode type");
  end

endmodule
