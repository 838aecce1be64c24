// ============================================================================
// gw_result.sv : Result records, completion ring and interrupt
// ============================================================================

`include "gw_assert.svh"

module gw_result
  import gw_pkg::*;
  import gw_result_pkg::*;
#(
    parameter int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    parameter int unsigned REJ_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [gw_pkg::CYCLE_W-1:0] cycle_count_i,
    input logic slot_strobe_i,
    input logic job_valid_i,
    output logic job_ready_o,
    input gw_pkg::res_job_t job_i,
    output logic rej_free_o,
    output logic [NUM_CORES*gw_pkg::JOB_SLOTS-1:0] ctx_free_o,
    output logic enc_free_o,

    // decoder cores
    input logic [NUM_CORES-1:0] core_done_i,
    input logic [NUM_CORES-1:0] core_res_valid_i,
    output logic [NUM_CORES-1:0] core_res_ready_o,
    input gw_pkg::core_res_t [NUM_CORES-1:0] core_res_i,
    input logic [NUM_CORES-1:0] core_pay_valid_i,
    output logic [NUM_CORES-1:0] core_pay_ready_o,
    input logic [NUM_CORES-1:0][gw_pkg::MEM_DATA_W-1:0] core_pay_data_i,
    input logic [NUM_CORES-1:0] core_pay_last_i,

    // encoder
    input logic enc_done_i,
    input logic enc_res_valid_i,
    output logic enc_res_ready_o,
    input gw_pkg::enc_res_t enc_res_i,

    // completion ring and interrupt
    input logic [gw_pkg::ADDR_W-1:0] cpl_addr_i,
    input logic [gw_pkg::RING_IDX_W-1:0] cpl_size_i,
    input logic [gw_pkg::RING_IDX_W-1:0] cpl_cons_i,
    output logic [gw_pkg::RING_IDX_W-1:0] cpl_prod_o,
    input logic [1:0] irq_mask_i,
    input logic [7:0] irq_coalesce_i,
    input logic [1:0] irq_clear_i,
    output logic [1:0] irq_status_o,
    output logic irq_o,

    // memory
    output logic mem_aw_valid_o,
    input logic mem_aw_ready_i,
    output gw_pkg::mem_cmd_t mem_aw_o,
    output logic mem_w_valid_o,
    input logic mem_w_ready_i,
    output gw_pkg::mem_wdata_t mem_w_o,
    input logic mem_b_valid_i,
    output logic mem_b_ready_o,
    input logic [1:0] mem_b_resp_i,
    output gw_pkg::res_events_t events_o,
    output logic [gw_pkg::NUM_ERR-1:0] err_o,
    output logic [gw_pkg::ADDR_W-1:0] err_addr_o,

    // host
    input  logic irq_err_set_i,
    output logic idle_o
);

  localparam int unsigned NUM_CTX = NUM_CORES * JOB_SLOTS;
  localparam int unsigned CTX_W = $clog2(NUM_CTX);
  localparam int unsigned PAY_BEATS = gw_cfg_pkg::NMAX_DEC / MEM_DATA_W;
  localparam int unsigned PBEAT_W = $clog2(PAY_BEATS);
  localparam int unsigned PAY_AW = $clog2(JOB_SLOTS * PAY_BEATS);
  localparam int unsigned NUM_SRC = NUM_CTX + 1 + REJ_DEPTH;
  localparam int unsigned SRC_W = $clog2(NUM_SRC);
  localparam int unsigned SRC_ENC = NUM_CTX;
  localparam int unsigned SRC_REJ = NUM_CTX + 1;
  localparam int unsigned WAIT_BOUND = NUM_SRC;

  localparam int unsigned STEP_W = CYCLES_W + 3;

  typedef logic [CTX_W-1:0] ctx_idx_t;
  typedef logic [SRC_W-1:0] src_idx_t;

  function automatic logic [CYCLE_W-1:0] later(input logic [CYCLE_W-1:0] a,
                                               input logic [CYCLE_W-1:0] b);
    return cycle_after(a, b) ? a : b;
  endfunction

  // A job that ends at attempt k of a finishes (a - k) (D + 4) cycles ahead
  // of its prediction. k follows from the list size the core reports.
  function automatic logic finish_matches(
      input res_job_t job, input logic [CYCLE_W-1:0] ahead, input logic [STEP_W-1:0] step,
      input logic [STEP_W-1:0] step3, input logic [LIST_W-1:0] list_used);
    logic [ATTEMPT_W-1:0] last;
    logic [ATTEMPT_W-1:0] left;
    logic [   STEP_W-1:0] span;
    logic                 known;
    last  = attempt_count(job.first_list, list_used);
    left  = job.attempts - last;
    known = (last <= job.attempts);
    case (left)
      ATTEMPT_W'(0): span = '0;
      ATTEMPT_W'(1): span = step;
      ATTEMPT_W'(2): span = step << 1;
      ATTEMPT_W'(3): span = step3;
      ATTEMPT_W'(4): span = step << 2;
      default: begin
        span  = '0;
        known = 1'b0;
      end
    endcase
    return known && (ahead == CYCLE_W'(span));
  endfunction

  // --------------------------------------------------------------------------
  // Context state
  // --------------------------------------------------------------------------

  logic      [  NUM_CTX-1:0]              busy_q;
  logic      [  NUM_CTX-1:0]              done_q;
  logic      [  NUM_CTX-1:0]              head_q;
  logic      [  NUM_CTX-1:0]              pay_q;
  res_job_t  [  NUM_CTX-1:0]              job_q;
  core_res_t [  NUM_CTX-1:0]              res_q;
  logic      [  NUM_CTX-1:0][CYCLE_W-1:0] actual_q;
  logic      [  NUM_CTX-1:0][CYCLE_W-1:0] ahead_q;
  logic      [  NUM_CTX-1:0][ STEP_W-1:0] step_q;
  logic      [  NUM_CTX-1:0][ STEP_W-1:0] step3_q;
  logic      [  NUM_CTX-1:0]              missed_q;
  ctx_idx_t  [  NUM_CTX-1:0]              partner_q;
  ctx_idx_t                               seg1_ctx_q;
  logic      [NUM_CORES-1:0]              first_q;

  logic                                   enc_busy_q;
  logic                                   enc_done_q;
  logic                                   enc_head_q;
  res_job_t                               enc_job_q;
  logic      [  CYCLE_W-1:0]              enc_actual_q;
  status_e                                enc_status_q;

  logic                                   job_valid;
  res_job_t                               job;
  logic      [  NUM_CTX-1:0]              ctx_pending;
  logic                                   enc_pending;
  logic                                   take;
  ctx_idx_t                               admit_ctx;
  logic                                   rej_push;
  logic                                   rej_full;
  logic                                   rej_empty;
  logic      [REJ_DEPTH-1:0]              rej_valid_q;
  res_job_t  [REJ_DEPTH-1:0]              rej_job_q;
  logic      [REJ_DEPTH-1:0]              rej_fill;
  logic      [REJ_DEPTH-1:0]              rej_leave;
  res_job_t                               rej_head;
  logic                                   rej_pop;
  logic                                   rej_free_q;
  logic      [  NUM_CTX-1:0]              release_ctx;
  logic                                   release_enc;
  src_idx_t                               pick;
  logic                                   pick_load;
  logic      [  NUM_CTX-1:0]              pick_ctx;

  logic                                   active_q;

  // Inputs are refused until the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Job records pass a register stage. An admission still in the stage
  // already holds its context.
  gw_result_slice #(
      .NUM_CTX(NUM_CTX)
  ) u_job_slice (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (job_valid_i),
      .in_ready_o   (job_ready_o),
      .in_i         (job_i),
      .out_valid_o  (job_valid),
      .out_o        (job),
      .ctx_pending_o(ctx_pending),
      .enc_pending_o(enc_pending)
  );

  // Records are never held, because the core starts its job without waiting
  // for the admission record. Rejects are sent only against a credit for a
  // reject queue entry, which comes back as the entry leaves.
  assign take      = job_valid;
  assign admit_ctx = ctx_idx_t'({job.core, job.slot});
  assign rej_push  = take && (job.kind == RES_REJECT);

  // A reject takes the lowest entry that was free at the start of the cycle.
  // An entry therefore never leaves and fills in one cycle, so the age order
  // sees every reject enter as a new source.
  always_comb begin
    rej_fill = '0;
    for (int entry = REJ_DEPTH - 1; entry >= 0; entry--) begin
      if (!rej_valid_q[entry]) begin
        rej_fill = '0;
        rej_fill[entry] = rej_push;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rej_valid_q <= '0;
    end else begin
      rej_valid_q <= (rej_valid_q & ~rej_leave) | rej_fill;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < REJ_DEPTH; entry++) begin
      if (rej_fill[entry]) begin
        rej_job_q[entry] <= job;
      end
    end
  end

  assign rej_empty = !(|rej_valid_q);
  assign rej_full  = &rej_valid_q;

  // --------------------------------------------------------------------------
  // Core results
  // --------------------------------------------------------------------------

  // Jobs of one core finish in admission order, so every event goes to the
  // oldest context that still lacks it.
  logic [NUM_CORES-1:0]                 done_slot;
  logic [NUM_CORES-1:0]                 head_slot;
  logic [NUM_CORES-1:0]                 pay_slot;
  logic [NUM_CORES-1:0]                 first_set;
  logic [NUM_CORES-1:0][   PBEAT_W-1:0] pay_count_q;
  logic [NUM_CORES-1:0][MEM_DATA_W-1:0] pay_rdata;
  logic [NUM_CORES-1:0]                 pay_re;
  logic [   PAY_AW-1:0]                 pay_raddr;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    localparam int unsigned CTX0 = core * JOB_SLOTS;
    logic first_ctx;
    logic other_free;

    assign first_ctx = first_q[core];
    assign done_slot[core]  = (busy_q[CTX0 + first_ctx] && !done_q[CTX0 + first_ctx]) ? first_ctx : !first_ctx;
    assign head_slot[core]  = (busy_q[CTX0 + first_ctx] && !head_q[CTX0 + first_ctx]) ? first_ctx : !first_ctx;
    assign pay_slot[core]   = (busy_q[CTX0 + first_ctx] && !pay_q[CTX0 + first_ctx]) ? first_ctx : !first_ctx;

    // a job admitted beside an empty slot is the oldest of its core
    assign other_free = !busy_q[CTX0+!job.slot] || release_ctx[CTX0+!job.slot];
    assign first_set[core] = take && (job.kind == RES_ADMIT_CORE) && (job.core == CORE_W'(core)) &&
                             other_free;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pay_count_q[core] <= '0;
      end else if (core_pay_valid_i[core]) begin
        pay_count_q[core] <= core_pay_last_i[core] ? '0 : pay_count_q[core] + PBEAT_W'(1);
      end
    end

    gw_ram_1r1w #(
        .DEPTH(JOB_SLOTS * PAY_BEATS),
        .WIDTH(MEM_DATA_W)
    ) u_payload (
        .clk_i  (clk_i),
        .we_i   (core_pay_valid_i[core]),
        .waddr_i(PAY_AW'({pay_slot[core], pay_count_q[core]})),
        .wdata_i(core_pay_data_i[core]),
        .re_i   (pay_re[core]),
        .raddr_i(pay_raddr),
        .rdata_o(pay_rdata[core])
    );

    `GW_ASSERT(
        a_done_owner,
        core_done_i[core] |-> (busy_q[CTX0+done_slot[core]] && !done_q[CTX0+done_slot[core]]),
        clk_i, rst_ni)
    `GW_ASSERT(
        a_head_owner,
        core_res_valid_i[core] |-> (busy_q[CTX0+head_slot[core]] && !head_q[CTX0+head_slot[core]]),
        clk_i, rst_ni)
    `GW_ASSERT(a_head_slot, core_res_valid_i[core] |-> (core_res_i[core].slot == head_slot[core]),
               clk_i, rst_ni)
    `GW_ASSERT(
        a_pay_owner,
        core_pay_valid_i[core] |-> (busy_q[CTX0+pay_slot[core]] && !pay_q[CTX0+pay_slot[core]]),
        clk_i, rst_ni)
    `GW_ASSERT(a_pay_length,
               (core_pay_valid_i[core] && !core_pay_last_i[core]) |->
               (32'(pay_count_q[core]) < PAY_BEATS - 1),
               clk_i, rst_ni)
  end

  assign core_res_ready_o = {NUM_CORES{active_q}};
  assign core_pay_ready_o = {NUM_CORES{active_q}};
  assign enc_res_ready_o  = active_q;

  // --------------------------------------------------------------------------
  // Context updates
  // --------------------------------------------------------------------------

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    localparam int unsigned CORE = ctx / JOB_SLOTS;
    localparam logic SLOT = 1'(ctx % JOB_SLOTS);
    logic admit;

    assign admit = take && (job.kind == RES_ADMIT_CORE) && (admit_ctx == ctx_idx_t'(ctx));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[ctx] <= 1'b0;
        done_q[ctx] <= 1'b0;
        head_q[ctx] <= 1'b0;
        pay_q[ctx]  <= 1'b0;
      end else if (admit) begin
        busy_q[ctx] <= 1'b1;
        done_q[ctx] <= 1'b0;
        head_q[ctx] <= 1'b0;
        pay_q[ctx]  <= 1'b0;
      end else if (release_ctx[ctx]) begin
        busy_q[ctx] <= 1'b0;
      end else begin
        if (core_done_i[CORE] && (done_slot[CORE] == SLOT)) begin
          done_q[ctx] <= 1'b1;
        end
        if (core_res_valid_i[CORE] && (head_slot[CORE] == SLOT)) begin
          head_q[ctx] <= 1'b1;
        end
        if (core_pay_valid_i[CORE] && core_pay_last_i[CORE] && (pay_slot[CORE] == SLOT)) begin
          pay_q[ctx] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (admit) begin
        job_q[ctx] <= job;
      end
      if (core_done_i[CORE] && (done_slot[CORE] == SLOT)) begin
        actual_q[ctx] <= cycle_count_i;
        ahead_q[ctx] <= job_q[ctx].predicted_finish - cycle_count_i;
        step_q[ctx] <= STEP_W'(job_q[ctx].cycles) + STEP_W'(COST_TURNAROUND);
        step3_q[ctx]  <= STEP_W'(job_q[ctx].cycles) + (STEP_W'(job_q[ctx].cycles) << 1) +
                         STEP_W'(3 * COST_TURNAROUND);
      end
      if (core_res_valid_i[CORE] && (head_slot[CORE] == SLOT)) begin
        res_q[ctx] <= core_res_i[CORE];
        missed_q[ctx] <= !finish_matches(
            job_q[ctx], ahead_q[ctx], step_q[ctx], step3_q[ctx], core_res_i[CORE].list_used
        );
      end
    end

    `GW_ASSERT_NEVER(a_admit_busy, admit && busy_q[ctx], clk_i, rst_ni)
  end

  // segment pairing and admission order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg1_ctx_q <= '0;
      partner_q  <= '0;
      first_q    <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (release_ctx[core*JOB_SLOTS+int'(first_q[core])]) begin
          first_q[core] <= !first_q[core];
        end
        if (first_set[core]) begin
          first_q[core] <= job.slot;
        end
      end
      if (take && (job.kind == RES_ADMIT_CORE)) begin
        if (job.segmented && !job.seg2) begin
          seg1_ctx_q <= admit_ctx;
        end
        if (job.segmented && job.seg2) begin
          partner_q[admit_ctx]  <= seg1_ctx_q;
          partner_q[seg1_ctx_q] <= admit_ctx;
        end
      end
    end
  end

  // encoder context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_busy_q <= 1'b0;
      enc_done_q <= 1'b0;
      enc_head_q <= 1'b0;
    end else if (take && (job.kind == RES_ADMIT_ENC)) begin
      enc_busy_q <= 1'b1;
      enc_done_q <= 1'b0;
      enc_head_q <= 1'b0;
    end else if (release_enc) begin
      enc_busy_q <= 1'b0;
    end else begin
      if (enc_done_i) begin
        enc_done_q <= 1'b1;
      end
      if (enc_res_valid_i) begin
        enc_head_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && (job.kind == RES_ADMIT_ENC)) begin
      enc_job_q <= job;
    end
    if (enc_done_i) begin
      enc_actual_q <= cycle_count_i;
    end
    if (enc_res_valid_i) begin
      enc_status_q <= enc_res_i.status;
    end
  end

  assign ctx_free_o = ~(busy_q | ctx_pending);
  assign enc_free_o = !enc_busy_q && !enc_pending;

  // --------------------------------------------------------------------------
  // Record assembly
  // --------------------------------------------------------------------------

  logic      [NUM_CTX-1:0] complete;
  logic      [NUM_SRC-1:0] ready;
  logic      [NUM_SRC-1:0] oldest;
  logic                    pick_is_ctx;
  ctx_idx_t                pick_idx;
  logic                    offer_valid_q;
  res_task_t               offer_q;
  logic      [NUM_CTX-1:0] offer_ctx_q;
  logic                    offer_enc_q;
  logic                    in_writer_q;
  logic                    task_ready;
  logic                    task_done;
  res_task_t               build;
  logic                    build_miss;
  logic                    miss_q;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ready
    assign complete[ctx] = busy_q[ctx] && done_q[ctx] && head_q[ctx] && pay_q[ctx];
    assign ready[ctx]    = complete[ctx] &&
                           (!job_q[ctx].segmented || (!job_q[ctx].seg2 && complete[partner_q[ctx]]));
  end

  assign ready[SRC_ENC] = enc_busy_q && enc_done_q && enc_head_q;
  assign ready[SRC_REJ+:REJ_DEPTH] = rej_valid_q;

  // oldest ready record, ties in source order
  gw_result_age #(
      .NUM_SRC(NUM_SRC)
  ) u_age (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ready_i (ready),
      .oldest_o(oldest)
  );

  always_comb begin
    pick     = '0;
    rej_head = '0;
    for (int source = 0; source < NUM_SRC; source++) begin
      if (oldest[source]) begin
        pick = pick | src_idx_t'(source);
      end
    end
    for (int entry = 0; entry < REJ_DEPTH; entry++) begin
      if (oldest[SRC_REJ+entry]) begin
        rej_head = rej_head | rej_job_q[entry];
      end
    end
  end

  assign pick_load   = !offer_valid_q && !in_writer_q && (|ready);
  assign rej_leave   = pick_load ? oldest[SRC_REJ+:REJ_DEPTH] : '0;
  assign rej_pop     = |rej_leave;
  assign pick_is_ctx = (32'(pick) < NUM_CTX);
  assign pick_idx    = pick_is_ctx ? ctx_idx_t'(pick) : '0;

  always_comb begin
    pick_ctx = '0;
    if (pick_is_ctx) begin
      pick_ctx[pick_idx] = 1'b1;
      if (job_q[pick_idx].segmented) begin
        pick_ctx[partner_q[pick_idx]] = 1'b1;
      end
    end
  end

  always_comb begin
    res_job_t                job1;
    res_job_t                job2;
    core_res_t               res1;
    core_res_t               res2;
    logic      [CYCLE_W-1:0] actual1;
    logic      [CYCLE_W-1:0] actual2;
    ctx_idx_t                ctx1;
    ctx_idx_t                ctx2;
    logic                    segmented;

    build      = '0;
    build_miss = 1'b0;
    ctx1       = pick_idx;
    ctx2       = partner_q[ctx1];
    job1       = job_q[ctx1];
    job2       = job_q[ctx2];
    res1       = res_q[ctx1];
    res2       = res_q[ctx2];
    actual1    = actual_q[ctx1];
    actual2    = actual_q[ctx2];
    segmented  = job1.segmented;

    if (pick_is_ctx) begin
      build.record.status           = !segmented ? res1.status :
                                      ((res1.status == ST_OK) && (res2.status == ST_OK)) ? ST_OK : ST_CRC_FAIL;
      build.record.job_type = job1.job_type;
      build.record.core = job1.core[0];
      build.record.core_num = job1.core;
      build.record.rnti_idx = segmented ? 2'd0 : res1.rnti_idx;
      build.record.segmented = segmented;
      build.record.ring = job1.ring;
      build.record.job_id = job1.job_id;
      build.record.predicted_finish = segmented ?
          later(job1.predicted_finish, job2.predicted_finish) : job1.predicted_finish;
      build.record.actual_finish = segmented ? later(actual1, actual2) : actual1;
      build.record.metric = res1.metric;
      build.record.list_used = res1.list_used;
      build.record.mismatches = res1.mismatches;
      build.record.gap = res1.gap;
      build.record.a_len = job1.a_len;
      build.record.cycles = job1.cycles;
      if (segmented) begin
        build.record.metric2     = res2.metric;
        build.record.list_used2  = res2.list_used;
        build.record.mismatches2 = res2.mismatches;
        build.record.gap2        = res2.gap;
        build.record.cycles2     = job2.cycles;
      end
      build.has_payload     = 1'b1;
      build.segmented       = segmented;
      build.filler          = segmented && job1.filler;
      build.a_seg           = segmented ? A_W'((job1.a_len + A_W'(1)) >> 1) : job1.a_len;
      build.a_len           = job1.a_len;
      build.src1_core       = job1.core;
      build.src1_slot       = job1.slot;
      build.src2_core       = job2.core;
      build.src2_slot       = job2.slot;
      build_miss            = missed_q[ctx1] || (segmented && missed_q[ctx2]);
      build.cpl.desc_index  = job1.desc_index;
      build.cpl.result_addr = job1.result_addr;
    end else if (32'(pick) == SRC_ENC) begin
      build.record.status           = enc_status_q;
      build.record.job_type         = enc_job_q.job_type;
      build.record.segmented        = enc_job_q.segmented;
      build.record.ring             = enc_job_q.ring;
      build.record.job_id           = enc_job_q.job_id;
      build.record.predicted_finish = enc_job_q.predicted_finish;
      build.record.actual_finish    = enc_actual_q;
      build.record.a_len            = enc_job_q.a_len;
      build.record.cycles           = enc_job_q.cycles;
      build_miss                    = (enc_actual_q != enc_job_q.predicted_finish);
      build.cpl.desc_index          = enc_job_q.desc_index;
      build.cpl.result_addr         = enc_job_q.result_addr;
    end else begin
      build.record.status    = rej_head.status;
      build.record.job_type  = rej_head.job_type;
      build.record.segmented = rej_head.segmented;
      build.record.ring      = rej_head.ring;
      build.record.job_id    = rej_head.job_id;
      build.record.a_len     = rej_head.a_len;
      build.cpl.desc_index   = rej_head.desc_index;
      build.cpl.result_addr  = rej_head.result_addr;
    end

    // an INVALID job may carry a misaligned address; its record goes to the
    // 16-byte boundary below it
    build.cpl.result_addr[3:0] = 4'd0;

    build.cpl.job_id           = build.record.job_id;
    build.cpl.status           = build.record.status;
    build.cpl.job_type         = build.record.job_type;
    build.cpl.ring             = build.record.ring;
    build.cpl.actual_finish    = build.record.actual_finish;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      in_writer_q   <= 1'b0;
      offer_ctx_q   <= '0;
      offer_enc_q   <= 1'b0;
      miss_q        <= 1'b0;
    end else begin
      miss_q <= pick_load && build_miss;
      if (pick_load) begin
        offer_valid_q <= 1'b1;
        offer_ctx_q   <= pick_ctx;
        offer_enc_q   <= (pick == src_idx_t'(SRC_ENC));
      end else if (offer_valid_q && task_ready) begin
        offer_valid_q <= 1'b0;
        in_writer_q   <= 1'b1;
      end else if (task_done) begin
        in_writer_q <= 1'b0;
        offer_ctx_q <= '0;
        offer_enc_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_load) begin
      offer_q <= build;
    end
  end

  // reject credit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rej_free_q <= 1'b0;
    end else begin
      rej_free_q <= rej_pop;
    end
  end

  assign rej_free_o  = rej_free_q;

  assign release_ctx = task_done ? offer_ctx_q : '0;
  assign release_enc = task_done && offer_enc_q;

  // --------------------------------------------------------------------------
  // Writer and interrupt
  // --------------------------------------------------------------------------

  logic        cpl_written;
  logic        writer_idle;
  logic        write_err;
  res_events_t writer_events;

  gw_result_writer #(
      .NUM_CORES(NUM_CORES),
      .PAY_BEATS(PAY_BEATS)
  ) u_writer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .task_valid_i  (offer_valid_q),
      .task_ready_o  (task_ready),
      .task_i        (offer_q),
      .task_done_o   (task_done),
      .pay_re_o      (pay_re),
      .pay_raddr_o   (pay_raddr),
      .pay_rdata_i   (pay_rdata),
      .cpl_addr_i    (cpl_addr_i),
      .cpl_size_i    (cpl_size_i),
      .cpl_cons_i    (cpl_cons_i),
      .cpl_prod_o    (cpl_prod_o),
      .mem_aw_valid_o(mem_aw_valid_o),
      .mem_aw_ready_i(mem_aw_ready_i),
      .mem_aw_o      (mem_aw_o),
      .mem_w_valid_o (mem_w_valid_o),
      .mem_w_ready_i (mem_w_ready_i),
      .mem_w_o       (mem_w_o),
      .mem_b_valid_i (mem_b_valid_i),
      .mem_b_ready_o (mem_b_ready_o),
      .mem_b_resp_i  (mem_b_resp_i),
      .cpl_written_o (cpl_written),
      .events_o      (writer_events),
      .err_o         (write_err),
      .err_addr_o    (err_addr_o),
      .idle_o        (writer_idle)
  );

  always_comb begin
    events_o          = writer_events;
    events_o.miss     = miss_q;
    err_o             = '0;
    err_o[ERR_RESULT] = write_err;
  end

  gw_result_irq u_irq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cpl_written_i (cpl_written),
      .err_set_i     (irq_err_set_i),
      .slot_strobe_i (slot_strobe_i),
      .irq_mask_i    (irq_mask_i),
      .irq_coalesce_i(irq_coalesce_i),
      .irq_clear_i   (irq_clear_i),
      .irq_status_o  (irq_status_o),
      .irq_o         (irq_o)
  );

  assign idle_o = !job_valid && !(|busy_q) && !enc_busy_q && rej_empty && !offer_valid_q &&
                  !in_writer_q && writer_idle;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_NEVER(a_enc_admit_busy, take && (job.kind == RES_ADMIT_ENC) && enc_busy_q, clk_i,
                   rst_ni)
  `GW_ASSERT_NEVER(a_enc_done_idle, enc_done_i && !(enc_busy_q && !enc_done_q), clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_enc_res_idle, enc_res_valid_i && !(enc_busy_q && !enc_head_q), clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_release_idle, task_done && !in_writer_q, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_kind_known, job_valid_i && (job_i.kind == 2'd3), clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(a_job_in, job_valid_i, job_ready_o, job_i, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_job_held, active_q && job_valid_i && !job_ready_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_reject_credit, rej_push && rej_full, clk_i, rst_ni)
  `GW_ASSERT(a_admit_core, (take && (job.kind == RES_ADMIT_CORE)) |-> (32'(job.core) < NUM_CORES),
             clk_i, rst_ni)
  `GW_ASSERT(a_pick_ready, pick_load |-> ready[pick], clk_i, rst_ni)
  `GW_ASSERT(a_record_core1, (pick_load && pick_is_ctx) |-> (32'(build.src1_core) < NUM_CORES),
             clk_i, rst_ni)
  `GW_ASSERT(a_record_core2,
             (pick_load && pick_is_ctx && build.segmented) |-> (32'(build.src2_core) < NUM_CORES),
             clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_input_early,
                   !active_q && ((|core_res_valid_i) || (|core_pay_valid_i) || enc_res_valid_i),
                   clk_i, rst_ni)

`ifndef SYNTHESIS

  // --------------------------------------------------------------------------
  // Age reference
  // --------------------------------------------------------------------------

  // Every ready source keeps the cycle it turned ready and the number of
  // records taken by the writer ahead of it. A record held in the offer
  // register or in the writer when the source turns ready counts as one.
  logic [       31:0]       tick_q;
  logic [NUM_SRC-1:0]       seen_q;
  logic [NUM_SRC-1:0][31:0] entered_q;
  logic [NUM_SRC-1:0][31:0] entered;
  logic [NUM_SRC-1:0][31:0] queued_q;
  logic [NUM_SRC-1:0][31:0] queued;
  logic                     pick_oldest;

  always_comb begin
    pick_oldest = 1'b1;
    for (int source = 0; source < NUM_SRC; source++) begin
      entered[source] = seen_q[source] ? entered_q[source] : tick_q;
      queued[source]  = seen_q[source] ? queued_q[source] : 32'(offer_valid_q || in_writer_q);
    end
    for (int source = 0; source < NUM_SRC; source++) begin
      if (ready[source] && (source != int'(pick)) &&
          ((entered[source] < entered[pick]) ||
           ((entered[source] == entered[pick]) && (source < int'(pick))))) begin
        pick_oldest = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
      seen_q <= '0;
      entered_q <= '0;
      queued_q <= '0;
    end else begin
      tick_q <= tick_q + 32'd1;
      seen_q <= ready;
      for (int source = 0; source < NUM_SRC; source++) begin
        entered_q[source] <= entered[source];
        queued_q[source]  <= queued[source] + 32'(pick_load && (source != int'(pick)));
      end
    end
  end

  `GW_ASSERT(a_pick_oldest, pick_load |-> pick_oldest, clk_i, rst_ni)

  for (genvar source = 0; source < NUM_SRC; source++) begin : g_wait
    `GW_ASSERT(a_wait_bound, ready[source] |-> (queued[source] <= WAIT_BOUND), clk_i, rst_ni)
  end

`endif

endmodule
