// ============================================================================
// gw_host.sv : Registers, descriptor rings and memory port
// ============================================================================

module gw_host #(
  parameter int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES
) (
  input  logic clk_i,
  input  logic rst_ni,

  // register port
  input  logic [gw_pkg::REG_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic [2:0] s_axil_awprot_i,
  input  logic s_axil_awvalid_i,
  output logic s_axil_awready_o,
  input  logic [31:0] s_axil_wdata_i,
  input  logic [3:0] s_axil_wstrb_i,
  input  logic s_axil_wvalid_i,
  output logic s_axil_wready_o,
  output logic [1:0] s_axil_bresp_o,
  output logic s_axil_bvalid_o,
  input  logic s_axil_bready_i,
  input  logic [gw_pkg::REG_ADDR_W-1:0] s_axil_araddr_i,
  input  logic [2:0] s_axil_arprot_i,
  input  logic s_axil_arvalid_i,
  output logic s_axil_arready_o,
  output logic [31:0] s_axil_rdata_o,
  output logic [1:0] s_axil_rresp_o,
  output logic s_axil_rvalid_o,
  input  logic s_axil_rready_i,

  // memory port
  output logic [gw_pkg::MEM_ID_W-1:0] m_axi_awid_o,
  output logic [gw_pkg::ADDR_W-1:0] m_axi_awaddr_o,
  output logic [7:0] m_axi_awlen_o,
  output logic [2:0] m_axi_awsize_o,
  output logic [1:0] m_axi_awburst_o,
  output logic m_axi_awvalid_o,
  input  logic m_axi_awready_i,
  output logic [gw_pkg::MEM_DATA_W-1:0] m_axi_wdata_o,
  output logic [gw_pkg::MEM_STRB_W-1:0] m_axi_wstrb_o,
  output logic m_axi_wlast_o,
  output logic m_axi_wvalid_o,
  input  logic m_axi_wready_i,
  input  logic [gw_pkg::MEM_ID_W-1:0] m_axi_bid_i,
  input  logic [1:0] m_axi_bresp_i,
  input  logic m_axi_bvalid_i,
  output logic m_axi_bready_o,
  output logic [gw_pkg::MEM_ID_W-1:0] m_axi_arid_o,
  output logic [gw_pkg::ADDR_W-1:0] m_axi_araddr_o,
  output logic [7:0] m_axi_arlen_o,
  output logic [2:0] m_axi_arsize_o,
  output logic [1:0] m_axi_arburst_o,
  output logic m_axi_arvalid_o,
  input  logic m_axi_arready_i,
  input  logic [gw_pkg::MEM_ID_W-1:0] m_axi_rid_i,
  input  logic [gw_pkg::MEM_DATA_W-1:0] m_axi_rdata_i,
  input  logic [1:0] m_axi_rresp_i,
  input  logic m_axi_rlast_i,
  input  logic m_axi_rvalid_i,
  output logic m_axi_rready_o,

  // memory-port requesters, indexed by gw_pkg::requester_e (REQ_DESC is internal)
  input  logic [gw_pkg::NUM_REQ-1:0] req_ar_valid_i,
  output logic [gw_pkg::NUM_REQ-1:0] req_ar_ready_o,
  input  gw_pkg::mem_cmd_t [gw_pkg::NUM_REQ-1:0] req_ar_i,
  output logic [gw_pkg::NUM_REQ-1:0] req_r_valid_o,
  input  logic [gw_pkg::NUM_REQ-1:0] req_r_ready_i,
  output gw_pkg::mem_rdata_t req_r_o,
  input  logic [gw_pkg::NUM_REQ-1:0] req_aw_valid_i,
  output logic [gw_pkg::NUM_REQ-1:0] req_aw_ready_o,
  input  gw_pkg::mem_cmd_t [gw_pkg::NUM_REQ-1:0] req_aw_i,
  input  logic [gw_pkg::NUM_REQ-1:0] req_w_valid_i,
  output logic [gw_pkg::NUM_REQ-1:0] req_w_ready_o,
  input  gw_pkg::mem_wdata_t [gw_pkg::NUM_REQ-1:0] req_w_i,
  output logic [gw_pkg::NUM_REQ-1:0] req_b_valid_o,
  input  logic [gw_pkg::NUM_REQ-1:0] req_b_ready_i,
  output logic [1:0] req_b_resp_o,

  // slot timer
  input  logic slot_strobe_i,

  // control and status
  output gw_pkg::ctrl_t ctrl_o,
  output logic [1:0] irq_mask_o,
  output logic [7:0] irq_coalesce_o,
  output logic [1:0] irq_clear_o,
  input  logic [1:0] irq_status_i,
  output logic [gw_pkg::ADDR_W-1:0] cpl_addr_o,
  output logic [gw_pkg::RING_IDX_W-1:0] cpl_size_o,
  output logic [gw_pkg::RING_IDX_W-1:0] cpl_cons_o,
  input  logic [gw_pkg::RING_IDX_W-1:0] cpl_prod_i,
  output logic tag_cfg_we_o,
  output logic [3:0] tag_cfg_idx_o,
  output gw_pkg::tag_cfg_t tag_cfg_o,
  input  gw_pkg::tag_state_t [gw_pkg::NUM_TAGS-1:0] tag_state_i,
  input  logic [gw_pkg::NUM_TAGS-1:0][4:0] tag_readers_i,

  // descriptor hand-off
  output logic desc_valid_o,
  input  logic desc_ready_i,
  output gw_pkg::desc_entry_t desc_o,
  input  logic [gw_pkg::NUM_RINGS-1:0] pool_credit_i,
  input  logic [4:0] pool_count_i,

  // errors and counters
  input  logic [gw_pkg::NUM_ERR-1:0] err_event_i,
  input  logic [gw_pkg::ADDR_W-1:0] err_result_addr_i,
  input  logic [3:0] err_tag_i,
  input  gw_pkg::res_events_t res_events_i,
  input  logic [NUM_CORES-1:0] core_busy_i
);

  // stub
  assign s_axil_awready_o = '0;
  assign s_axil_wready_o = '0;
  assign s_axil_bresp_o = '0;
  assign s_axil_bvalid_o = '0;
  assign s_axil_arready_o = '0;
  assign s_axil_rdata_o = '0;
  assign s_axil_rresp_o = '0;
  assign s_axil_rvalid_o = '0;
  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = '0;
  assign m_axi_awlen_o = '0;
  assign m_axi_awsize_o = '0;
  assign m_axi_awburst_o = '0;
  assign m_axi_awvalid_o = '0;
  assign m_axi_wdata_o = '0;
  assign m_axi_wstrb_o = '0;
  assign m_axi_wlast_o = '0;
  assign m_axi_wvalid_o = '0;
  assign m_axi_bready_o = '0;
  assign m_axi_arid_o = '0;
  assign m_axi_araddr_o = '0;
  assign m_axi_arlen_o = '0;
  assign m_axi_arsize_o = '0;
  assign m_axi_arburst_o = '0;
  assign m_axi_arvalid_o = '0;
  assign m_axi_rready_o = '0;
  assign req_ar_ready_o = '0;
  assign req_r_valid_o = '0;
  assign req_r_o = '0;
  assign req_aw_ready_o = '0;
  assign req_w_ready_o = '0;
  assign req_b_valid_o = '0;
  assign req_b_resp_o = '0;
  assign ctrl_o = '0;
  assign irq_mask_o = '0;
  assign irq_coalesce_o = '0;
  assign irq_clear_o = '0;
  assign cpl_addr_o = '0;
  assign cpl_size_o = '0;
  assign cpl_cons_o = '0;
  assign tag_cfg_we_o = '0;
  assign tag_cfg_idx_o = '0;
  assign tag_cfg_o = '0;
  assign desc_valid_o = '0;
  assign desc_o = '0;

endmodule
