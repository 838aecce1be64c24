// ============================================================================
// gw_recovery.sv : Rate recovery into a core LLR buffer
// ============================================================================

module gw_recovery #(
  parameter int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic req_valid_i,
  output logic req_ready_o,
  input  gw_pkg::rec_req_t req_i,
  output logic done_valid_o,
  output gw_pkg::rec_done_t done_o,

  // memory
  output logic mem_ar_valid_o,
  input  logic mem_ar_ready_i,
  output gw_pkg::mem_cmd_t mem_ar_o,
  input  logic mem_r_valid_i,
  output logic mem_r_ready_o,
  input  gw_pkg::mem_rdata_t mem_r_i,

  // core LLR buffers
  output logic [NUM_CORES-1:0] llr_wr_valid_o,
  output gw_pkg::llr_wr_t llr_wr_o,
  output logic [gw_pkg::NUM_ERR-1:0] err_o
);

  // stub
  assign req_ready_o = '0;
  assign done_valid_o = '0;
  assign done_o = '0;
  assign mem_ar_valid_o = '0;
  assign mem_ar_o = '0;
  assign mem_r_ready_o = '0;
  assign llr_wr_valid_o = '0;
  assign llr_wr_o = '0;
  assign err_o = '0;

endmodule
