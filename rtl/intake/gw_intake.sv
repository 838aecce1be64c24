// ============================================================================
// gw_intake.sv : LLR stream intake and soft combiner
// ============================================================================

module gw_intake (
  input  logic clk_i,
  input  logic rst_ni,

  // LLR stream
  input  logic [63:0] s_axis_tdata_i,
  input  logic [3:0] s_axis_tuser_i,
  input  logic s_axis_tlast_i,
  input  logic s_axis_tvalid_i,
  output logic s_axis_tready_o,

  // tag table
  input  logic tag_cfg_we_i,
  input  logic [3:0] tag_cfg_idx_i,
  input  gw_pkg::tag_cfg_t tag_cfg_i,
  output gw_pkg::tag_state_t [gw_pkg::NUM_TAGS-1:0] tag_state_o,
  input  logic [gw_pkg::NUM_TAGS-1:0][4:0] tag_readers_i,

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
  output logic [gw_pkg::NUM_ERR-1:0] err_o,
  output logic [3:0] err_tag_o
);

  // stub
  assign s_axis_tready_o = '0;
  assign tag_state_o = '0;
  assign mem_ar_valid_o = '0;
  assign mem_ar_o = '0;
  assign mem_r_ready_o = '0;
  assign mem_aw_valid_o = '0;
  assign mem_aw_o = '0;
  assign mem_w_valid_o = '0;
  assign mem_w_o = '0;
  assign mem_b_ready_o = '0;
  assign err_o = '0;
  assign err_tag_o = '0;

endmodule
