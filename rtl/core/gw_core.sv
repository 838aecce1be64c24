// ============================================================================
// gw_core.sv : Decoder core
// ============================================================================

module gw_core #(
  parameter int unsigned LANES     = gw_cfg_pkg::LANES,
  parameter int unsigned LMAX      = gw_cfg_pkg::LMAX,
  parameter int unsigned NMAX_DEC  = gw_cfg_pkg::NMAX_DEC
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic slot_wr_valid_i,
  input  gw_pkg::slot_wr_t slot_wr_i,
  input  logic llr_wr_valid_i,
  input  gw_pkg::llr_wr_t llr_wr_i,

  // job control
  input  logic start_i,
  input  gw_pkg::core_job_t job_i,
  output logic done_o,
  output logic busy_o,
  output logic slot_free_o,
  output logic slot_free_idx_o,

  // result
  output logic res_valid_o,
  input  logic res_ready_i,
  output gw_pkg::core_res_t res_o,
  output logic pay_valid_o,
  input  logic pay_ready_i,
  output logic [gw_pkg::MEM_DATA_W-1:0] pay_data_o,
  output logic pay_last_o
);

  // stub
  assign done_o = '0;
  assign busy_o = '0;
  assign slot_free_o = '0;
  assign slot_free_idx_o = '0;
  assign res_valid_o = '0;
  assign res_o = '0;
  assign pay_valid_o = '0;
  assign pay_data_o = '0;
  assign pay_last_o = '0;

endmodule
