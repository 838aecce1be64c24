// ============================================================================
// gw_host_arb.sv : memory-port arbiter for the AXI4 manager
// ============================================================================

`include "gw_assert.svh"

module gw_host_arb
  import gw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // requesters
    input  logic       [NUM_REQ-1:0] req_ar_valid_i,
    output logic       [NUM_REQ-1:0] req_ar_ready_o,
    input  mem_cmd_t   [NUM_REQ-1:0] req_ar_i,
    output logic       [NUM_REQ-1:0] req_r_valid_o,
    input  logic       [NUM_REQ-1:0] req_r_ready_i,
    output mem_rdata_t               req_r_o,
    input  logic       [NUM_REQ-1:0] req_aw_valid_i,
    output logic       [NUM_REQ-1:0] req_aw_ready_o,
    input  mem_cmd_t   [NUM_REQ-1:0] req_aw_i,
    input  logic       [NUM_REQ-1:0] req_w_valid_i,
    output logic       [NUM_REQ-1:0] req_w_ready_o,
    input  mem_wdata_t [NUM_REQ-1:0] req_w_i,
    output logic       [NUM_REQ-1:0] req_b_valid_o,
    input  logic       [NUM_REQ-1:0] req_b_ready_i,
    output logic       [        1:0] req_b_resp_o,

    // AXI4 manager
    output logic [  MEM_ID_W-1:0] m_axi_awid_o,
    output logic [    ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [MEM_DATA_W-1:0] m_axi_wdata_o,
    output logic [MEM_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  MEM_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    output logic [  MEM_ID_W-1:0] m_axi_arid_o,
    output logic [    ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [  MEM_ID_W-1:0] m_axi_rid_i,
    input  logic [MEM_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o
);

  localparam int unsigned REQ_W = $clog2(NUM_REQ);
  localparam int unsigned W_ORDER = 4;
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'd1;

  typedef logic [REQ_W-1:0] req_idx_t;

  // round robin, first requester after the last grant
  function automatic req_idx_t rr_pick(input logic [NUM_REQ-1:0] request, input req_idx_t last);
    req_idx_t pick;
    req_idx_t index;
    pick = last;
    for (int unsigned step = NUM_REQ; step >= 1; step--) begin
      index = (32'(last) + step >= NUM_REQ) ? req_idx_t'(32'(last) + step - NUM_REQ)
                                            : req_idx_t'(32'(last) + step);
      if (request[index]) begin
        pick = index;
      end
    end
    return pick;
  endfunction

  // --------------------------------------------------------------------------
  // Requester slices
  // --------------------------------------------------------------------------

  // Every request enters through a register slice, so the grants below see
  // only registered valids and each requester sees a registered ready.
  logic       [NUM_REQ-1:0] ar_valid;
  logic       [NUM_REQ-1:0] ar_ready;
  mem_cmd_t   [NUM_REQ-1:0] ar_cmd;
  logic       [NUM_REQ-1:0] aw_valid;
  logic       [NUM_REQ-1:0] aw_ready;
  mem_cmd_t   [NUM_REQ-1:0] aw_cmd;
  logic       [NUM_REQ-1:0] w_valid;
  logic       [NUM_REQ-1:0] w_ready;
  mem_wdata_t [NUM_REQ-1:0] w_data;

  for (genvar index = 0; index < NUM_REQ; index++) begin : g_slice
    gw_host_skid #(
        .WIDTH($bits(mem_cmd_t))
    ) u_ar_req (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (req_ar_valid_i[index]),
        .in_ready_o (req_ar_ready_o[index]),
        .in_data_i  (req_ar_i[index]),
        .out_valid_o(ar_valid[index]),
        .out_ready_i(ar_ready[index]),
        .out_data_o (ar_cmd[index])
    );

    gw_host_skid #(
        .WIDTH($bits(mem_cmd_t))
    ) u_aw_req (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (req_aw_valid_i[index]),
        .in_ready_o (req_aw_ready_o[index]),
        .in_data_i  (req_aw_i[index]),
        .out_valid_o(aw_valid[index]),
        .out_ready_i(aw_ready[index]),
        .out_data_o (aw_cmd[index])
    );

    gw_host_skid #(
        .WIDTH($bits(mem_wdata_t))
    ) u_w_req (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (req_w_valid_i[index]),
        .in_ready_o (req_w_ready_o[index]),
        .in_data_i  (req_w_i[index]),
        .out_valid_o(w_valid[index]),
        .out_ready_i(w_ready[index]),
        .out_data_o (w_data[index])
    );
  end

  // --------------------------------------------------------------------------
  // Read address
  // --------------------------------------------------------------------------

  localparam int unsigned CMD_W = MEM_ID_W + $bits(mem_cmd_t);

  req_idx_t             ar_last_q;
  req_idx_t             ar_pick;
  logic                 ar_in_valid;
  logic                 ar_in_ready;
  logic     [CMD_W-1:0] ar_out;
  mem_cmd_t             ar_out_cmd;

  assign ar_pick     = rr_pick(ar_valid, ar_last_q);
  assign ar_in_valid = |ar_valid;

  always_comb begin
    ar_ready          = '0;
    ar_ready[ar_pick] = ar_in_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_last_q <= req_idx_t'(NUM_REQ - 1);
    end else if (ar_in_valid && ar_in_ready) begin
      ar_last_q <= ar_pick;
    end
  end

  gw_host_skid #(
      .WIDTH(CMD_W)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_in_valid),
      .in_ready_o (ar_in_ready),
      .in_data_i  ({MEM_ID_W'(ar_pick), ar_cmd[ar_pick]}),
      .out_valid_o(m_axi_arvalid_o),
      .out_ready_i(m_axi_arready_i),
      .out_data_o (ar_out)
  );

  assign {m_axi_arid_o, ar_out_cmd} = ar_out;
  assign m_axi_araddr_o = ar_out_cmd.addr;
  assign m_axi_arlen_o = ar_out_cmd.len;
  assign m_axi_arsize_o = SIZE_16B;
  assign m_axi_arburst_o = BURST_INCR;

  // --------------------------------------------------------------------------
  // Read data, routed by ID
  // --------------------------------------------------------------------------

  localparam int unsigned RDATA_W = MEM_ID_W + $bits(mem_rdata_t);

  logic                r_out_valid;
  logic                r_out_ready;
  logic [ RDATA_W-1:0] r_out;
  logic [MEM_ID_W-1:0] r_out_id;

  gw_host_skid #(
      .WIDTH(RDATA_W)
  ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_rvalid_i),
      .in_ready_o (m_axi_rready_o),
      .in_data_i  ({m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i}),
      .out_valid_o(r_out_valid),
      .out_ready_i(r_out_ready),
      .out_data_o (r_out)
  );

  assign {r_out_id, req_r_o} = r_out;

  always_comb begin
    req_r_valid_o = '0;
    r_out_ready   = 1'b0;
    for (int unsigned index = 0; index < NUM_REQ; index++) begin
      if (r_out_id == MEM_ID_W'(index)) begin
        req_r_valid_o[index] = r_out_valid;
        r_out_ready          = req_r_ready_i[index];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write address and write order
  // --------------------------------------------------------------------------

  req_idx_t             aw_last_q;
  req_idx_t             aw_pick;
  logic                 aw_in_valid;
  logic                 aw_in_ready;
  logic                 aw_take;
  logic     [CMD_W-1:0] aw_out;
  mem_cmd_t             aw_out_cmd;
  logic                 order_full;
  logic                 order_empty;
  req_idx_t             order_head;
  logic                 order_pop;

  assign aw_pick     = rr_pick(aw_valid, aw_last_q);
  assign aw_in_valid = |aw_valid && !order_full;
  assign aw_take     = aw_in_valid && aw_in_ready;

  always_comb begin
    aw_ready          = '0;
    aw_ready[aw_pick] = aw_in_ready && !order_full;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_last_q <= req_idx_t'(NUM_REQ - 1);
    end else if (aw_take) begin
      aw_last_q <= aw_pick;
    end
  end

  gw_host_skid #(
      .WIDTH(CMD_W)
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_in_valid),
      .in_ready_o (aw_in_ready),
      .in_data_i  ({MEM_ID_W'(aw_pick), aw_cmd[aw_pick]}),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_data_o (aw_out)
  );

  assign {m_axi_awid_o, aw_out_cmd} = aw_out;
  assign m_axi_awaddr_o = aw_out_cmd.addr;
  assign m_axi_awlen_o = aw_out_cmd.len;
  assign m_axi_awsize_o = SIZE_16B;
  assign m_axi_awburst_o = BURST_INCR;

  // W beats follow the AW grants, one whole burst at a time
  gw_host_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(W_ORDER)
  ) u_w_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_take),
      .data_i (aw_pick),
      .pop_i  (order_pop),
      .data_o (order_head),
      .empty_o(order_empty),
      .full_o (order_full),
      .count_o()
  );

  // --------------------------------------------------------------------------
  // Write data
  // --------------------------------------------------------------------------

  localparam int unsigned WDATA_W = $bits(mem_wdata_t);

  logic       w_in_valid;
  logic       w_in_ready;
  mem_wdata_t w_in;
  mem_wdata_t w_out;

  assign w_in       = w_data[order_head];
  assign w_in_valid = !order_empty && w_valid[order_head];
  assign order_pop  = w_in_valid && w_in_ready && w_in.last;

  always_comb begin
    w_ready             = '0;
    w_ready[order_head] = !order_empty && w_in_ready;
  end

  gw_host_skid #(
      .WIDTH(WDATA_W)
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_in_valid),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_in),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_data_o (w_out)
  );

  assign m_axi_wdata_o = w_out.data;
  assign m_axi_wstrb_o = w_out.strb;
  assign m_axi_wlast_o = w_out.last;

  // --------------------------------------------------------------------------
  // Write response, routed by ID
  // --------------------------------------------------------------------------

  logic                b_out_valid;
  logic                b_out_ready;
  logic [MEM_ID_W-1:0] b_out_id;

  gw_host_skid #(
      .WIDTH(MEM_ID_W + 2)
  ) u_b_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_bvalid_i),
      .in_ready_o (m_axi_bready_o),
      .in_data_i  ({m_axi_bid_i, m_axi_bresp_i}),
      .out_valid_o(b_out_valid),
      .out_ready_i(b_out_ready),
      .out_data_o ({b_out_id, req_b_resp_o})
  );

  always_comb begin
    req_b_valid_o = '0;
    b_out_ready   = 1'b0;
    for (int unsigned index = 0; index < NUM_REQ; index++) begin
      if (b_out_id == MEM_ID_W'(index)) begin
        req_b_valid_o[index] = b_out_valid;
        b_out_ready          = req_b_ready_i[index];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // A burst of len + 1 beats from addr stays inside its 4 KB page when the
  // beat index addr[11:4] plus len does not pass 255.
  for (genvar index = 0; index < NUM_REQ; index++) begin : g_check
    `GW_ASSERT(a_ar_4k,
               req_ar_valid_i[index] |->
               (9'(req_ar_i[index].addr[11:4]) + 9'(req_ar_i[index].len) < 9'd256),
               clk_i, rst_ni)
    `GW_ASSERT(a_aw_4k,
               req_aw_valid_i[index] |->
               (9'(req_aw_i[index].addr[11:4]) + 9'(req_aw_i[index].len) < 9'd256),
               clk_i, rst_ni)
    `GW_ASSERT(a_ar_align, req_ar_valid_i[index] |-> (req_ar_i[index].addr[3:0] == 4'd0), clk_i,
               rst_ni)
    `GW_ASSERT(a_aw_align, req_aw_valid_i[index] |-> (req_aw_i[index].addr[3:0] == 4'd0), clk_i,
               rst_ni)
    `GW_ASSERT_HANDSHAKE(a_req_ar, req_ar_valid_i[index], req_ar_ready_o[index], req_ar_i[index],
                         clk_i, rst_ni)
    `GW_ASSERT_HANDSHAKE(a_req_aw, req_aw_valid_i[index], req_aw_ready_o[index], req_aw_i[index],
                         clk_i, rst_ni)
  end

  `GW_ASSERT(a_rid_known, m_axi_rvalid_i |-> (32'(m_axi_rid_i) < NUM_REQ), clk_i, rst_ni)
  `GW_ASSERT(a_bid_known, m_axi_bvalid_i |-> (32'(m_axi_bid_i) < NUM_REQ), clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(a_m_ar, m_axi_arvalid_o, m_axi_arready_i, ar_out, clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(a_m_aw, m_axi_awvalid_o, m_axi_awready_i, aw_out, clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(a_m_w, m_axi_wvalid_o, m_axi_wready_i, w_out, clk_i, rst_ni)
  `GW_ASSERT_ONEHOT0(a_r_route, req_r_valid_o, clk_i, rst_ni)
  `GW_ASSERT_ONEHOT0(a_b_route, req_b_valid_o, clk_i, rst_ni)

endmodule
