// ============================================================================
// gw_top.sv : polar codec subsystem top level
// ============================================================================

module gw_top #(
  parameter int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
  parameter int unsigned LANES     = gw_cfg_pkg::LANES,
  parameter int unsigned LMAX      = gw_cfg_pkg::LMAX,
  parameter int unsigned NMAX_DEC  = gw_cfg_pkg::NMAX_DEC,
  parameter int unsigned NMAX_ENC  = gw_cfg_pkg::NMAX_ENC
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // register port
  input  logic [gw_pkg::REG_ADDR_W-1:0]     s_axil_awaddr_i,
  input  logic [2:0]                        s_axil_awprot_i,
  input  logic                              s_axil_awvalid_i,
  output logic                              s_axil_awready_o,
  input  logic [31:0]                       s_axil_wdata_i,
  input  logic [3:0]                        s_axil_wstrb_i,
  input  logic                              s_axil_wvalid_i,
  output logic                              s_axil_wready_o,
  output logic [1:0]                        s_axil_bresp_o,
  output logic                              s_axil_bvalid_o,
  input  logic                              s_axil_bready_i,
  input  logic [gw_pkg::REG_ADDR_W-1:0]     s_axil_araddr_i,
  input  logic [2:0]                        s_axil_arprot_i,
  input  logic                              s_axil_arvalid_i,
  output logic                              s_axil_arready_o,
  output logic [31:0]                       s_axil_rdata_o,
  output logic [1:0]                        s_axil_rresp_o,
  output logic                              s_axil_rvalid_o,
  input  logic                              s_axil_rready_i,

  // memory port
  output logic [gw_pkg::MEM_ID_W-1:0]       m_axi_awid_o,
  output logic [gw_pkg::ADDR_W-1:0]         m_axi_awaddr_o,
  output logic [7:0]                        m_axi_awlen_o,
  output logic [2:0]                        m_axi_awsize_o,
  output logic [1:0]                        m_axi_awburst_o,
  output logic                              m_axi_awvalid_o,
  input  logic                              m_axi_awready_i,
  output logic [gw_pkg::MEM_DATA_W-1:0]     m_axi_wdata_o,
  output logic [gw_pkg::MEM_STRB_W-1:0]     m_axi_wstrb_o,
  output logic                              m_axi_wlast_o,
  output logic                              m_axi_wvalid_o,
  input  logic                              m_axi_wready_i,
  input  logic [gw_pkg::MEM_ID_W-1:0]       m_axi_bid_i,
  input  logic [1:0]                        m_axi_bresp_i,
  input  logic                              m_axi_bvalid_i,
  output logic                              m_axi_bready_o,
  output logic [gw_pkg::MEM_ID_W-1:0]       m_axi_arid_o,
  output logic [gw_pkg::ADDR_W-1:0]         m_axi_araddr_o,
  output logic [7:0]                        m_axi_arlen_o,
  output logic [2:0]                        m_axi_arsize_o,
  output logic [1:0]                        m_axi_arburst_o,
  output logic                              m_axi_arvalid_o,
  input  logic                              m_axi_arready_i,
  input  logic [gw_pkg::MEM_ID_W-1:0]       m_axi_rid_i,
  input  logic [gw_pkg::MEM_DATA_W-1:0]     m_axi_rdata_i,
  input  logic [1:0]                        m_axi_rresp_i,
  input  logic                              m_axi_rlast_i,
  input  logic                              m_axi_rvalid_i,
  output logic                              m_axi_rready_o,

  // LLR stream
  input  logic [63:0]                       s_axis_tdata_i,
  input  logic [3:0]                        s_axis_tuser_i,
  input  logic                              s_axis_tlast_i,
  input  logic                              s_axis_tvalid_i,
  output logic                              s_axis_tready_o,

  // slot timer
  input  logic                              slot_strobe_i,
  input  logic [gw_pkg::CYCLE_W-1:0]        cycle_count_i,

  // interrupt
  output logic                              irq_o
);

  import gw_pkg::*;

  `include "gw_assert.svh"

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  logic rst_n;

  gw_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------

  // reject queue entries of the result writer, sent as credits
  localparam int unsigned RES_REJ_DEPTH = 4;

  // memory-port requesters
  logic       [NUM_REQ-1:0] req_ar_valid;
  logic       [NUM_REQ-1:0] req_ar_ready;
  mem_cmd_t   [NUM_REQ-1:0] req_ar;
  logic       [NUM_REQ-1:0] req_r_valid;
  logic       [NUM_REQ-1:0] req_r_ready;
  mem_rdata_t               req_r;
  logic       [NUM_REQ-1:0] req_aw_valid;
  logic       [NUM_REQ-1:0] req_aw_ready;
  mem_cmd_t   [NUM_REQ-1:0] req_aw;
  logic       [NUM_REQ-1:0] req_w_valid;
  logic       [NUM_REQ-1:0] req_w_ready;
  mem_wdata_t [NUM_REQ-1:0] req_w;
  logic       [NUM_REQ-1:0] req_b_valid;
  logic       [NUM_REQ-1:0] req_b_ready;
  logic       [1:0]         req_b_resp;

  // control and status
  ctrl_t                            ctrl;
  logic [1:0]                       irq_mask;
  logic [7:0]                       irq_coalesce;
  logic [1:0]                       irq_clear;
  logic [1:0]                       irq_status;
  logic [ADDR_W-1:0]                cpl_addr;
  logic [RING_IDX_W-1:0]            cpl_size;
  logic [RING_IDX_W-1:0]            cpl_cons;
  logic [RING_IDX_W-1:0]            cpl_prod;
  logic                             tag_cfg_we;
  logic [3:0]                       tag_cfg_idx;
  tag_cfg_t                         tag_cfg;
  logic                             tag_arm_wait;
  logic [3:0]                       tag_arm_wait_idx;
  tag_state_t [NUM_TAGS-1:0]        tag_state;
  logic [NUM_TAGS-1:0][4:0]         tag_readers;

  // descriptors
  logic                             desc_valid;
  logic                             desc_ready;
  desc_entry_t                      desc;
  logic [NUM_RINGS-1:0]             pool_credit;
  logic [4:0]                       pool_count;

  // recovery and construction
  logic                             rec_req_valid;
  logic                             rec_req_ready;
  rec_req_t                         rec_req;
  logic                             rec_done_valid;
  rec_done_t                        rec_done;
  logic [NUM_CORES-1:0]             llr_wr_valid;
  llr_wr_t [NUM_CORES-1:0]          llr_wr;
  logic                             con_req_valid;
  logic                             con_req_ready;
  con_req_t                         con_req;
  logic                             con_done_valid;
  con_done_t                        con_done;
  logic [NUM_CORES:0]               slot_wr_valid;
  slot_wr_t                         slot_wr;

  // cores
  logic [NUM_CORES-1:0]             core_start;
  core_job_t [NUM_CORES-1:0]        core_job;
  logic [NUM_CORES-1:0]             core_done;
  logic [NUM_CORES-1:0]             core_busy;
  logic [NUM_CORES-1:0]             core_slot_free;
  logic [NUM_CORES-1:0]             core_slot_free_idx;
  logic [NUM_CORES-1:0]             core_res_valid;
  logic [NUM_CORES-1:0]             core_res_ready;
  core_res_t [NUM_CORES-1:0]        core_res;
  logic [NUM_CORES-1:0]             core_pay_valid;
  logic [NUM_CORES-1:0]             core_pay_ready;
  logic [NUM_CORES-1:0][MEM_DATA_W-1:0] core_pay_data;
  logic [NUM_CORES-1:0]             core_pay_last;

  // encoder
  logic                             enc_job_valid;
  logic                             enc_job_ready;
  enc_job_t                         enc_job;
  logic                             enc_loaded;
  logic                             enc_start;
  logic                             enc_drop;
  logic                             enc_done;
  logic                             enc_idle;
  logic                             enc_res_valid;
  logic                             enc_res_ready;
  enc_res_t                         enc_res;

  // result writer
  logic                             res_job_valid;
  logic                             res_job_ready;
  res_job_t                         res_job;
  logic                             res_rej_free;
  logic [NUM_CORES*JOB_SLOTS-1:0]   res_ctx_free;
  logic                             res_enc_free;
  res_events_t                      res_events;
  logic                             res_idle;
  logic                             irq_err_set;

  // errors
  logic [NUM_ERR-1:0]               intake_err;
  logic [NUM_ERR-1:0]               rec_err;
  logic [NUM_ERR-1:0]               enc_err;
  logic [NUM_ERR-1:0]               res_err;
  logic [NUM_ERR-1:0]               err_event;
  logic [ADDR_W-1:0]                err_result_addr;
  logic [3:0]                       err_tag;

  assign err_event = intake_err | rec_err | enc_err | res_err;

  // descriptor fetch is internal to gw_host
  assign req_ar_valid[REQ_DESC] = 1'b0;
  assign req_ar[REQ_DESC]       = '0;
  assign req_r_ready[REQ_DESC]  = 1'b0;
  assign req_aw_valid[REQ_DESC] = 1'b0;
  assign req_aw[REQ_DESC]       = '0;
  assign req_w_valid[REQ_DESC]  = 1'b0;
  assign req_w[REQ_DESC]        = '0;
  assign req_b_ready[REQ_DESC]  = 1'b0;

  // read-only and write-only requesters
  assign req_aw_valid[REQ_REC]    = 1'b0;
  assign req_aw[REQ_REC]          = '0;
  assign req_w_valid[REQ_REC]     = 1'b0;
  assign req_w[REQ_REC]           = '0;
  assign req_b_ready[REQ_REC]     = 1'b0;
  assign req_ar_valid[REQ_RESULT] = 1'b0;
  assign req_ar[REQ_RESULT]       = '0;
  assign req_r_ready[REQ_RESULT]  = 1'b0;


  // --------------------------------------------------------------------------
  // Registers and host ports
  // --------------------------------------------------------------------------

  gw_host #(
    .NUM_CORES (NUM_CORES)
  ) u_host (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .s_axil_awaddr_i   (s_axil_awaddr_i),
    .s_axil_awprot_i   (s_axil_awprot_i),
    .s_axil_awvalid_i  (s_axil_awvalid_i),
    .s_axil_awready_o  (s_axil_awready_o),
    .s_axil_wdata_i    (s_axil_wdata_i),
    .s_axil_wstrb_i    (s_axil_wstrb_i),
    .s_axil_wvalid_i   (s_axil_wvalid_i),
    .s_axil_wready_o   (s_axil_wready_o),
    .s_axil_bresp_o    (s_axil_bresp_o),
    .s_axil_bvalid_o   (s_axil_bvalid_o),
    .s_axil_bready_i   (s_axil_bready_i),
    .s_axil_araddr_i   (s_axil_araddr_i),
    .s_axil_arprot_i   (s_axil_arprot_i),
    .s_axil_arvalid_i  (s_axil_arvalid_i),
    .s_axil_arready_o  (s_axil_arready_o),
    .s_axil_rdata_o    (s_axil_rdata_o),
    .s_axil_rresp_o    (s_axil_rresp_o),
    .s_axil_rvalid_o   (s_axil_rvalid_o),
    .s_axil_rready_i   (s_axil_rready_i),
    .m_axi_awid_o      (m_axi_awid_o),
    .m_axi_awaddr_o    (m_axi_awaddr_o),
    .m_axi_awlen_o     (m_axi_awlen_o),
    .m_axi_awsize_o    (m_axi_awsize_o),
    .m_axi_awburst_o   (m_axi_awburst_o),
    .m_axi_awvalid_o   (m_axi_awvalid_o),
    .m_axi_awready_i   (m_axi_awready_i),
    .m_axi_wdata_o     (m_axi_wdata_o),
    .m_axi_wstrb_o     (m_axi_wstrb_o),
    .m_axi_wlast_o     (m_axi_wlast_o),
    .m_axi_wvalid_o    (m_axi_wvalid_o),
    .m_axi_wready_i    (m_axi_wready_i),
    .m_axi_bid_i       (m_axi_bid_i),
    .m_axi_bresp_i     (m_axi_bresp_i),
    .m_axi_bvalid_i    (m_axi_bvalid_i),
    .m_axi_bready_o    (m_axi_bready_o),
    .m_axi_arid_o      (m_axi_arid_o),
    .m_axi_araddr_o    (m_axi_araddr_o),
    .m_axi_arlen_o     (m_axi_arlen_o),
    .m_axi_arsize_o    (m_axi_arsize_o),
    .m_axi_arburst_o   (m_axi_arburst_o),
    .m_axi_arvalid_o   (m_axi_arvalid_o),
    .m_axi_arready_i   (m_axi_arready_i),
    .m_axi_rid_i       (m_axi_rid_i),
    .m_axi_rdata_i     (m_axi_rdata_i),
    .m_axi_rresp_i     (m_axi_rresp_i),
    .m_axi_rlast_i     (m_axi_rlast_i),
    .m_axi_rvalid_i    (m_axi_rvalid_i),
    .m_axi_rready_o    (m_axi_rready_o),
    .req_ar_valid_i    (req_ar_valid),
    .req_ar_ready_o    (req_ar_ready),
    .req_ar_i          (req_ar),
    .req_r_valid_o     (req_r_valid),
    .req_r_ready_i     (req_r_ready),
    .req_r_o           (req_r),
    .req_aw_valid_i    (req_aw_valid),
    .req_aw_ready_o    (req_aw_ready),
    .req_aw_i          (req_aw),
    .req_w_valid_i     (req_w_valid),
    .req_w_ready_o     (req_w_ready),
    .req_w_i           (req_w),
    .req_b_valid_o     (req_b_valid),
    .req_b_ready_i     (req_b_ready),
    .req_b_resp_o      (req_b_resp),
    .slot_strobe_i     (slot_strobe_i),
    .ctrl_o            (ctrl),
    .irq_mask_o        (irq_mask),
    .irq_coalesce_o    (irq_coalesce),
    .irq_clear_o       (irq_clear),
    .irq_status_i      (irq_status),
    .cpl_addr_o        (cpl_addr),
    .cpl_size_o        (cpl_size),
    .cpl_cons_o        (cpl_cons),
    .cpl_prod_i        (cpl_prod),
    .tag_cfg_we_o      (tag_cfg_we),
    .tag_cfg_idx_o     (tag_cfg_idx),
    .tag_cfg_o         (tag_cfg),
    .tag_arm_wait_o    (tag_arm_wait),
    .tag_arm_wait_idx_o(tag_arm_wait_idx),
    .tag_state_i       (tag_state),
    .tag_readers_i     (tag_readers),
    .desc_valid_o      (desc_valid),
    .desc_ready_i      (desc_ready),
    .desc_o            (desc),
    .pool_credit_i     (pool_credit),
    .pool_count_i      (pool_count),
    .err_event_i       (err_event),
    .err_result_addr_i (err_result_addr),
    .err_tag_i         (err_tag),
    .res_events_i      (res_events),
    .core_busy_i       (core_busy),
    .result_idle_i     (res_idle),
    .irq_err_set_o     (irq_err_set)
  );

  // --------------------------------------------------------------------------
  // Exact-time scheduler
  // --------------------------------------------------------------------------

  gw_sched #(
    .NUM_CORES  (NUM_CORES),
    .LANES      (LANES),
    .REJ_CREDITS(RES_REJ_DEPTH)
  ) u_sched (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .cycle_count_i        (cycle_count_i),
    .ctrl_i               (ctrl),
    .desc_valid_i         (desc_valid),
    .desc_ready_o         (desc_ready),
    .desc_i               (desc),
    .pool_credit_o        (pool_credit),
    .pool_count_o         (pool_count),
    .tag_state_i          (tag_state),
    .tag_readers_o        (tag_readers),
    .rec_req_valid_o      (rec_req_valid),
    .rec_req_ready_i      (rec_req_ready),
    .rec_req_o            (rec_req),
    .rec_done_valid_i     (rec_done_valid),
    .rec_done_i           (rec_done),
    .con_req_valid_o      (con_req_valid),
    .con_req_ready_i      (con_req_ready),
    .con_req_o            (con_req),
    .con_done_valid_i     (con_done_valid),
    .con_done_i           (con_done),
    .core_start_o         (core_start),
    .core_job_o           (core_job),
    .core_done_i          (core_done),
    .core_slot_free_i     (core_slot_free),
    .core_slot_free_idx_i (core_slot_free_idx),
    .enc_job_valid_o      (enc_job_valid),
    .enc_job_ready_i      (enc_job_ready),
    .enc_job_o            (enc_job),
    .enc_loaded_i         (enc_loaded),
    .enc_start_o          (enc_start),
    .enc_drop_o           (enc_drop),
    .enc_done_i           (enc_done),
    .enc_idle_i           (enc_idle),
    .res_job_valid_o      (res_job_valid),
    .res_job_ready_i      (res_job_ready),
    .res_job_o            (res_job),
    .res_rej_free_i       (res_rej_free),
    .res_ctx_free_i       (res_ctx_free),
    .res_enc_free_i       (res_enc_free)
  );

  // --------------------------------------------------------------------------
  // LLR intake
  // --------------------------------------------------------------------------

  gw_intake u_intake (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (s_axis_tready_o),
    .tag_cfg_we_i    (tag_cfg_we),
    .tag_cfg_idx_i   (tag_cfg_idx),
    .tag_cfg_i       (tag_cfg),
    .tag_arm_wait_i  (tag_arm_wait),
    .tag_arm_wait_idx_i(tag_arm_wait_idx),
    .tag_state_o     (tag_state),
    .tag_readers_i   (tag_readers),
    .mem_ar_valid_o  (req_ar_valid[REQ_INTAKE]),
    .mem_ar_ready_i  (req_ar_ready[REQ_INTAKE]),
    .mem_ar_o        (req_ar[REQ_INTAKE]),
    .mem_r_valid_i   (req_r_valid[REQ_INTAKE]),
    .mem_r_ready_o   (req_r_ready[REQ_INTAKE]),
    .mem_r_i         (req_r),
    .mem_aw_valid_o  (req_aw_valid[REQ_INTAKE]),
    .mem_aw_ready_i  (req_aw_ready[REQ_INTAKE]),
    .mem_aw_o        (req_aw[REQ_INTAKE]),
    .mem_w_valid_o   (req_w_valid[REQ_INTAKE]),
    .mem_w_ready_i   (req_w_ready[REQ_INTAKE]),
    .mem_w_o         (req_w[REQ_INTAKE]),
    .mem_b_valid_i   (req_b_valid[REQ_INTAKE]),
    .mem_b_ready_o   (req_b_ready[REQ_INTAKE]),
    .mem_b_resp_i    (req_b_resp),
    .err_o           (intake_err),
    .err_tag_o       (err_tag)
  );

  // --------------------------------------------------------------------------
  // Rate recovery
  // --------------------------------------------------------------------------

  gw_recovery #(
    .NUM_CORES (NUM_CORES)
  ) u_recovery (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .req_valid_i    (rec_req_valid),
    .req_ready_o    (rec_req_ready),
    .req_i          (rec_req),
    .done_valid_o   (rec_done_valid),
    .done_o         (rec_done),
    .mem_ar_valid_o (req_ar_valid[REQ_REC]),
    .mem_ar_ready_i (req_ar_ready[REQ_REC]),
    .mem_ar_o       (req_ar[REQ_REC]),
    .mem_r_valid_i  (req_r_valid[REQ_REC]),
    .mem_r_ready_o  (req_r_ready[REQ_REC]),
    .mem_r_i        (req_r),
    .llr_wr_valid_o (llr_wr_valid),
    .llr_wr_o       (llr_wr),
    .err_o          (rec_err)
  );

  // --------------------------------------------------------------------------
  // Code construction
  // --------------------------------------------------------------------------

  gw_construct #(
    .NUM_CORES (NUM_CORES),
    .LANES     (LANES)
  ) u_construct (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .req_valid_i     (con_req_valid),
    .req_ready_o     (con_req_ready),
    .req_i           (con_req),
    .done_valid_o    (con_done_valid),
    .done_o          (con_done),
    .slot_wr_valid_o (slot_wr_valid),
    .slot_wr_o       (slot_wr)
  );

  // --------------------------------------------------------------------------
  // Decoder cores
  // --------------------------------------------------------------------------

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core

    // ------------------------------------------------------------------------
    // Boundary registers
    // ------------------------------------------------------------------------

    // Every core keeps its own copy of the front-end writes, loaded only on
    // its own valid, so synthesis cannot merge the copies and the long wires
    // end at the core. The last write of a half or slot now lands in the
    // cycle of rec_done or con_done, and admission waits for both.
    logic     slot_wr_valid_q;
    slot_wr_t slot_wr_q;
    logic     llr_wr_valid_q;
    llr_wr_t  llr_wr_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        slot_wr_valid_q <= 1'b0;
        llr_wr_valid_q  <= 1'b0;
      end else begin
        slot_wr_valid_q <= slot_wr_valid[core];
        llr_wr_valid_q  <= llr_wr_valid[core];
      end
    end

    always_ff @(posedge clk_i) begin
      if (slot_wr_valid[core]) slot_wr_q <= slot_wr;
      if (llr_wr_valid[core]) llr_wr_q <= llr_wr[core];
    end

    gw_core #(
      .LANES    (LANES),
      .LMAX     (LMAX),
      .NMAX_DEC (NMAX_DEC)
    ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .slot_wr_valid_i (slot_wr_valid_q),
      .slot_wr_i       (slot_wr_q),
      .llr_wr_valid_i  (llr_wr_valid_q),
      .llr_wr_i        (llr_wr_q),
      .start_i         (core_start[core]),
      .job_i           (core_job[core]),
      .clk_on_i        (ctrl.clk_on),
      .done_o          (core_done[core]),
      .busy_o          (core_busy[core]),
      .slot_free_o     (core_slot_free[core]),
      .slot_free_idx_o (core_slot_free_idx[core]),
      .res_valid_o     (core_res_valid[core]),
      .res_ready_i     (core_res_ready[core]),
      .res_o           (core_res[core]),
      .pay_valid_o     (core_pay_valid[core]),
      .pay_ready_i     (core_pay_ready[core]),
      .pay_data_o      (core_pay_data[core]),
      .pay_last_o      (core_pay_last[core])
    );

`ifndef SYNTHESIS

    // ------------------------------------------------------------------------
    // Write to start spacing
    // ------------------------------------------------------------------------

    // cycles since the last boundary write of each half and job slot
    localparam int unsigned QUIET_MAX = 15;

    logic [HALVES-1:0][3:0]    half_quiet_q;
    logic [JOB_SLOTS-1:0][3:0] slot_quiet_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        half_quiet_q <= '{default: 4'(QUIET_MAX)};
        slot_quiet_q <= '{default: 4'(QUIET_MAX)};
      end else begin
        for (int half = 0; half < HALVES; half++) begin
          if (llr_wr_valid_q && (llr_wr_q.half == 1'(half))) begin
            half_quiet_q[half] <= 4'd1;
          end else if (half_quiet_q[half] != 4'(QUIET_MAX)) begin
            half_quiet_q[half] <= half_quiet_q[half] + 4'd1;
          end
        end
        for (int slot = 0; slot < JOB_SLOTS; slot++) begin
          if (slot_wr_valid_q && (slot_wr_q.slot == 1'(slot))) begin
            slot_quiet_q[slot] <= 4'd1;
          end else if (slot_quiet_q[slot] != 4'(QUIET_MAX)) begin
            slot_quiet_q[slot] <= slot_quiet_q[slot] + 4'd1;
          end
        end
      end
    end

    // The start pulse comes one cycle ahead of the start, so a job's half
    // and slot must have been quiet for the whole admission latency.
    `GW_ASSERT_NEVER(start_after_llr_write,
                     core_start[core] && (32'(half_quiet_q[core_job[core].half]) < ADMIT_LATENCY),
                     clk_i, rst_n)
    `GW_ASSERT_NEVER(start_after_slot_write,
                     core_start[core] && (32'(slot_quiet_q[core_job[core].slot]) < ADMIT_LATENCY),
                     clk_i, rst_n)

`endif

  end

  // --------------------------------------------------------------------------
  // Encoder
  // --------------------------------------------------------------------------

  gw_enc #(
    .NMAX_ENC  (NMAX_ENC)
  ) u_enc (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .job_valid_i    (enc_job_valid),
    .job_ready_o    (enc_job_ready),
    .job_i          (enc_job),
    .loaded_o       (enc_loaded),
    .start_i        (enc_start),
    .drop_i         (enc_drop),
    .done_o         (enc_done),
    .idle_o         (enc_idle),
    .map_wr_valid_i (slot_wr_valid[NUM_CORES]),
    .map_wr_i       (slot_wr),
    .mem_ar_valid_o (req_ar_valid[REQ_ENC]),
    .mem_ar_ready_i (req_ar_ready[REQ_ENC]),
    .mem_ar_o       (req_ar[REQ_ENC]),
    .mem_r_valid_i  (req_r_valid[REQ_ENC]),
    .mem_r_ready_o  (req_r_ready[REQ_ENC]),
    .mem_r_i        (req_r),
    .mem_aw_valid_o (req_aw_valid[REQ_ENC]),
    .mem_aw_ready_i (req_aw_ready[REQ_ENC]),
    .mem_aw_o       (req_aw[REQ_ENC]),
    .mem_w_valid_o  (req_w_valid[REQ_ENC]),
    .mem_w_ready_i  (req_w_ready[REQ_ENC]),
    .mem_w_o        (req_w[REQ_ENC]),
    .mem_b_valid_i  (req_b_valid[REQ_ENC]),
    .mem_b_ready_o  (req_b_ready[REQ_ENC]),
    .mem_b_resp_i   (req_b_resp),
    .res_valid_o    (enc_res_valid),
    .res_ready_i    (enc_res_ready),
    .res_o          (enc_res),
    .err_o          (enc_err)
  );

  // --------------------------------------------------------------------------
  // Result writer
  // --------------------------------------------------------------------------

  gw_result #(
    .NUM_CORES (NUM_CORES),
    .REJ_DEPTH (RES_REJ_DEPTH)
  ) u_result (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .cycle_count_i    (cycle_count_i),
    .slot_strobe_i    (slot_strobe_i),
    .job_valid_i      (res_job_valid),
    .job_ready_o      (res_job_ready),
    .job_i            (res_job),
    .rej_free_o       (res_rej_free),
    .ctx_free_o       (res_ctx_free),
    .enc_free_o       (res_enc_free),
    .core_done_i      (core_done),
    .core_res_valid_i (core_res_valid),
    .core_res_ready_o (core_res_ready),
    .core_res_i       (core_res),
    .core_pay_valid_i (core_pay_valid),
    .core_pay_ready_o (core_pay_ready),
    .core_pay_data_i  (core_pay_data),
    .core_pay_last_i  (core_pay_last),
    .enc_done_i       (enc_done),
    .enc_res_valid_i  (enc_res_valid),
    .enc_res_ready_o  (enc_res_ready),
    .enc_res_i        (enc_res),
    .cpl_addr_i       (cpl_addr),
    .cpl_size_i       (cpl_size),
    .cpl_cons_i       (cpl_cons),
    .cpl_prod_o       (cpl_prod),
    .irq_mask_i       (irq_mask),
    .irq_coalesce_i   (irq_coalesce),
    .irq_clear_i      (irq_clear),
    .irq_status_o     (irq_status),
    .irq_o            (irq_o),
    .mem_aw_valid_o   (req_aw_valid[REQ_RESULT]),
    .mem_aw_ready_i   (req_aw_ready[REQ_RESULT]),
    .mem_aw_o         (req_aw[REQ_RESULT]),
    .mem_w_valid_o    (req_w_valid[REQ_RESULT]),
    .mem_w_ready_i    (req_w_ready[REQ_RESULT]),
    .mem_w_o          (req_w[REQ_RESULT]),
    .mem_b_valid_i    (req_b_valid[REQ_RESULT]),
    .mem_b_ready_o    (req_b_ready[REQ_RESULT]),
    .mem_b_resp_i     (req_b_resp),
    .events_o         (res_events),
    .err_o            (res_err),
    .err_addr_o       (err_result_addr),
    .irq_err_set_i    (irq_err_set),
    .idle_o           (res_idle)
  );

  // Core numbers are two bits wide, and the result slots follow the
  // package's core count.
  if ((NUM_CORES < 2) || (NUM_CORES > 3) || (NUM_CORES != gw_cfg_pkg::NUM_CORES)) begin : g_core_check
    $error("gw_top: NUM_CORES must be 2 or 3 and match gw_cfg_pkg");
  end

endmodule
