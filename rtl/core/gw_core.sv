// ============================================================================
// gw_core.sv : Decoder core
// ============================================================================

module gw_core
  import gw_pkg::*;
  import gw_path_pkg::*;
#(
    parameter int unsigned LANES    = gw_cfg_pkg::LANES,
    parameter int unsigned LMAX     = gw_cfg_pkg::LMAX,
    parameter int unsigned NMAX_DEC = gw_cfg_pkg::NMAX_DEC
) (
    input logic clk_i,
    input logic rst_ni,
    input logic slot_wr_valid_i,
    input gw_pkg::slot_wr_t slot_wr_i,
    input logic llr_wr_valid_i,
    input gw_pkg::llr_wr_t llr_wr_i,

    // job control
    input logic start_i,
    input gw_pkg::core_job_t job_i,
    input logic clk_on_i,
    output logic done_o,
    output logic busy_o,
    output logic slot_free_o,
    output logic slot_free_idx_o,

    // result
    output logic res_valid_o,
    input logic res_ready_i,
    output gw_pkg::core_res_t res_o,
    output logic pay_valid_o,
    input logic pay_ready_i,
    output logic [gw_pkg::MEM_DATA_W-1:0] pay_data_o,
    output logic pay_last_o
);

  `include "gw_assert.svh"

  // --------------------------------------------------------------------------
  // Start register
  // --------------------------------------------------------------------------

  // The scheduler raises start_i one cycle ahead of the start cycle. It is
  // registered here because the start fans out to the enables of most of
  // the datapath and an input port path cannot carry that cone.
  logic      start_q;
  core_job_t job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q <= job_i;
    end
  end

  // CTRL bit 5 holds every path-lane clock on. The gates are also open
  // while the core is in reset, so every gated flop sees its reset level
  // on a clock edge and not only on an edge of the reset.
  logic clk_on_q;
  logic gates_on;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_on_q <= 1'b0;
    end else begin
      clk_on_q <= clk_on_i;
    end
  end

  assign gates_on = clk_on_q || !rst_ni;

  // --------------------------------------------------------------------------
  // List size attempts
  // --------------------------------------------------------------------------

  logic      attempt_start;
  core_job_t attempt_job;
  logic      last_attempt;
  logic      attempt_pass;
  logic      attempt_retry;
  logic      attempt_busy;

  gw_core_attempt u_attempt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start_q),
      .job_i  (job_q),
      .busy_o (busy_o),
      .start_o(attempt_start),
      .job_o  (attempt_job),
      .last_o (last_attempt),
      .done_i (done_o),
      .retry_i(attempt_retry),
      .pass_i (attempt_pass)
  );

  // --------------------------------------------------------------------------
  // SCL datapath and tree walker
  // --------------------------------------------------------------------------

  logic                                  evt_valid;
  dec_evt_t                              evt;
  logic      [LMAX-1:0][       PM_W-1:0] pen0;
  logic      [LMAX-1:0][       PM_W-1:0] pen1;
  logic      [LMAX-1:0]                  mismatch;
  logic      [LMAX-1:0]                  pc_bit;
  logic                                  surv_valid;
  surv_t     [LMAX-1:0]                  surv;
  logic                                  walk_done;
  logic                                  scl_busy;
  logic      [LMAX-1:0][      LANES-1:0] spc_x;
  spc_fork_t [LMAX-1:0]                  spc_fork;
  logic      [LMAX-1:0][NODE_LEAVES-1:0] spc_x_wide;

  gw_scl #(
      .LANES   (LANES),
      .LMAX    (LMAX),
      .NMAX_DEC(NMAX_DEC)
  ) u_scl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_on_i       (gates_on),
      .slot_wr_valid_i(slot_wr_valid_i),
      .slot_wr_i      (slot_wr_i),
      .llr_wr_valid_i (llr_wr_valid_i),
      .llr_wr_i       (llr_wr_i),
      .start_i        (attempt_start),
      .job_i          (attempt_job),
      .evt_valid_o    (evt_valid),
      .evt_o          (evt),
      .pen0_o         (pen0),
      .pen1_o         (pen1),
      .mismatch_o     (mismatch),
      .pc_bit_i       (pc_bit),
      .surv_valid_i   (surv_valid),
      .surv_i         (surv),
      .spc_x_o        (spc_x),
      .spc_fork_o     (spc_fork),
      .walk_done_o    (walk_done),
      .busy_o         (scl_busy)
  );

  // --------------------------------------------------------------------------
  // Path manager
  // --------------------------------------------------------------------------

  logic        [    LMAX-1:0][       PM_W-1:0] pm;
  logic        [    LMAX-1:0]                  infinite;
  logic        [    LMAX-1:0][KNOWN_CNT_W-1:0] mismatches;
  logic        [PM_ABS_W-1:0]                  offset;
  logic        [    ROW_AW:0]                  rows;
  logic                                        tb_bank;
  logic                                        tb_row_re;
  logic        [  ROW_AW-1:0]                  tb_row_addr;
  path_row_t                                   tb_row;
  logic                                        tb_uword_re;
  logic        [UWORD_AW-1:0]                  tb_uword_addr;
  path_uword_t                                 tb_uword;

  for (genvar slot = 0; slot < LMAX; slot++) begin : g_spc_x
    assign spc_x_wide[slot] = NODE_LEAVES'(spc_x[slot]);
  end

  gw_path #(
      .LMAX    (LMAX),
      .NMAX_DEC(NMAX_DEC)
  ) u_path (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_on_i       (gates_on),
      .start_i        (attempt_start),
      .job_i          (attempt_job),
      .evt_valid_i    (evt_valid),
      .evt_i          (evt),
      .pen0_i         (pen0),
      .pen1_i         (pen1),
      .mismatch_i     (mismatch),
      .pc_bit_o       (pc_bit),
      .spc_x_i        (spc_x_wide),
      .surv_valid_o   (surv_valid),
      .surv_o         (surv),
      .pm_o           (pm),
      .inf_o          (infinite),
      .mismatches_o   (mismatches),
      .offset_o       (offset),
      .rows_o         (rows),
      .tb_bank_i      (tb_bank),
      .tb_row_re_i    (tb_row_re),
      .tb_row_addr_i  (tb_row_addr),
      .tb_row_o       (tb_row),
      .tb_uword_re_i  (tb_uword_re),
      .tb_uword_addr_i(tb_uword_addr),
      .tb_uword_o     (tb_uword)
  );

  // --------------------------------------------------------------------------
  // CRC, selection and traceback
  // --------------------------------------------------------------------------

  gw_select #(
      .LMAX    (LMAX),
      .NMAX_DEC(NMAX_DEC)
  ) u_select (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_on_i       (gates_on),
      .slot_wr_valid_i(slot_wr_valid_i),
      .slot_wr_i      (slot_wr_i),
      .start_i        (attempt_start),
      .job_i          (attempt_job),
      .walk_done_i    (walk_done),
      .done_o         (done_o),
      .busy_o         (attempt_busy),
      .last_attempt_i (last_attempt),
      .pass_o         (attempt_pass),
      .retry_o        (attempt_retry),
      .evt_valid_i    (evt_valid),
      .evt_i          (evt),
      .surv_valid_i   (surv_valid),
      .surv_i         (surv),
      .spc_fork_i     (spc_fork),
      .pm_i           (pm),
      .inf_i          (infinite),
      .mismatches_i   (mismatches),
      .offset_i       (offset),
      .rows_i         (rows),
      .tb_bank_o      (tb_bank),
      .tb_row_re_o    (tb_row_re),
      .tb_row_addr_o  (tb_row_addr),
      .tb_row_i       (tb_row),
      .tb_uword_re_o  (tb_uword_re),
      .tb_uword_addr_o(tb_uword_addr),
      .tb_uword_i     (tb_uword),
      .res_valid_o    (res_valid_o),
      .res_ready_i    (res_ready_i),
      .res_o          (res_o),
      .pay_valid_o    (pay_valid_o),
      .pay_ready_i    (pay_ready_i),
      .pay_data_o     (pay_data_o),
      .pay_last_o     (pay_last_o),
      .slot_free_o    (slot_free_o),
      .slot_free_idx_o(slot_free_idx_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_NEVER(start_repeat_a, start_i && start_q, clk_i, rst_ni)
  `GW_ASSERT_KNOWN(start_in_known_a, start_i, clk_i, rst_ni)
  `GW_ASSERT_NEVER(walk_done_idle_a, walk_done && !attempt_busy, clk_i, rst_ni)
  `GW_ASSERT_NEVER(scl_busy_idle_a, scl_busy && !attempt_busy, clk_i, rst_ni)
  `GW_ASSERT_NEVER(attempt_busy_idle_a, attempt_busy && !busy_o, clk_i, rst_ni)
  `GW_ASSERT_KNOWN(busy_known_a, busy_o, clk_i, rst_ni)

endmodule
