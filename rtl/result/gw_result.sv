// ============================================================================
// gw_result.sv : Result records, completion ring and interrupt
// ============================================================================

module gw_result #(
  parameter int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic [gw_pkg::CYCLE_W-1:0] cycle_count_i,
  input  logic slot_strobe_i,
  input  logic job_valid_i,
  output logic job_ready_o,
  input  gw_pkg::res_job_t job_i,
  output logic [NUM_CORES*gw_pkg::JOB_SLOTS-1:0] ctx_free_o,
  output logic enc_free_o,

  // decoder cores
  input  logic [NUM_CORES-1:0] core_done_i,
  input  logic [NUM_CORES-1:0] core_res_valid_i,
  output logic [NUM_CORES-1:0] core_res_ready_o,
  input  gw_pkg::core_res_t [NUM_CORES-1:0] core_res_i,
  input  logic [NUM_CORES-1:0] core_pay_valid_i,
  output logic [NUM_CORES-1:0] core_pay_ready_o,
  input  logic [NUM_CORES-1:0][gw_pkg::MEM_DATA_W-1:0] core_pay_data_i,
  input  logic [NUM_CORES-1:0] core_pay_last_i,

  // encoder
  input  logic enc_done_i,
  input  logic enc_res_valid_i,
  output logic enc_res_ready_o,
  input  gw_pkg::enc_res_t enc_res_i,

  // completion ring and interrupt
  input  logic [gw_pkg::ADDR_W-1:0] cpl_addr_i,
  input  logic [gw_pkg::RING_IDX_W-1:0] cpl_size_i,
  input  logic [gw_pkg::RING_IDX_W-1:0] cpl_cons_i,
  output logic [gw_pkg::RING_IDX_W-1:0] cpl_prod_o,
  input  logic [1:0] irq_mask_i,
  input  logic [7:0] irq_coalesce_i,
  input  logic [1:0] irq_clear_i,
  output logic [1:0] irq_status_o,
  output logic irq_o,

  // memory
  output logic mem_aw_valid_o,
  input  logic mem_aw_ready_i,
  output gw_pkg::mem_cmd_t mem_aw_o,
  output logic mem_w_valid_o,
  input  logic mem_w_ready_i,
  output gw_pkg::mem_wdata_t mem_w_o,
  input  logic mem_b_valid_i,
  output logic mem_b_ready_o,
  input  logic [1:0] mem_b_resp_i,
  output gw_pkg::res_events_t events_o,
  output logic [gw_pkg::NUM_ERR-1:0] err_o,
  output logic [gw_pkg::ADDR_W-1:0] err_addr_o
);

  // stub
  assign job_ready_o = '0;
  assign ctx_free_o = '0;
  assign enc_free_o = '0;
  assign core_res_ready_o = '0;
  assign core_pay_ready_o = '0;
  assign enc_res_ready_o = '0;
  assign cpl_prod_o = '0;
  assign irq_status_o = '0;
  assign irq_o = '0;
  assign mem_aw_valid_o = '0;
  assign mem_aw_o = '0;
  assign mem_w_valid_o = '0;
  assign mem_w_o = '0;
  assign mem_b_ready_o = '0;
  assign events_o = '0;
  assign err_o = '0;
  assign err_addr_o = '0;

endmodule
