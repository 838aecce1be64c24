// ============================================================================
// gw_host.sv : Registers, descriptor rings and memory port
// ============================================================================

`include "gw_assert.svh"

module gw_host
  import gw_pkg::*;
#(
    parameter int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES
) (
    input logic clk_i,
    input logic rst_ni,

    // register port
    input logic [gw_pkg::REG_ADDR_W-1:0] s_axil_awaddr_i,
    input logic [2:0] s_axil_awprot_i,
    input logic s_axil_awvalid_i,
    output logic s_axil_awready_o,
    input logic [31:0] s_axil_wdata_i,
    input logic [3:0] s_axil_wstrb_i,
    input logic s_axil_wvalid_i,
    output logic s_axil_wready_o,
    output logic [1:0] s_axil_bresp_o,
    output logic s_axil_bvalid_o,
    input logic s_axil_bready_i,
    input logic [gw_pkg::REG_ADDR_W-1:0] s_axil_araddr_i,
    input logic [2:0] s_axil_arprot_i,
    input logic s_axil_arvalid_i,
    output logic s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [1:0] s_axil_rresp_o,
    output logic s_axil_rvalid_o,
    input logic s_axil_rready_i,

    // memory port
    output logic [gw_pkg::MEM_ID_W-1:0] m_axi_awid_o,
    output logic [gw_pkg::ADDR_W-1:0] m_axi_awaddr_o,
    output logic [7:0] m_axi_awlen_o,
    output logic [2:0] m_axi_awsize_o,
    output logic [1:0] m_axi_awburst_o,
    output logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    output logic [gw_pkg::MEM_DATA_W-1:0] m_axi_wdata_o,
    output logic [gw_pkg::MEM_STRB_W-1:0] m_axi_wstrb_o,
    output logic m_axi_wlast_o,
    output logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    input logic [gw_pkg::MEM_ID_W-1:0] m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,
    input logic m_axi_bvalid_i,
    output logic m_axi_bready_o,
    output logic [gw_pkg::MEM_ID_W-1:0] m_axi_arid_o,
    output logic [gw_pkg::ADDR_W-1:0] m_axi_araddr_o,
    output logic [7:0] m_axi_arlen_o,
    output logic [2:0] m_axi_arsize_o,
    output logic [1:0] m_axi_arburst_o,
    output logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    input logic [gw_pkg::MEM_ID_W-1:0] m_axi_rid_i,
    input logic [gw_pkg::MEM_DATA_W-1:0] m_axi_rdata_i,
    input logic [1:0] m_axi_rresp_i,
    input logic m_axi_rlast_i,
    input logic m_axi_rvalid_i,
    output logic m_axi_rready_o,

    // memory-port requesters, indexed by gw_pkg::requester_e (REQ_DESC is internal)
    input logic [gw_pkg::NUM_REQ-1:0] req_ar_valid_i,
    output logic [gw_pkg::NUM_REQ-1:0] req_ar_ready_o,
    input gw_pkg::mem_cmd_t [gw_pkg::NUM_REQ-1:0] req_ar_i,
    output logic [gw_pkg::NUM_REQ-1:0] req_r_valid_o,
    input logic [gw_pkg::NUM_REQ-1:0] req_r_ready_i,
    output gw_pkg::mem_rdata_t req_r_o,
    input logic [gw_pkg::NUM_REQ-1:0] req_aw_valid_i,
    output logic [gw_pkg::NUM_REQ-1:0] req_aw_ready_o,
    input gw_pkg::mem_cmd_t [gw_pkg::NUM_REQ-1:0] req_aw_i,
    input logic [gw_pkg::NUM_REQ-1:0] req_w_valid_i,
    output logic [gw_pkg::NUM_REQ-1:0] req_w_ready_o,
    input gw_pkg::mem_wdata_t [gw_pkg::NUM_REQ-1:0] req_w_i,
    output logic [gw_pkg::NUM_REQ-1:0] req_b_valid_o,
    input logic [gw_pkg::NUM_REQ-1:0] req_b_ready_i,
    output logic [1:0] req_b_resp_o,

    // slot timer
    input logic slot_strobe_i,

    // control and status
    output gw_pkg::ctrl_t ctrl_o,
    output logic [1:0] irq_mask_o,
    output logic [7:0] irq_coalesce_o,
    output logic [1:0] irq_clear_o,
    input logic [1:0] irq_status_i,
    output logic [gw_pkg::ADDR_W-1:0] cpl_addr_o,
    output logic [gw_pkg::RING_IDX_W-1:0] cpl_size_o,
    output logic [gw_pkg::RING_IDX_W-1:0] cpl_cons_o,
    input logic [gw_pkg::RING_IDX_W-1:0] cpl_prod_i,
    output logic tag_cfg_we_o,
    output logic [3:0] tag_cfg_idx_o,
    output gw_pkg::tag_cfg_t tag_cfg_o,
    output logic tag_arm_wait_o,
    output logic [3:0] tag_arm_wait_idx_o,
    input gw_pkg::tag_state_t [gw_pkg::NUM_TAGS-1:0] tag_state_i,
    input logic [gw_pkg::NUM_TAGS-1:0][4:0] tag_readers_i,

    // descriptor hand-off
    output logic desc_valid_o,
    input logic desc_ready_i,
    output gw_pkg::desc_entry_t desc_o,
    input logic [gw_pkg::NUM_RINGS-1:0] pool_credit_i,
    input logic [4:0] pool_count_i,

    // errors and counters
    input logic [gw_pkg::NUM_ERR-1:0] err_event_i,
    input logic [gw_pkg::ADDR_W-1:0] err_result_addr_i,
    input logic [3:0] err_tag_i,
    input gw_pkg::res_events_t res_events_i,
    input logic [NUM_CORES-1:0] core_busy_i,

    // result writer
    input  logic result_idle_i,
    output logic irq_err_set_o
);

  // --------------------------------------------------------------------------
  // Register file
  // --------------------------------------------------------------------------

  logic  [NUM_RINGS-1:0][    ADDR_W-1:0] ring_addr;
  logic  [NUM_RINGS-1:0][RING_IDX_W-1:0] ring_size;
  logic  [NUM_RINGS-1:0][RING_IDX_W-1:0] ring_prod;
  logic  [NUM_RINGS-1:0][RING_IDX_W-1:0] ring_cons;
  logic  [NUM_RINGS-1:0]                 ring_halted;
  logic                                  fetch_err;
  logic  [   ADDR_W-1:0]                 fetch_err_addr;
  ctrl_t                                 ctrl;

  gw_host_regs #(
      .NUM_CORES(NUM_CORES)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axil_awaddr_i  (s_axil_awaddr_i),
      .s_axil_awvalid_i (s_axil_awvalid_i),
      .s_axil_awready_o (s_axil_awready_o),
      .s_axil_wdata_i   (s_axil_wdata_i),
      .s_axil_wstrb_i   (s_axil_wstrb_i),
      .s_axil_wvalid_i  (s_axil_wvalid_i),
      .s_axil_wready_o  (s_axil_wready_o),
      .s_axil_bresp_o   (s_axil_bresp_o),
      .s_axil_bvalid_o  (s_axil_bvalid_o),
      .s_axil_bready_i  (s_axil_bready_i),
      .s_axil_araddr_i  (s_axil_araddr_i),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (s_axil_arready_o),
      .s_axil_rdata_o   (s_axil_rdata_o),
      .s_axil_rresp_o   (s_axil_rresp_o),
      .s_axil_rvalid_o  (s_axil_rvalid_o),
      .s_axil_rready_i  (s_axil_rready_i),
      .ctrl_o           (ctrl),
      .irq_mask_o       (irq_mask_o),
      .irq_coalesce_o   (irq_coalesce_o),
      .irq_clear_o      (irq_clear_o),
      .irq_status_i     (irq_status_i),
      .irq_err_set_o    (irq_err_set_o),
      .ring_addr_o      (ring_addr),
      .ring_size_o      (ring_size),
      .ring_prod_o      (ring_prod),
      .ring_cons_i      (ring_cons),
      .ring_halted_i    (ring_halted),
      .cpl_addr_o       (cpl_addr_o),
      .cpl_size_o       (cpl_size_o),
      .cpl_cons_o       (cpl_cons_o),
      .cpl_prod_i       (cpl_prod_i),
      .tag_cfg_we_o     (tag_cfg_we_o),
      .tag_cfg_idx_o    (tag_cfg_idx_o),
      .tag_cfg_o        (tag_cfg_o),
      .tag_arm_wait_o   (tag_arm_wait_o),
      .tag_arm_wait_idx_o(tag_arm_wait_idx_o),
      .tag_state_i      (tag_state_i),
      .tag_readers_i    (tag_readers_i),
      .pool_count_i     (pool_count_i),
      .result_idle_i    (result_idle_i),
      .fetch_err_i      (fetch_err),
      .fetch_err_addr_i (fetch_err_addr),
      .err_event_i      (err_event_i),
      .err_result_addr_i(err_result_addr_i),
      .err_tag_i        (err_tag_i),
      .res_events_i     (res_events_i),
      .core_busy_i      (core_busy_i),
      .slot_strobe_i    (slot_strobe_i)
  );

  assign ctrl_o = ctrl;

  // --------------------------------------------------------------------------
  // Descriptor fetch
  // --------------------------------------------------------------------------

  logic       fetch_ar_valid;
  logic       fetch_ar_ready;
  mem_cmd_t   fetch_ar;
  logic       fetch_r_valid;
  mem_rdata_t read_data;

  gw_host_fetch u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctrl_i        (ctrl),
      .ring_addr_i   (ring_addr),
      .ring_size_i   (ring_size),
      .ring_prod_i   (ring_prod),
      .ring_cons_o   (ring_cons),
      .ring_halted_o (ring_halted),
      .desc_valid_o  (desc_valid_o),
      .desc_ready_i  (desc_ready_i),
      .desc_o        (desc_o),
      .pool_credit_i (pool_credit_i),
      .mem_ar_valid_o(fetch_ar_valid),
      .mem_ar_ready_i(fetch_ar_ready),
      .mem_ar_o      (fetch_ar),
      .mem_r_valid_i (fetch_r_valid),
      .mem_r_ready_o (),
      .mem_r_i       (read_data),
      .err_o         (fetch_err),
      .err_addr_o    (fetch_err_addr)
  );

  // --------------------------------------------------------------------------
  // Memory-port arbiter
  // --------------------------------------------------------------------------

  // The fetch engine stands in for the REQ_DESC requester and never writes.
  logic       [NUM_REQ-1:0] ar_valid;
  logic       [NUM_REQ-1:0] ar_ready;
  mem_cmd_t   [NUM_REQ-1:0] ar_cmd;
  logic       [NUM_REQ-1:0] r_valid;
  logic       [NUM_REQ-1:0] r_ready;
  logic       [NUM_REQ-1:0] aw_valid;
  logic       [NUM_REQ-1:0] aw_ready;
  mem_cmd_t   [NUM_REQ-1:0] aw_cmd;
  logic       [NUM_REQ-1:0] w_valid;
  logic       [NUM_REQ-1:0] w_ready;
  mem_wdata_t [NUM_REQ-1:0] w_data;
  logic       [NUM_REQ-1:0] b_valid;
  logic       [NUM_REQ-1:0] b_ready;

  always_comb begin
    ar_valid           = req_ar_valid_i;
    ar_cmd             = req_ar_i;
    r_ready            = req_r_ready_i;
    aw_valid           = req_aw_valid_i;
    aw_cmd             = req_aw_i;
    w_valid            = req_w_valid_i;
    w_data             = req_w_i;
    b_ready            = req_b_ready_i;
    ar_valid[REQ_DESC] = fetch_ar_valid;
    ar_cmd[REQ_DESC]   = fetch_ar;
    r_ready[REQ_DESC]  = 1'b1;
    aw_valid[REQ_DESC] = 1'b0;
    aw_cmd[REQ_DESC]   = '0;
    w_valid[REQ_DESC]  = 1'b0;
    w_data[REQ_DESC]   = '0;
    b_ready[REQ_DESC]  = 1'b1;
  end

  assign fetch_ar_ready = ar_ready[REQ_DESC];
  assign fetch_r_valid  = r_valid[REQ_DESC];
  assign req_r_o        = read_data;

  always_comb begin
    req_ar_ready_o           = ar_ready;
    req_r_valid_o            = r_valid;
    req_aw_ready_o           = aw_ready;
    req_w_ready_o            = w_ready;
    req_b_valid_o            = b_valid;
    req_ar_ready_o[REQ_DESC] = 1'b0;
    req_r_valid_o[REQ_DESC]  = 1'b0;
    req_aw_ready_o[REQ_DESC] = 1'b0;
    req_w_ready_o[REQ_DESC]  = 1'b0;
    req_b_valid_o[REQ_DESC]  = 1'b0;
  end

  gw_host_arb u_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_ar_valid_i (ar_valid),
      .req_ar_ready_o (ar_ready),
      .req_ar_i       (ar_cmd),
      .req_r_valid_o  (r_valid),
      .req_r_ready_i  (r_ready),
      .req_r_o        (read_data),
      .req_aw_valid_i (aw_valid),
      .req_aw_ready_o (aw_ready),
      .req_aw_i       (aw_cmd),
      .req_w_valid_i  (w_valid),
      .req_w_ready_o  (w_ready),
      .req_w_i        (w_data),
      .req_b_valid_o  (b_valid),
      .req_b_ready_i  (b_ready),
      .req_b_resp_o   (req_b_resp_o),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_NEVER(a_desc_port_unused,
                   req_ar_valid_i[REQ_DESC] || req_aw_valid_i[REQ_DESC] || req_w_valid_i[REQ_DESC],
                   clk_i, rst_ni)

endmodule
