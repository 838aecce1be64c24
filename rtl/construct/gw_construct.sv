// ============================================================================
// gw_construct.sv : Frozen set, node map and cost generator
// ============================================================================

module gw_construct #(
  parameter int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
  parameter int unsigned LANES     = gw_cfg_pkg::LANES
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic req_valid_i,
  output logic req_ready_o,
  input  gw_pkg::con_req_t req_i,
  output logic done_valid_o,
  output gw_pkg::con_done_t done_o,

  // job-slot writes, index NUM_CORES is the encoder
  output logic [NUM_CORES:0] slot_wr_valid_o,
  output gw_pkg::slot_wr_t slot_wr_o
);

  // stub
  assign req_ready_o = '0;
  assign done_valid_o = '0;
  assign done_o = '0;
  assign slot_wr_valid_o = '0;
  assign slot_wr_o = '0;

endmodule
