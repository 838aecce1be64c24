// ============================================================================
// gw_sched.sv : Pending pool, prediction and admission
// ============================================================================

module gw_sched #(
  parameter int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
  parameter int unsigned LANES     = gw_cfg_pkg::LANES
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic [gw_pkg::CYCLE_W-1:0] cycle_count_i,
  input  gw_pkg::ctrl_t ctrl_i,

  // descriptors
  input  logic desc_valid_i,
  output logic desc_ready_o,
  input  gw_pkg::desc_entry_t desc_i,
  output logic [gw_pkg::NUM_RINGS-1:0] pool_credit_o,
  output logic [4:0] pool_count_o,

  // LLR tags
  input  gw_pkg::tag_state_t [gw_pkg::NUM_TAGS-1:0] tag_state_i,
  output logic [gw_pkg::NUM_TAGS-1:0][4:0] tag_readers_o,

  // rate recovery
  output logic rec_req_valid_o,
  input  logic rec_req_ready_i,
  output gw_pkg::rec_req_t rec_req_o,
  input  logic rec_done_valid_i,
  input  gw_pkg::rec_done_t rec_done_i,

  // code construction
  output logic con_req_valid_o,
  input  logic con_req_ready_i,
  output gw_pkg::con_req_t con_req_o,
  input  logic con_done_valid_i,
  input  gw_pkg::con_done_t con_done_i,

  // decoder cores
  output logic [NUM_CORES-1:0] core_start_o,
  output gw_pkg::core_job_t [NUM_CORES-1:0] core_job_o,
  input  logic [NUM_CORES-1:0] core_done_i,
  input  logic [NUM_CORES-1:0] core_slot_free_i,
  input  logic [NUM_CORES-1:0] core_slot_free_idx_i,

  // encoder
  output logic enc_job_valid_o,
  input  logic enc_job_ready_i,
  output gw_pkg::enc_job_t enc_job_o,
  input  logic enc_loaded_i,
  output logic enc_start_o,
  output logic enc_drop_o,
  input  logic enc_done_i,
  input  logic enc_idle_i,

  // result writer
  output logic res_job_valid_o,
  input  logic res_job_ready_i,
  output gw_pkg::res_job_t res_job_o,
  input  logic [NUM_CORES*gw_pkg::JOB_SLOTS-1:0] res_ctx_free_i,
  input  logic res_enc_free_i
);

  // stub
  assign desc_ready_o = '0;
  assign pool_credit_o = '0;
  assign pool_count_o = '0;
  assign tag_readers_o = '0;
  assign rec_req_valid_o = '0;
  assign rec_req_o = '0;
  assign con_req_valid_o = '0;
  assign con_req_o = '0;
  assign core_start_o = '0;
  assign core_job_o = '0;
  assign enc_job_valid_o = '0;
  assign enc_job_o = '0;
  assign enc_start_o = '0;
  assign enc_drop_o = '0;
  assign res_job_valid_o = '0;
  assign res_job_o = '0;

endmodule
