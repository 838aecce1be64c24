// ============================================================================
// gw_cover.sv : verification plan cover points on unit ports
// ============================================================================

`include "gw_assert.svh"

// ----------------------------------------------------------------------------
// Rate matching and PC points of one code
// ----------------------------------------------------------------------------

// The points of construction and encoder sit in their own modules so that
// each keeps its own counters. The boundary is 16 K = 7 E. One E more would
// puncture a shortened code, and one E less would shorten a punctured one.
`define GW_COVER_CODE(fire, params, clk, rst_n) \
  logic [gw_pkg::E_W+7:0] rm_k16; \
  logic [gw_pkg::E_W+7:0] rm_e7; \
  logic [gw_pkg::E_W+7:0] rm_e; \
  logic [gw_pkg::E_W+7:0] rm_n; \
  assign rm_k16 = (gw_pkg::E_W + 8)'(params.k) * (gw_pkg::E_W + 8)'(16); \
  assign rm_e7  = (gw_pkg::E_W + 8)'(params.e_seg) * (gw_pkg::E_W + 8)'(7); \
  assign rm_e   = (gw_pkg::E_W + 8)'(params.e_seg); \
  assign rm_n   = (gw_pkg::E_W + 8)'(1) << params.n_log2; \
  `GW_COVER(rm_repeat_e_equal_n, fire && (params.rm_mode == gw_pkg::RM_REPEAT) && (rm_e == rm_n), clk, rst_n) \
  `GW_COVER(rm_repeat_e_above_n, fire && (params.rm_mode == gw_pkg::RM_REPEAT) && (rm_e > rm_n), clk, rst_n) \
  `GW_COVER(rm_puncture, fire && (params.rm_mode == gw_pkg::RM_PUNCT), clk, rst_n) \
  `GW_COVER(rm_shorten, fire && (params.rm_mode == gw_pkg::RM_SHORTEN), clk, rst_n) \
  `GW_COVER(rm_shorten_below_boundary, \
            fire && (params.rm_mode == gw_pkg::RM_SHORTEN) && (rm_k16 <= rm_e7 + (gw_pkg::E_W + 8)'(7)), clk, rst_n) \
  `GW_COVER(rm_puncture_above_boundary, \
            fire && (params.rm_mode == gw_pkg::RM_PUNCT) && (rm_k16 + (gw_pkg::E_W + 8)'(7) > rm_e7), clk, rst_n) \
  `GW_COVER(uci_segmented, fire && params.uplink && params.segmented, clk, rst_n) \
  `GW_COVER(pc_with_row_weight, fire && (params.n_pc != '0) && params.n_pc_wm, clk, rst_n) \
  `GW_COVER(pc_without_row_weight, fire && (params.n_pc != '0) && !params.n_pc_wm, clk, rst_n)

// ----------------------------------------------------------------------------
// Code construction requests
// ----------------------------------------------------------------------------

module gw_cover_construct (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             req_valid_i,
    input logic             req_ready_o,
    input gw_pkg::con_req_t req_i
);

  import gw_pkg::*;


  logic take;

  assign take = req_valid_i && req_ready_o;

  `GW_COVER_CODE(take, req_i.params, clk_i, rst_ni)

  // code lengths
  `GW_COVER(n_32, take && (req_i.params.n_log2 == NLOG_W'(5)), clk_i, rst_ni)
  `GW_COVER(n_64, take && (req_i.params.n_log2 == NLOG_W'(6)), clk_i, rst_ni)
  `GW_COVER(n_128, take && (req_i.params.n_log2 == NLOG_W'(7)), clk_i, rst_ni)
  `GW_COVER(n_256, take && (req_i.params.n_log2 == NLOG_W'(8)), clk_i, rst_ni)
  `GW_COVER(n_512, take && (req_i.params.n_log2 == NLOG_W'(9)), clk_i, rst_ni)
  `GW_COVER(n_1024, take && (req_i.params.n_log2 == NLOG_W'(10)), clk_i, rst_ni)

endmodule

// ----------------------------------------------------------------------------
// Encoder jobs
// ----------------------------------------------------------------------------

module gw_cover_enc (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             job_valid_i,
    input logic             job_ready_o,
    input gw_pkg::enc_job_t job_i
);

  logic take;

  assign take = job_valid_i && job_ready_o;

  `GW_COVER_CODE(take, job_i.params, clk_i, rst_ni)

endmodule

// ----------------------------------------------------------------------------
// Rate recovery requests
// ----------------------------------------------------------------------------

// The request carries no K, so the boundary points are taken at construction
// and the encoder only.
module gw_cover_recovery (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             req_valid_i,
    input logic             req_ready_o,
    input gw_pkg::rec_req_t req_i
);

  import gw_pkg::*;


  logic              take;
  logic [E_W+1:0]    e_len;
  logic [E_W+1:0]    n_len;

  assign take  = req_valid_i && req_ready_o;
  assign e_len = (E_W + 2)'(req_i.e_len);
  assign n_len = (E_W + 2)'(1) << req_i.n_log2;

  `GW_COVER(rm_repeat_e_equal_n, take && (req_i.rm_mode == RM_REPEAT) && (e_len == n_len), clk_i, rst_ni)
  `GW_COVER(rm_repeat_e_above_n, take && (req_i.rm_mode == RM_REPEAT) && (e_len > n_len), clk_i, rst_ni)
  `GW_COVER(rm_puncture, take && (req_i.rm_mode == RM_PUNCT), clk_i, rst_ni)
  `GW_COVER(rm_shorten, take && (req_i.rm_mode == RM_SHORTEN), clk_i, rst_ni)
  `GW_COVER(rm_channel_deinterleave, take && req_i.ibil, clk_i, rst_ni)

endmodule

// ----------------------------------------------------------------------------
// Decoder core jobs and results
// ----------------------------------------------------------------------------

module gw_cover_core (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              slot_wr_valid_i,
    input gw_pkg::slot_wr_t  slot_wr_i,
    input logic              start_i,
    input gw_pkg::core_job_t job_i,
    input logic              res_valid_o,
    input logic              res_ready_i,
    input gw_pkg::core_res_t res_o
);

  import gw_pkg::*;


  slot_params_t [JOB_SLOTS-1:0] loaded_q;
  job_type_e    [JOB_SLOTS-1:0] running_q;
  slot_params_t                 params_word;
  slot_params_t                 start_params;
  logic                         res_take;
  logic                         res_dci_ok;

  assign params_word  = slot_params_t'(slot_wr_i.data[$bits(slot_params_t)-1:0]);
  assign start_params = loaded_q[job_i.slot];
  assign res_take     = res_valid_o && res_ready_i;
  assign res_dci_ok   = res_take && (res_o.status == ST_OK) && (running_q[res_o.slot] == JOB_DEC_DCI);

  // slot parameters as loaded, and the job type of the job running in a slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q  <= '0;
      running_q <= {JOB_SLOTS{JOB_DEC_PBCH}};
    end else begin
      if (slot_wr_valid_i && (slot_wr_i.mem == SLOT_MEM_PARAMS) && (slot_wr_i.addr == '0)) begin
        loaded_q[slot_wr_i.slot] <= params_word;
      end
      if (start_i) running_q[job_i.slot] <= start_params.job_type;
    end
  end

  // segmentation and PC bits of the started job
  `GW_COVER(uci_segmented, start_i && start_params.params.uplink && start_params.params.segmented, clk_i, rst_ni)
  `GW_COVER(pc_with_row_weight, start_i && (start_params.params.n_pc != '0) && start_params.params.n_pc_wm, clk_i,
            rst_ni)
  `GW_COVER(pc_without_row_weight, start_i && (start_params.params.n_pc != '0) && !start_params.params.n_pc_wm,
            clk_i, rst_ni)

  // list sizes
  `GW_COVER(list_1, start_i && (job_i.list_size == LIST_W'(1)), clk_i, rst_ni)
  `GW_COVER(list_2, start_i && (job_i.list_size == LIST_W'(2)), clk_i, rst_ni)
  `GW_COVER(list_4, start_i && (job_i.list_size == LIST_W'(4)), clk_i, rst_ni)
  `GW_COVER(list_8, start_i && (job_i.list_size == LIST_W'(8)), clk_i, rst_ni)

  // list sizes above 8
  if (gw_cfg_pkg::LMAX >= 16) begin : g_list_16
    `GW_COVER(list_9, start_i && (job_i.list_size == LIST_W'(9)), clk_i, rst_ni)
    `GW_COVER(list_10, start_i && (job_i.list_size == LIST_W'(10)), clk_i, rst_ni)
    `GW_COVER(list_11, start_i && (job_i.list_size == LIST_W'(11)), clk_i, rst_ni)
    `GW_COVER(list_12, start_i && (job_i.list_size == LIST_W'(12)), clk_i, rst_ni)
    `GW_COVER(list_13, start_i && (job_i.list_size == LIST_W'(13)), clk_i, rst_ni)
    `GW_COVER(list_14, start_i && (job_i.list_size == LIST_W'(14)), clk_i, rst_ni)
    `GW_COVER(list_15, start_i && (job_i.list_size == LIST_W'(15)), clk_i, rst_ni)
    `GW_COVER(list_16, start_i && (job_i.list_size == LIST_W'(16)), clk_i, rst_ni)
  end

  // results
  `GW_COVER(all_paths_crc_fail, res_take && (res_o.status == ST_CRC_FAIL), clk_i, rst_ni)
  `GW_COVER(dci_rnti_0, res_dci_ok && (res_o.rnti_idx == 2'd0), clk_i, rst_ni)
  `GW_COVER(dci_rnti_1, res_dci_ok && (res_o.rnti_idx == 2'd1), clk_i, rst_ni)
  `GW_COVER(dci_rnti_2, res_dci_ok && (res_o.rnti_idx == 2'd2), clk_i, rst_ni)
  `GW_COVER(dci_rnti_3, res_dci_ok && (res_o.rnti_idx == 2'd3), clk_i, rst_ni)

endmodule

// ----------------------------------------------------------------------------
// Tree walker: code lengths and node types
// ----------------------------------------------------------------------------

// A node is counted as walked when all its leaves leave the walker one by one
// as leaf operations, and its type follows from their leaf types. An SPC node
// has at least four leaves, the first frozen and the others information.
module gw_cover_walk (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       start_i,
    input logic [gw_pkg::NLOG_W-1:0]  start_n_log2_o,
    input logic                       op_valid_o,
    input gw_scl_pkg::op_t            op_o,
    input logic                       op_pop_i
);

  import gw_pkg::*;
  import gw_scl_pkg::*;


  localparam int unsigned SPAN_MAX = 6;
  localparam int unsigned RUN_W = SPAN_MAX + 1;
  localparam logic [RUN_W-1:0] RUN_BROKEN = '1;

  logic                                 pop;
  logic                                 pop_leaf;
  logic [SPAN_MAX:1][RUN_W-1:0]         run_q;
  logic [SPAN_MAX:1]                    frozen_q;
  logic [SPAN_MAX:1]                    info_q;
  logic [SPAN_MAX:1]                    spc_q;
  logic [SPAN_MAX:1][RUN_W-1:0]         pos;
  logic [SPAN_MAX:1]                    block_done;
  logic                                 walked_rate0;
  logic                                 walked_rate1;
  logic                                 walked_rep;
  logic                                 walked_spc;
  logic                                 leaf_frozen;
  logic                                 leaf_info;

  assign pop         = op_valid_o && op_pop_i;
  assign pop_leaf    = pop && (op_o.kind == OP_LEAF);
  assign leaf_frozen = (op_o.leaf_type == LEAF_FROZEN);
  assign leaf_info   = (op_o.leaf_type == LEAF_INFO);

  always_comb begin
    walked_rate0 = 1'b0;
    walked_rate1 = 1'b0;
    walked_rep   = 1'b0;
    walked_spc   = 1'b0;
    for (int unsigned span = 1; span <= SPAN_MAX; span++) begin
      pos[span]        = RUN_W'(op_o.leaf) & ((RUN_W'(1) << span) - RUN_W'(1));
      block_done[span] = pop_leaf && (pos[span] == (RUN_W'(1) << span) - RUN_W'(1)) && (run_q[span] == pos[span]);
      if (block_done[span] && frozen_q[span] && leaf_frozen) walked_rate0 = 1'b1;
      if (block_done[span] && info_q[span] && leaf_info) walked_rate1 = 1'b1;
      if (block_done[span] && frozen_q[span] && leaf_info) walked_rep = 1'b1;
      if (block_done[span] && (span >= 2) && spc_q[span] && leaf_info) walked_spc = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q    <= {SPAN_MAX{RUN_BROKEN}};
      frozen_q <= '0;
      info_q   <= '0;
      spc_q    <= '0;
    end else if (start_i) begin
      run_q <= {SPAN_MAX{RUN_BROKEN}};
    end else if (pop_leaf) begin
      for (int unsigned span = 1; span <= SPAN_MAX; span++) begin
        if (pos[span] == '0) begin
          run_q[span]    <= RUN_W'(1);
          frozen_q[span] <= leaf_frozen;
          info_q[span]   <= leaf_info;
          spc_q[span]    <= leaf_frozen;
        end else if (run_q[span] == pos[span]) begin
          run_q[span]    <= run_q[span] + RUN_W'(1);
          frozen_q[span] <= frozen_q[span] && leaf_frozen;
          info_q[span]   <= info_q[span] && leaf_info;
          spc_q[span]    <= spc_q[span] && leaf_info;
        end else begin
          run_q[span] <= RUN_BROKEN;
        end
      end
    end else if (pop && (op_o.kind inside {OP_RATE0, OP_RATE1, OP_REP, OP_SPC})) begin
      run_q <= {SPAN_MAX{RUN_BROKEN}};
    end
  end

  // code lengths at job start
  `GW_COVER(n_32, start_i && (start_n_log2_o == NLOG_W'(5)), clk_i, rst_ni)
  `GW_COVER(n_64, start_i && (start_n_log2_o == NLOG_W'(6)), clk_i, rst_ni)
  `GW_COVER(n_128, start_i && (start_n_log2_o == NLOG_W'(7)), clk_i, rst_ni)
  `GW_COVER(n_256, start_i && (start_n_log2_o == NLOG_W'(8)), clk_i, rst_ni)
  `GW_COVER(n_512, start_i && (start_n_log2_o == NLOG_W'(9)), clk_i, rst_ni)
  `GW_COVER(n_1024, start_i && (start_n_log2_o == NLOG_W'(10)), clk_i, rst_ni)

  // node types
  `GW_COVER(rate0_shortcut, pop && (op_o.kind == OP_RATE0), clk_i, rst_ni)
  `GW_COVER(rate1_shortcut, pop && (op_o.kind == OP_RATE1), clk_i, rst_ni)
  `GW_COVER(rep_shortcut, pop && (op_o.kind == OP_REP), clk_i, rst_ni)
  `GW_COVER(spc_shortcut, pop && (op_o.kind == OP_SPC), clk_i, rst_ni)
  `GW_COVER(rate0_walked, walked_rate0, clk_i, rst_ni)
  `GW_COVER(rate1_walked, walked_rate1, clk_i, rst_ni)
  `GW_COVER(rep_walked, walked_rep, clk_i, rst_ni)
  `GW_COVER(spc_walked, walked_spc, clk_i, rst_ni)

endmodule

// ----------------------------------------------------------------------------
// SPC nodes at the path manager
// ----------------------------------------------------------------------------

// The SPC entry reaches the path manager as a Rate-0 step without rotation,
// with the parity charge of each slot in pen0. A slot's x_p is tracked as
// flipped from an entry charge until a survivor takes bit 1, copied with the
// survivor map. A node whose alpha_p is zero has no charge and is never
// counted as flipped, since its two penalties are equal.
module gw_cover_path #(
    parameter int unsigned LMAX = 8
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                start_i,
    input gw_pkg::core_job_t                   job_i,
    input logic                                evt_valid_i,
    input gw_pkg::dec_evt_t                    evt_i,
    input logic [LMAX-1:0][gw_pkg::PM_W-1:0]   pen0_i,
    input logic                                surv_valid_o,
    input gw_pkg::surv_t [LMAX-1:0]            surv_o,
    input logic [LMAX-1:0]                     inf_o
);

  import gw_pkg::*;


  localparam int unsigned PAGE_W = (LMAX > 1) ? $clog2(LMAX) : 1;

  logic [LIST_W-1:0] list_q;
  logic            spc_fork_q;
  logic [LMAX-1:0] flip_q;
  logic [LMAX-1:0] bit_one_q;
  logic            spc_entry;
  logic            spc_fork;
  logic            spc_first;
  logic [LMAX-1:0] live;
  logic [LMAX-1:0] entry_flip;

  assign spc_entry = evt_valid_i && (evt_i.kind == DEC_RATE0) && (evt_i.rotate == '0);
  assign spc_fork  = evt_valid_i && (evt_i.kind == DEC_FORK) && evt_i.spc;
  assign spc_first = spc_fork && evt_i.node_first;

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_slot
    assign live[slot]       = !inf_o[slot] && (LIST_W'(slot) < list_q);
    assign entry_flip[slot] = live[slot] && (pen0_i[slot] != '0);
  end

  // list size, kind of the last fork, and x_p state per slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q     <= LIST_W'(1);
      spc_fork_q <= 1'b0;
      flip_q     <= '0;
      bit_one_q  <= '0;
    end else begin
      bit_one_q <= '0;
      if (start_i) list_q <= job_i.list_size;
      if (evt_valid_i && (evt_i.kind == DEC_FORK)) spc_fork_q <= evt_i.spc;
      if (spc_entry) begin
        flip_q <= entry_flip;
      end else if (surv_valid_o && spc_fork_q) begin
        for (int unsigned slot = 0; slot < LMAX; slot++) begin
          flip_q[slot]    <= flip_q[PAGE_W'(surv_o[slot].parent)] ^ surv_o[slot].bit_value;
          bit_one_q[slot] <= surv_o[slot].bit_value;
        end
      end
    end
  end

  // list size classes at the first fork of a node
  `GW_COVER(spc_list_1, spc_first && (list_q == LIST_W'(1)), clk_i, rst_ni)
  `GW_COVER(spc_list_2, spc_first && (list_q == LIST_W'(2)), clk_i, rst_ni)
  `GW_COVER(spc_list_3_4, spc_first && (list_q inside {LIST_W'(3), LIST_W'(4)}), clk_i, rst_ni)
  `GW_COVER(spc_list_5_8, spc_first && (list_q inside {[LIST_W'(5) : LIST_W'(8)]}), clk_i, rst_ni)
  if (LMAX >= 16) begin : g_spc_list_16
    `GW_COVER(spc_list_9_16, spc_first && (list_q inside {[LIST_W'(9) : LIST_W'(16)]}), clk_i, rst_ni)
  end

  // x_p flipped at entry, by a fork, and before a fork
  `GW_COVER(spc_entry_flip, spc_entry && (entry_flip != '0), clk_i, rst_ni)
  `GW_COVER(spc_fork_flip, (bit_one_q & ~inf_o) != '0, clk_i, rst_ni)
  `GW_COVER(spc_fork_minus, spc_fork && ((flip_q & live) != '0), clk_i, rst_ni)

endmodule

// ----------------------------------------------------------------------------
// Path sorter ties and infinite candidates
// ----------------------------------------------------------------------------

// A tie decides survival when one candidate of an equal-metric pair is kept
// and the other one is dropped, so the tie rule alone chose between them.
// Candidates of slots beyond the list size are not live, like infinite ones.
module gw_cover_sort #(
    parameter int unsigned LMAX = 8
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   valid_i,
    input logic [gw_pkg::LIST_W-1:0]              list_size_i,
    input logic [2*LMAX-1:0]                      cand_inf_i,
    input logic [2*LMAX-1:0][gw_pkg::PM_W-1:0]    cand_pm_i
);

  import gw_pkg::*;


  localparam int unsigned CANDS = 2 * LMAX;

  logic [CANDS-1:0]                  live;
  logic [CANDS-1:0]                  in_list;
  logic [CANDS-1:0][$clog2(CANDS):0] rank;
  logic [$clog2(CANDS):0]            live_count;
  logic                              tie_metric;
  logic                              tie_parent;
  logic                              tie_bit;
  logic                              inf_not_above;

  always_comb begin
    live_count = '0;
    for (int unsigned cand = 0; cand < CANDS; cand++) begin
      in_list[cand] = (cand >> 1) < 32'(list_size_i);
      live[cand]    = !cand_inf_i[cand] && in_list[cand];
      live_count    = live_count + ($clog2(CANDS) + 1)'(live[cand]);
    end
    for (int unsigned cand = 0; cand < CANDS; cand++) begin
      rank[cand] = '0;
      for (int unsigned other = 0; other < CANDS; other++) begin
        if (live[other] && ((cand_pm_i[other] < cand_pm_i[cand]) ||
                            ((cand_pm_i[other] == cand_pm_i[cand]) && (other < cand)))) begin
          rank[cand] = rank[cand] + 1'b1;
        end
      end
    end

    tie_metric    = 1'b0;
    tie_parent    = 1'b0;
    tie_bit       = 1'b0;
    inf_not_above = 1'b0;
    for (int unsigned first = 0; first < CANDS; first++) begin
      for (int unsigned second = first + 1; second < CANDS; second++) begin
        if (live[first] && live[second] && (cand_pm_i[first] == cand_pm_i[second])) begin
          tie_metric = 1'b1;
          if ((32'(rank[first]) < 32'(list_size_i)) && (32'(rank[second]) >= 32'(list_size_i))) begin
            if ((first >> 1) == (second >> 1)) tie_bit = 1'b1;
            else tie_parent = 1'b1;
          end
        end
      end
    end

    // an infinite candidate of the list whose metric does not exceed a live one
    for (int unsigned cand = 0; cand < CANDS; cand++) begin
      for (int unsigned other = 0; other < CANDS; other++) begin
        if (in_list[cand] && cand_inf_i[cand] && live[other] && (cand_pm_i[cand] <= cand_pm_i[other])) begin
          inf_not_above = 1'b1;
        end
      end
    end
  end

  `GW_COVER(tie_on_metric, valid_i && tie_metric, clk_i, rst_ni)
  `GW_COVER(tie_decided_by_parent, valid_i && tie_parent, clk_i, rst_ni)
  `GW_COVER(tie_decided_by_bit, valid_i && tie_bit, clk_i, rst_ni)

  // 32-to-16 sort
  if (LMAX >= 16) begin : g_list_16
    logic full_list;
    logic some_inf;

    assign full_list = valid_i && (list_size_i == LIST_W'(16));
    assign some_inf  = (cand_inf_i != '0);

    // ties among 32 candidates
    `GW_COVER(tie_on_metric_l16, full_list && tie_metric, clk_i, rst_ni)
    `GW_COVER(tie_decided_by_parent_l16, full_list && tie_parent, clk_i, rst_ni)
    `GW_COVER(tie_decided_by_bit_l16, full_list && tie_bit, clk_i, rst_ni)

    // infinite candidates kept, dropped, or none
    `GW_COVER(inf_kept_l16, full_list && (32'(live_count) < 32'd16), clk_i, rst_ni)
    `GW_COVER(inf_dropped_l16, full_list && some_inf && (32'(live_count) >= 32'd16), clk_i, rst_ni)
    `GW_COVER(inf_none_l16, full_list && !some_inf, clk_i, rst_ni)
    `GW_COVER(inf_metric_not_above_l16, full_list && inf_not_above, clk_i, rst_ni)

    // list sizes 9 to 15, with candidates beyond the list
    `GW_COVER(list_9_15_l16, valid_i && (list_size_i inside {[LIST_W'(9) : LIST_W'(15)]}), clk_i, rst_ni)
  end

endmodule

// ----------------------------------------------------------------------------
// Scheduler pool
// ----------------------------------------------------------------------------

// The list field 0 of a decode descriptor is refused where LMAX is below 16
// and starts a core at L = 16 where it is 16.
module gw_cover_sched #(
    parameter int unsigned NUM_CORES = 2
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  desc_valid_i,
    input logic                                  desc_ready_o,
    input gw_pkg::desc_entry_t                   desc_i,
    input logic [4:0]                            pool_count_o,
    input logic [NUM_CORES-1:0]                  core_start_o,
    input gw_pkg::core_job_t [NUM_CORES-1:0]     core_job_o
);

  import gw_pkg::*;


  logic                 field_0;
  logic [NUM_CORES-1:0] start_16;

  assign field_0 = desc_valid_i && desc_ready_o && !is_encode(desc_i.desc.job_type) &&
                   (desc_i.desc.list_size == 4'd0);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    assign start_16[core] = core_start_o[core] && (core_job_o[core].list_size == LIST_W'(16));
  end

  `GW_COVER(pool_full, pool_count_o == 5'(POOL_SIZE), clk_i, rst_ni)

  // list field 0
  `GW_COVER(list_field_0, field_0, clk_i, rst_ni)
  if (gw_cfg_pkg::LMAX >= 16) begin : g_list_16
    `GW_COVER(list_field_0_as_16, start_16 != '0, clk_i, rst_ni)
  end

endmodule

// ----------------------------------------------------------------------------
// Placement of new jobs at three cores
// ----------------------------------------------------------------------------

// The ranks are worked out again here from the dispatch inputs. A point
// names the first rank in which the chosen core differs from another
// usable core, and a tie point a usable core above it that no rank told
// apart. The state codes come in as parameters from the bind, because the
// layout build has no scheduler package and still compiles this file.
module gw_cover_place #(
    parameter  int unsigned             NUM_CORES     = 2,
    parameter  int unsigned             HALF_STATE_W  = 2,
    parameter  int unsigned             SLOT_STATE_W  = 3,
    parameter  logic [HALF_STATE_W-1:0] HALF_FREE     = '0,
    parameter  logic [SLOT_STATE_W-1:0] SLOT_FREE     = '0,
    parameter  logic [SLOT_STATE_W-1:0] SLOT_ALLOC    = '0,
    parameter  logic [SLOT_STATE_W-1:0] SLOT_BUILDING = '0,
    parameter  logic [SLOT_STATE_W-1:0] SLOT_BUILT    = '0,
    localparam int unsigned             NUM_HALF      = NUM_CORES * gw_pkg::HALVES,
    localparam int unsigned             NUM_SLOT      = NUM_CORES * gw_pkg::JOB_SLOTS + 1,
    localparam int unsigned             NUM_UNITS     = NUM_CORES + 1
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic [ NUM_HALF-1:0][   HALF_STATE_W-1:0] half_state_i,
    input logic [ NUM_SLOT-1:0][   SLOT_STATE_W-1:0] slot_state_i,
    input logic [NUM_UNITS-1:0]                      unit_free_valid_i,
    input logic [NUM_UNITS-1:0][gw_pkg::CYCLE_W-1:0] unit_free_time_i,
    input logic                                      half_alloc_o,
    input logic [gw_pkg::CORE_W-1:0]                 alloc_core_i
);

  import gw_pkg::*;

  if (NUM_CORES == 3) begin : g_core3

    logic [NUM_CORES-1:0] usable;
    logic [NUM_CORES-1:0] waiting;
    logic [NUM_CORES-1:0] free_now;
    logic [NUM_CORES-1:0] chosen;
    logic [NUM_CORES-1:0] beat_free_now;
    logic [NUM_CORES-1:0] beat_waiting;
    logic [NUM_CORES-1:0] beat_finish;
    logic [NUM_CORES-1:0] tie_finish;
    logic [NUM_CORES-1:0] tie_free_now;

    // core states
    always_comb begin
      for (int c = 0; c < NUM_CORES; c++) begin
        logic half_free;
        logic slot_free;
        half_free  = 1'b0;
        slot_free  = 1'b0;
        waiting[c] = 1'b0;
        for (int k = 0; k < HALVES; k++) begin
          if (half_state_i[c*HALVES+k] == HALF_FREE) half_free = 1'b1;
        end
        for (int k = 0; k < JOB_SLOTS; k++) begin
          if (slot_state_i[c*JOB_SLOTS+k] == SLOT_FREE) slot_free = 1'b1;
          if (slot_state_i[c*JOB_SLOTS+k] inside {SLOT_ALLOC, SLOT_BUILDING, SLOT_BUILT}) begin
            waiting[c] = 1'b1;
          end
        end
        usable[c]   = half_free && slot_free;
        free_now[c] = !unit_free_valid_i[c] && !waiting[c];
        chosen[c]   = half_alloc_o && (alloc_core_i == CORE_W'(c));
      end
    end

    // the chosen core against each other usable core
    always_comb begin
      beat_free_now = '0;
      beat_waiting  = '0;
      beat_finish   = '0;
      tie_finish    = '0;
      tie_free_now  = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int o = 0; o < NUM_CORES; o++) begin
          if (chosen[c] && usable[o] && (o != c)) begin
            if (free_now[c] && !free_now[o]) begin
              beat_free_now[c] = 1'b1;
            end else if (!free_now[c] && !free_now[o] && !waiting[c] && waiting[o]) begin
              beat_waiting[c] = 1'b1;
            end else if (!free_now[c] && !free_now[o] && !waiting[c] && !waiting[o]) begin
              if (cycle_after(unit_free_time_i[o], unit_free_time_i[c])) beat_finish[c] = 1'b1;
              if ((o > c) && (unit_free_time_i[o] == unit_free_time_i[c])) tie_finish[c] = 1'b1;
            end else if ((o > c) && free_now[c] && free_now[o]) begin
              tie_free_now[c] = 1'b1;
            end
          end
        end
      end
    end

    // ranks and ties
    `GW_COVER(place_rank_free_now, beat_free_now != '0, clk_i, rst_ni)
    `GW_COVER(place_rank_finish, beat_finish != '0, clk_i, rst_ni)
    `GW_COVER(place_rank_waiting, beat_waiting != '0, clk_i, rst_ni)
    `GW_COVER(place_tie_finish, tie_finish != '0, clk_i, rst_ni)
    `GW_COVER(place_tie_free_now, tie_free_now != '0, clk_i, rst_ni)

  end

endmodule

// ----------------------------------------------------------------------------
// Results of three cores at the result writer
// ----------------------------------------------------------------------------

// A context is ready when its record, payload and finish are all in, as the
// writer sees it. Contexts are numbered {core, slot}.
module gw_cover_result_meet #(
    parameter  int unsigned NUM_CORES = 2,
    localparam int unsigned NUM_CTX   = NUM_CORES * gw_pkg::JOB_SLOTS
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [NUM_CTX-1:0] ctx_ready_i
);

  if (NUM_CORES == 3) begin : g_core3
    logic [NUM_CORES-1:0] core_ready;

    for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
      assign core_ready[core] = |ctx_ready_i[core*gw_pkg::JOB_SLOTS+:gw_pkg::JOB_SLOTS];
    end

    `GW_COVER(results_three_cores, core_ready == '1, clk_i, rst_ni)
  end

endmodule

// ----------------------------------------------------------------------------
// Age order of the result writer
// ----------------------------------------------------------------------------

// Sources are numbered as in the writer: core contexts by {core, slot}, then
// the encoder, then the reject entries. The age of a source is kept here on
// its own rather than read from the writer's age matrix.
module gw_cover_result_age #(
    parameter  int unsigned NUM_CORES  = 2,
    parameter  int unsigned NUM_REJ    = 1,
    parameter  int unsigned WAIT_BOUND = 8,
    localparam int unsigned NUM_CTX    = NUM_CORES * gw_pkg::JOB_SLOTS,
    localparam int unsigned NUM_SRC    = NUM_CTX + 1 + NUM_REJ,
    localparam int unsigned SRC_W      = $clog2(NUM_SRC)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [NUM_SRC-1:0]       ready_i,
    input logic                     pick_load_i,
    input logic [  SRC_W-1:0]       pick_i,
    input logic [NUM_SRC-1:0][31:0] wait_count_i
);

  localparam int unsigned SRC_ENC = NUM_CTX;

  logic [NUM_SRC-1:0]              ready_q;
  logic [NUM_SRC-1:0][NUM_SRC-1:0] older;
  logic [NUM_SRC-1:0][NUM_SRC-1:0] older_q;
  logic                            older_than_lower;
  logic                            enc_before_core;
  logic                            rej_before_core;
  logic                            wait_half;

  // older[i][j]: source i turned ready in an earlier cycle than source j
  always_comb begin
    for (int i = 0; i < NUM_SRC; i++) begin
      for (int j = 0; j < NUM_SRC; j++) begin
        older[i][j] = ready_i[i] && ready_i[j] && (older_q[i][j] || (ready_q[i] && !ready_q[j]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      older_q <= '0;
    end else begin
      ready_q <= ready_i;
      older_q <= older;
    end
  end

  always_comb begin
    older_than_lower = 1'b0;
    enc_before_core  = 1'b0;
    rej_before_core  = 1'b0;
    wait_half        = 1'b0;
    for (int j = 0; j < NUM_SRC; j++) begin
      if (pick_load_i && (32'(j) < 32'(pick_i)) && older[pick_i][j]) older_than_lower = 1'b1;
      if (pick_load_i && (j < NUM_CTX) && older[pick_i][j]) begin
        if (32'(pick_i) == SRC_ENC) enc_before_core = 1'b1;
        if (32'(pick_i) > SRC_ENC) rej_before_core = 1'b1;
      end
      if (ready_i[j] && (2 * wait_count_i[j] >= WAIT_BOUND)) wait_half = 1'b1;
    end
  end

  // age order under back-pressure
  `GW_COVER(record_older_than_lower_first, older_than_lower, clk_i, rst_ni)
  `GW_COVER(enc_record_before_later_core, enc_before_core, clk_i, rst_ni)
  `GW_COVER(reject_record_before_later_core, rej_before_core, clk_i, rst_ni)
  `GW_COVER(wait_count_half_bound, wait_half, clk_i, rst_ni)

endmodule

// ----------------------------------------------------------------------------
// Completion ring
// ----------------------------------------------------------------------------

module gw_cover_result (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [gw_pkg::RING_IDX_W-1:0]   cpl_size_i,
    input logic [gw_pkg::RING_IDX_W-1:0]   cpl_cons_i,
    input logic [gw_pkg::RING_IDX_W-1:0]   cpl_prod_o
);

  import gw_pkg::*;


  logic [RING_IDX_W-1:0] mask;
  logic [RING_IDX_W-1:0] prod_q;

  assign mask = cpl_size_i - RING_IDX_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prod_q <= '0;
    else prod_q <= cpl_prod_o;
  end

  `GW_COVER(cpl_ring_full,
            (cpl_size_i != '0) && (((cpl_prod_o + RING_IDX_W'(1)) & mask) == cpl_cons_i), clk_i, rst_ni)
  `GW_COVER(cpl_ring_wrap, (prod_q != '0) && (cpl_prod_o == '0), clk_i, rst_ni)

endmodule

// ----------------------------------------------------------------------------
// Descriptor rings
// ----------------------------------------------------------------------------

module gw_cover_fetch (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic [gw_pkg::NUM_RINGS-1:0][gw_pkg::RING_IDX_W-1:0]  ring_cons_o
);

  import gw_pkg::*;


  logic [NUM_RINGS-1:0][RING_IDX_W-1:0] cons_q;
  logic [NUM_RINGS-1:0]                 wrap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cons_q <= '0;
    else cons_q <= ring_cons_o;
  end

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    assign wrap[ring] = (cons_q[ring] != '0) && (ring_cons_o[ring] == '0);
  end

  `GW_COVER(desc_ring_wrap, wrap != '0, clk_i, rst_ni)

endmodule

// ----------------------------------------------------------------------------
// Gate enables of the decoder core
// ----------------------------------------------------------------------------

// An attempt runs from the cycle after its start until busy_i falls or the
// next start comes. The start writes every slot, so the start cycle is left
// out of both kinds of point.
`define GW_COVER_GATE(kind, width, enable) \
  if (width > 0) begin : g_``kind \
    logic [width-1:0] en_q; \
    logic [width-1:0] low_q; \
    always_ff @(posedge clk_i or negedge rst_ni) begin \
      if (!rst_ni) begin \
        en_q  <= '0; \
        low_q <= '0; \
      end else begin \
        en_q <= enable[width-1:0]; \
        if (start_i) low_q <= '1; \
        else if (running) low_q <= low_q & ~enable[width-1:0]; \
      end \
    end \
    `GW_COVER(kind``_gate_rise, running && ((enable[width-1:0] & ~en_q) != '0), clk_i, rst_ni) \
    `GW_COVER(kind``_gate_low_job, finish && (low_q != '0), clk_i, rst_ni) \
  end

// One instance is bound into each unit that owns enables, and a kind whose
// width is 0 has no points there. A unit without a busy output ties busy_i
// high, so its attempt ends at the next start.
module gw_cover_gate #(
    parameter int unsigned SCL_W    = 0,
    parameter int unsigned XBAR_W   = 0,
    parameter int unsigned PATH_W   = 0,
    parameter int unsigned SELECT_W = 0
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      start_i,
    input logic                                      busy_i,
    input logic [  ((SCL_W > 0) ? SCL_W : 1) - 1:0] scl_en_i,
    input logic [ ((XBAR_W > 0) ? XBAR_W : 1) - 1:0] xbar_en_i,
    input logic [ ((PATH_W > 0) ? PATH_W : 1) - 1:0] path_en_i,
    input logic [((SELECT_W > 0) ? SELECT_W : 1) - 1:0] select_en_i
);

  logic started_q;
  logic running;
  logic finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) started_q <= 1'b0;
    else if (start_i) started_q <= 1'b1;
    else if (!busy_i) started_q <= 1'b0;
  end

  assign running = started_q && busy_i && !start_i;
  assign finish  = started_q && (!busy_i || start_i);

  // banks of gw_scl, gw_path and gw_select, and crossbar lane groups
  `GW_COVER_GATE(scl, SCL_W, scl_en_i)
  `GW_COVER_GATE(xbar, XBAR_W, xbar_en_i)
  `GW_COVER_GATE(path, PATH_W, path_en_i)
  `GW_COVER_GATE(select, SELECT_W, select_en_i)

endmodule

// ----------------------------------------------------------------------------
// Gate enables of gw_scl and its stage registers
// ----------------------------------------------------------------------------

// The stage register enables are made again here from the write port of
// gw_scl_regs, which has no start input. Stages 0 to 2 share gate 0 and
// stage k above them has gate k - 2, as in gw_scl_regs.
module gw_cover_gate_scl #(
    parameter int unsigned LMAX    = 8,
    parameter int unsigned NUM_REG = 7,
    parameter int unsigned OWN_W   = 1,
    parameter int unsigned XBAR_W  = 1
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 start_i,
    input logic                                 busy_i,
    input logic [                  OWN_W-1:0]   own_en_i,
    input logic [                 XBAR_W-1:0]   xbar_en_i,
    input logic                                 regs_wr_valid_i,
    input logic [       gw_pkg::NLOG_W-1:0]     regs_wr_stage_i,
    input logic [                   LMAX-1:0]   slot_en_i
);

  localparam int unsigned GATES = NUM_REG - 2;

  logic [GATES-1:0][LMAX-1:0] regs_en;

  always_comb begin
    regs_en = '0;
    for (int unsigned stage = 0; stage < NUM_REG; stage++) begin
      if (regs_wr_valid_i && (regs_wr_stage_i == gw_pkg::NLOG_W'(stage))) begin
        regs_en[(stage < 3) ? 0 : stage - 2] |= slot_en_i;
      end
    end
  end

  gw_cover_gate #(
      .SCL_W (OWN_W + GATES * LMAX),
      .XBAR_W(XBAR_W)
  ) u_gate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_i),
      .busy_i     (busy_i),
      .scl_en_i   ({own_en_i, regs_en}),
      .xbar_en_i  (xbar_en_i),
      .path_en_i  (1'b0),
      .select_en_i(1'b0)
  );

endmodule

// ----------------------------------------------------------------------------
// CTRL bit 5 during a decode
// ----------------------------------------------------------------------------

module gw_cover_clk_on #(
    parameter int unsigned NUM_CORES = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clk_on_i,
    input logic [NUM_CORES-1:0] core_busy_i
);

  logic clk_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) clk_on_q <= 1'b0;
    else clk_on_q <= clk_on_i;
  end

  `GW_COVER(clk_on_set_in_job, clk_on_i && !clk_on_q && (core_busy_i != '0), clk_i, rst_ni)
  `GW_COVER(clk_on_cleared_in_job, !clk_on_i && clk_on_q && (core_busy_i != '0), clk_i, rst_ni)

endmodule

// ----------------------------------------------------------------------------
// Top-level ports: memory errors and reset in mid-transfer
// ----------------------------------------------------------------------------

// The reset points run without a disable. They fire in the first cycle with
// rst_ni low, on the transfer state left by the cycle before.
module gw_cover_top (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           m_axi_awvalid_o,
    input logic                           m_axi_awready_i,
    input logic                           m_axi_wlast_o,
    input logic                           m_axi_wvalid_o,
    input logic                           m_axi_wready_i,
    input logic [gw_pkg::MEM_ID_W-1:0]    m_axi_bid_i,
    input logic [1:0]                     m_axi_bresp_i,
    input logic                           m_axi_bvalid_i,
    input logic                           m_axi_bready_o,
    input logic [gw_pkg::MEM_ID_W-1:0]    m_axi_rid_i,
    input logic [1:0]                     m_axi_rresp_i,
    input logic                           m_axi_rlast_i,
    input logic                           m_axi_rvalid_i,
    input logic                           m_axi_rready_o,
    input logic                           s_axis_tlast_i,
    input logic                           s_axis_tvalid_i,
    input logic                           s_axis_tready_o
);

  import gw_pkg::*;


  localparam int unsigned IDS = 1 << MEM_ID_W;

  logic            r_beat;
  logic            w_beat;
  logic            b_take;
  logic            s_beat;
  logic            r_err;
  logic            b_err;
  logic [IDS-1:0]  r_open_q = '0;
  logic            w_open_q = 1'b0;
  logic            s_open_q = 1'b0;
  logic            rst_q = 1'b0;
  logic            reset_edge;

  assign r_beat     = m_axi_rvalid_i && m_axi_rready_o;
  assign w_beat     = m_axi_wvalid_o && m_axi_wready_i;
  assign b_take     = m_axi_bvalid_i && m_axi_bready_o;
  assign s_beat     = s_axis_tvalid_i && s_axis_tready_o;
  assign r_err      = r_beat && m_axi_rresp_i[1];
  assign b_err      = b_take && m_axi_bresp_i[1];
  assign reset_edge = !rst_ni && rst_q;

  // bursts and segments that have started and not ended
  always_ff @(posedge clk_i) begin
    rst_q <= rst_ni;
    if (!rst_ni) begin
      r_open_q <= '0;
      w_open_q <= 1'b0;
      s_open_q <= 1'b0;
    end else begin
      if (r_beat) r_open_q[m_axi_rid_i] <= !m_axi_rlast_i;
      if (w_beat) w_open_q <= !m_axi_wlast_o;
      if (s_beat) s_open_q <= !s_axis_tlast_i;
    end
  end

  // memory error per requester and channel
  `GW_COVER(mem_err_desc_read, r_err && (m_axi_rid_i == MEM_ID_W'(REQ_DESC)), clk_i, rst_ni)
  `GW_COVER(mem_err_intake_read, r_err && (m_axi_rid_i == MEM_ID_W'(REQ_INTAKE)), clk_i, rst_ni)
  `GW_COVER(mem_err_intake_write, b_err && (m_axi_bid_i == MEM_ID_W'(REQ_INTAKE)), clk_i, rst_ni)
  `GW_COVER(mem_err_recovery_read, r_err && (m_axi_rid_i == MEM_ID_W'(REQ_REC)), clk_i, rst_ni)
  `GW_COVER(mem_err_enc_read, r_err && (m_axi_rid_i == MEM_ID_W'(REQ_ENC)), clk_i, rst_ni)
  `GW_COVER(mem_err_enc_write, b_err && (m_axi_bid_i == MEM_ID_W'(REQ_ENC)), clk_i, rst_ni)
  `GW_COVER(mem_err_result_write, b_err && (m_axi_bid_i == MEM_ID_W'(REQ_RESULT)), clk_i, rst_ni)

  // reset in mid-transfer
  reset_in_read_burst : cover property (@(posedge clk_i) reset_edge && (r_open_q != '0));
  reset_in_write_burst : cover property (@(posedge clk_i) reset_edge && w_open_q);
  reset_in_stream_segment : cover property (@(posedge clk_i) reset_edge && s_open_q);

endmodule
