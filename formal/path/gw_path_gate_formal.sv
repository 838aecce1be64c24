// ============================================================================
// gw_path_gate_formal.sv : path manager clock gate harness
// ============================================================================

module gw_path_gate_formal
  import gw_pkg::*;
  import gw_path_pkg::*;
  import gw_cfg_pkg::LMAX;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  clk_on_i,
    input logic                                  start_i,
    input core_job_t                             job_i,
    input logic                                  evt_valid_i,
    input dec_evt_t                              evt_i,
    input logic      [LMAX-1:0][       PM_W-1:0] pen0_i,
    input logic      [LMAX-1:0][       PM_W-1:0] pen1_i,
    input logic      [LMAX-1:0]                  mismatch_i,
    input logic      [LMAX-1:0][NODE_LEAVES-1:0] spc_x_i,
    input logic                                  tb_bank_i,
    input logic                                  tb_row_re_i,
    input logic      [  ROW_AW-1:0]              tb_row_addr_i,
    input logic                                  tb_uword_re_i,
    input logic      [UWORD_AW-1:0]              tb_uword_addr_i
);

  logic                                        surv_valid;
  surv_t       [    LMAX-1:0]                  surv;
  logic        [    LMAX-1:0]                  pc_bit;
  logic        [    LMAX-1:0][       PM_W-1:0] pm;
  logic        [    LMAX-1:0]                  infinite;
  logic        [    LMAX-1:0][KNOWN_CNT_W-1:0] mismatches;
  logic        [PM_ABS_W-1:0]                  offset;
  logic        [    ROW_AW:0]                  rows;
  path_row_t                                   tb_row;
  path_uword_t                                 tb_uword;

  // Every input is free, so the gate rule of gw_path is proven for any
  // input sequence, walker rules or not.
  gw_path u_path (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_on_i       (clk_on_i),
      .start_i        (start_i),
      .job_i          (job_i),
      .evt_valid_i    (evt_valid_i),
      .evt_i          (evt_i),
      .pen0_i         (pen0_i),
      .pen1_i         (pen1_i),
      .mismatch_i     (mismatch_i),
      .pc_bit_o       (pc_bit),
      .spc_x_i        (spc_x_i),
      .surv_valid_o   (surv_valid),
      .surv_o         (surv),
      .pm_o           (pm),
      .inf_o          (infinite),
      .mismatches_o   (mismatches),
      .offset_o       (offset),
      .rows_o         (rows),
      .tb_bank_i      (tb_bank_i),
      .tb_row_re_i    (tb_row_re_i),
      .tb_row_addr_i  (tb_row_addr_i),
      .tb_row_o       (tb_row),
      .tb_uword_re_i  (tb_uword_re_i),
      .tb_uword_addr_i(tb_uword_addr_i),
      .tb_uword_o     (tb_uword)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

endmodule
