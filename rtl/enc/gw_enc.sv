// ============================================================================
// gw_enc.sv : Polar encoder and rate matcher
// ============================================================================

module gw_enc #(
  parameter int unsigned NMAX_ENC  = gw_cfg_pkg::NMAX_ENC
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic job_valid_i,
  output logic job_ready_o,
  input  gw_pkg::enc_job_t job_i,
  output logic loaded_o,
  input  logic start_i,
  input  logic drop_i,
  output logic done_o,
  output logic idle_o,
  input  logic map_wr_valid_i,
  input  gw_pkg::slot_wr_t map_wr_i,

  // memory
  output logic mem_ar_valid_o,
  input  logic mem_ar_ready_i,
  output gw_pkg::mem_cmd_t mem_ar_o,
  input  logic mem_r_valid_i,
  output logic mem_r_ready_o,
  input  gw_pkg::mem_rdata_t mem_r_i,
  output logic mem_aw_valid_o,
  input  logic mem_aw_ready_i,
  output gw_pkg::mem_cmd_t mem_aw_o,
  output logic mem_w_valid_o,
  input  logic mem_w_ready_i,
  output gw_pkg::mem_wdata_t mem_w_o,
  input  logic mem_b_valid_i,
  output logic mem_b_ready_o,
  input  logic [1:0] mem_b_resp_i,
  output logic res_valid_o,
  input  logic res_ready_i,
  output gw_pkg::enc_res_t res_o,
  output logic [gw_pkg::NUM_ERR-1:0] err_o
);

  // stub
  assign job_ready_o = '0;
  assign loaded_o = '0;
  assign done_o = '0;
  assign idle_o = '0;
  assign mem_ar_valid_o = '0;
  assign mem_ar_o = '0;
  assign mem_r_ready_o = '0;
  assign mem_aw_valid_o = '0;
  assign mem_aw_o = '0;
  assign mem_w_valid_o = '0;
  assign mem_w_o = '0;
  assign mem_b_ready_o = '0;
  assign res_valid_o = '0;
  assign res_o = '0;
  assign err_o = '0;

endmodule
