// ============================================================================
// gw_select_gate_formal.sv : selection clock gate harness
// ============================================================================

module gw_select_gate_formal
  import gw_pkg::*;
  import gw_path_pkg::*;
  import gw_cfg_pkg::LMAX;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   clk_on_i,
    input logic                                   slot_wr_valid_i,
    input slot_wr_t                               slot_wr_i,
    input logic                                   start_i,
    input core_job_t                              job_i,
    input logic                                   walk_done_i,
    input logic                                   last_attempt_i,
    input logic                                   evt_valid_i,
    input dec_evt_t                               evt_i,
    input logic                                   surv_valid_i,
    input surv_t       [    LMAX-1:0]             surv_i,
    input spc_fork_t   [    LMAX-1:0]             spc_fork_i,
    input logic        [    LMAX-1:0][  PM_W-1:0] pm_i,
    input logic        [    LMAX-1:0]             inf_i,
    input logic        [    LMAX-1:0][KNOWN_CNT_W-1:0] mismatches_i,
    input logic        [PM_ABS_W-1:0]             offset_i,
    input logic        [    ROW_AW:0]             rows_i,
    input path_row_t                              tb_row_i,
    input path_uword_t                            tb_uword_i,
    input logic                                   res_ready_i,
    input logic                                   pay_ready_i
);

  logic                      done;
  logic                      busy;
  logic                      pass;
  logic                      retry;
  logic                      tb_bank;
  logic                      tb_row_re;
  logic     [  ROW_AW-1:0]   tb_row_addr;
  logic                      tb_uword_re;
  logic     [UWORD_AW-1:0]   tb_uword_addr;
  logic                      res_valid;
  core_res_t                 res;
  logic                      pay_valid;
  logic     [MEM_DATA_W-1:0] pay_data;
  logic                      pay_last;
  logic                      slot_free;
  logic                      slot_free_idx;

  // Every input is free, so the gate rule of gw_select is proven for any
  // input sequence.
  gw_select u_select (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_on_i       (clk_on_i),
      .slot_wr_valid_i(slot_wr_valid_i),
      .slot_wr_i      (slot_wr_i),
      .start_i        (start_i),
      .job_i          (job_i),
      .walk_done_i    (walk_done_i),
      .done_o         (done),
      .busy_o         (busy),
      .last_attempt_i (last_attempt_i),
      .pass_o         (pass),
      .retry_o        (retry),
      .evt_valid_i    (evt_valid_i),
      .evt_i          (evt_i),
      .surv_valid_i   (surv_valid_i),
      .surv_i         (surv_i),
      .spc_fork_i     (spc_fork_i),
      .pm_i           (pm_i),
      .inf_i          (inf_i),
      .mismatches_i   (mismatches_i),
      .offset_i       (offset_i),
      .rows_i         (rows_i),
      .tb_bank_o      (tb_bank),
      .tb_row_re_o    (tb_row_re),
      .tb_row_addr_o  (tb_row_addr),
      .tb_row_i       (tb_row_i),
      .tb_uword_re_o  (tb_uword_re),
      .tb_uword_addr_o(tb_uword_addr),
      .tb_uword_i     (tb_uword_i),
      .res_valid_o    (res_valid),
      .res_ready_i    (res_ready_i),
      .res_o          (res),
      .pay_valid_o    (pay_valid),
      .pay_ready_i    (pay_ready_i),
      .pay_data_o     (pay_data),
      .pay_last_o     (pay_last),
      .slot_free_o    (slot_free),
      .slot_free_idx_o(slot_free_idx)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

endmodule
