// ============================================================================
// tb_gw_host.sv : gw_host unit testbench
// ============================================================================

module tb_gw_host;

  import gw_pkg::*;

  localparam int unsigned WATCHDOG = 200000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int unsigned NUM_EXT = NUM_REQ - 1;
  localparam int unsigned NCORES = gw_cfg_pkg::NUM_CORES;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  logic        [REG_ADDR_W-1:0]      awaddr;
  logic                              awvalid;
  logic                              awready;
  logic        [          31:0]      wdata;
  logic        [           3:0]      wstrb;
  logic                              wvalid;
  logic                              wready;
  logic        [           1:0]      bresp;
  logic                              bvalid;
  logic                              bready;
  logic        [REG_ADDR_W-1:0]      araddr;
  logic                              arvalid;
  logic                              arready;
  logic        [          31:0]      rdata;
  logic        [           1:0]      rresp;
  logic                              rvalid;
  logic                              rready;

  logic        [  MEM_ID_W-1:0]      m_awid;
  logic        [    ADDR_W-1:0]      m_awaddr;
  logic        [           7:0]      m_awlen;
  logic        [           2:0]      m_awsize;
  logic        [           1:0]      m_awburst;
  logic                              m_awvalid;
  logic                              m_awready;
  logic        [MEM_DATA_W-1:0]      m_wdata;
  logic        [MEM_STRB_W-1:0]      m_wstrb;
  logic                              m_wlast;
  logic                              m_wvalid;
  logic                              m_wready;
  logic        [  MEM_ID_W-1:0]      m_bid;
  logic        [           1:0]      m_bresp;
  logic                              m_bvalid;
  logic                              m_bready;
  logic        [  MEM_ID_W-1:0]      m_arid;
  logic        [    ADDR_W-1:0]      m_araddr;
  logic        [           7:0]      m_arlen;
  logic        [           2:0]      m_arsize;
  logic        [           1:0]      m_arburst;
  logic                              m_arvalid;
  logic                              m_arready;
  logic        [  MEM_ID_W-1:0]      m_rid;
  logic        [MEM_DATA_W-1:0]      m_rdata;
  logic        [           1:0]      m_rresp;
  logic                              m_rlast;
  logic                              m_rvalid;
  logic                              m_rready;

  logic        [   NUM_REQ-1:0]      req_ar_valid;
  logic        [   NUM_REQ-1:0]      req_ar_ready;
  mem_cmd_t    [   NUM_REQ-1:0]      req_ar;
  logic        [   NUM_REQ-1:0]      req_r_valid;
  logic        [   NUM_REQ-1:0]      req_r_ready;
  mem_rdata_t                        req_r;
  logic        [   NUM_REQ-1:0]      req_aw_valid;
  logic        [   NUM_REQ-1:0]      req_aw_ready;
  mem_cmd_t    [   NUM_REQ-1:0]      req_aw;
  logic        [   NUM_REQ-1:0]      req_w_valid;
  logic        [   NUM_REQ-1:0]      req_w_ready;
  mem_wdata_t  [   NUM_REQ-1:0]      req_w;
  logic        [   NUM_REQ-1:0]      req_b_valid;
  logic        [   NUM_REQ-1:0]      req_b_ready;
  logic        [           1:0]      req_b_resp;

  logic                              slot_strobe;
  ctrl_t                             ctrl;
  logic        [           1:0]      irq_mask;
  logic        [           7:0]      irq_coalesce;
  logic        [           1:0]      irq_clear;
  logic        [           1:0]      irq_status;
  logic        [    ADDR_W-1:0]      cpl_addr;
  logic        [RING_IDX_W-1:0]      cpl_size;
  logic        [RING_IDX_W-1:0]      cpl_cons;
  logic        [RING_IDX_W-1:0]      cpl_prod;
  logic                              tag_cfg_we;
  logic        [           3:0]      tag_cfg_idx;
  tag_cfg_t                          tag_cfg;
  tag_state_t  [  NUM_TAGS-1:0]      tag_state;
  logic        [  NUM_TAGS-1:0][4:0] tag_readers;
  logic                              desc_valid;
  logic                              desc_ready;
  desc_entry_t                       desc;
  logic        [ NUM_RINGS-1:0]      pool_credit;
  logic        [           4:0]      pool_count;
  logic        [   NUM_ERR-1:0]      err_event;
  logic        [    ADDR_W-1:0]      err_result_addr;
  logic        [           3:0]      err_tag;
  res_events_t                       res_events;
  logic        [    NCORES-1:0]      core_busy;
  logic                              result_idle;
  logic                              irq_err_set;

  gw_host u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .s_axil_awaddr_i  (awaddr),
      .s_axil_awprot_i  (3'b000),
      .s_axil_awvalid_i (awvalid),
      .s_axil_awready_o (awready),
      .s_axil_wdata_i   (wdata),
      .s_axil_wstrb_i   (wstrb),
      .s_axil_wvalid_i  (wvalid),
      .s_axil_wready_o  (wready),
      .s_axil_bresp_o   (bresp),
      .s_axil_bvalid_o  (bvalid),
      .s_axil_bready_i  (bready),
      .s_axil_araddr_i  (araddr),
      .s_axil_arprot_i  (3'b000),
      .s_axil_arvalid_i (arvalid),
      .s_axil_arready_o (arready),
      .s_axil_rdata_o   (rdata),
      .s_axil_rresp_o   (rresp),
      .s_axil_rvalid_o  (rvalid),
      .s_axil_rready_i  (rready),
      .m_axi_awid_o     (m_awid),
      .m_axi_awaddr_o   (m_awaddr),
      .m_axi_awlen_o    (m_awlen),
      .m_axi_awsize_o   (m_awsize),
      .m_axi_awburst_o  (m_awburst),
      .m_axi_awvalid_o  (m_awvalid),
      .m_axi_awready_i  (m_awready),
      .m_axi_wdata_o    (m_wdata),
      .m_axi_wstrb_o    (m_wstrb),
      .m_axi_wlast_o    (m_wlast),
      .m_axi_wvalid_o   (m_wvalid),
      .m_axi_wready_i   (m_wready),
      .m_axi_bid_i      (m_bid),
      .m_axi_bresp_i    (m_bresp),
      .m_axi_bvalid_i   (m_bvalid),
      .m_axi_bready_o   (m_bready),
      .m_axi_arid_o     (m_arid),
      .m_axi_araddr_o   (m_araddr),
      .m_axi_arlen_o    (m_arlen),
      .m_axi_arsize_o   (m_arsize),
      .m_axi_arburst_o  (m_arburst),
      .m_axi_arvalid_o  (m_arvalid),
      .m_axi_arready_i  (m_arready),
      .m_axi_rid_i      (m_rid),
      .m_axi_rdata_i    (m_rdata),
      .m_axi_rresp_i    (m_rresp),
      .m_axi_rlast_i    (m_rlast),
      .m_axi_rvalid_i   (m_rvalid),
      .m_axi_rready_o   (m_rready),
      .req_ar_valid_i   (req_ar_valid),
      .req_ar_ready_o   (req_ar_ready),
      .req_ar_i         (req_ar),
      .req_r_valid_o    (req_r_valid),
      .req_r_ready_i    (req_r_ready),
      .req_r_o          (req_r),
      .req_aw_valid_i   (req_aw_valid),
      .req_aw_ready_o   (req_aw_ready),
      .req_aw_i         (req_aw),
      .req_w_valid_i    (req_w_valid),
      .req_w_ready_o    (req_w_ready),
      .req_w_i          (req_w),
      .req_b_valid_o    (req_b_valid),
      .req_b_ready_i    (req_b_ready),
      .req_b_resp_o     (req_b_resp),
      .slot_strobe_i    (slot_strobe),
      .ctrl_o           (ctrl),
      .irq_mask_o       (irq_mask),
      .irq_coalesce_o   (irq_coalesce),
      .irq_clear_o      (irq_clear),
      .irq_status_i     (irq_status),
      .cpl_addr_o       (cpl_addr),
      .cpl_size_o       (cpl_size),
      .cpl_cons_o       (cpl_cons),
      .cpl_prod_i       (cpl_prod),
      .tag_cfg_we_o     (tag_cfg_we),
      .tag_cfg_idx_o    (tag_cfg_idx),
      .tag_cfg_o        (tag_cfg),
      .tag_arm_wait_o   (),
      .tag_arm_wait_idx_o(),
      .tag_state_i      (tag_state),
      .tag_readers_i    (tag_readers),
      .desc_valid_o     (desc_valid),
      .desc_ready_i     (desc_ready),
      .desc_o           (desc),
      .pool_credit_i    (pool_credit),
      .pool_count_i     (pool_count),
      .err_event_i      (err_event),
      .err_result_addr_i(err_result_addr),
      .err_tag_i        (err_tag),
      .res_events_i     (res_events),
      .core_busy_i      (core_busy),
      .result_idle_i    (result_idle),
      .irq_err_set_o    (irq_err_set)
  );

  // --------------------------------------------------------------------------
  // Memory model
  // --------------------------------------------------------------------------

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    int unsigned         len;
  } burst_t;

  logic        [MEM_DATA_W-1:0] mem           [logic     [ADDR_W-5:0]];
  bit                           mem_err       [logic     [ADDR_W-5:0]];
  burst_t                       read_queue    [      $];
  burst_t                       write_queue   [      $];
  logic        [  MEM_ID_W+1:0] b_queue       [      $];
  int unsigned                  stall_pct;
  int unsigned                  reads_per_id  [NUM_REQ];
  int unsigned                  max_reads_out;
  int unsigned                  reads_out;
  int unsigned                  reset_era;

  function automatic logic [MEM_DATA_W-1:0] pattern(input logic [ADDR_W-1:0] addr);
    return {addr ^ 32'hA5A5_0000, ~addr, addr + 32'h1234_5678, addr};
  endfunction

  function automatic logic [MEM_DATA_W-1:0] mem_read(input logic [ADDR_W-1:0] addr);
    if (mem.exists(addr[ADDR_W-1:4])) begin
      return mem[addr[ADDR_W-1:4]];
    end
    return pattern(addr);
  endfunction

  function automatic bit crosses_4k(input logic [ADDR_W-1:0] addr, input int unsigned len);
    return (int'(addr[11:4]) + len) > 255;
  endfunction

  initial begin
    m_arready <= 1'b0;
    m_awready <= 1'b0;
    m_wready  <= 1'b0;
    m_rvalid  <= 1'b0;
    m_bvalid  <= 1'b0;
    m_rid     <= '0;
    m_rdata   <= '0;
    m_rresp   <= '0;
    m_rlast   <= 1'b0;
    m_bid     <= '0;
    m_bresp   <= '0;
  end

  // AR and AW acceptance
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_arvalid && m_arready) begin
        if (m_arsize != 3'd4 || m_arburst != 2'd1) fail("AR size or burst type");
        if (crosses_4k(m_araddr, m_arlen)) fail($sformatf("AR crosses 4 KB at %h", m_araddr));
        read_queue.push_back('{id: m_arid, addr: m_araddr, len: m_arlen});
        reads_out++;
        if (reads_out > max_reads_out) max_reads_out = reads_out;
      end
      if (m_awvalid && m_awready) begin
        if (m_awsize != 3'd4 || m_awburst != 2'd1) fail("AW size or burst type");
        if (crosses_4k(m_awaddr, m_awlen)) fail($sformatf("AW crosses 4 KB at %h", m_awaddr));
        write_queue.push_back('{id: m_awid, addr: m_awaddr, len: m_awlen});
      end
    end
    m_arready <= ($urandom_range(99) >= stall_pct);
    m_awready <= ($urandom_range(99) >= stall_pct);
    m_wready  <= ($urandom_range(99) >= stall_pct);
  end

  // W beats go to the oldest write burst
  int unsigned w_beat;
  always @(posedge clk) begin
    if (rst_n && m_wvalid && m_wready) begin
      if (write_queue.size() == 0) begin
        fail("W beat without a burst");
      end else begin
        burst_t head;
        logic [ADDR_W-1:0] addr;
        head = write_queue[0];
        addr = head.addr + ADDR_W'(w_beat * 16);
        if (m_wstrb != '1) fail("partial write strobe");
        mem[addr[ADDR_W-1:4]] = m_wdata;
        if (m_wlast != (w_beat == head.len))
          fail($sformatf("WLAST wrong at beat %0d of %0d", w_beat, head.len));
        if (w_beat == head.len) begin
          b_queue.push_back({head.id, mem_err.exists(head.addr[ADDR_W-1:4]) ? SLVERR : OKAY});
          void'(write_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
    end
  end

  // R beats, in order, with random gaps
  initial begin
    forever begin
      @(posedge clk);
      if (read_queue.size() != 0 && rst_n) begin
        burst_t head;
        int unsigned era;
        head = read_queue.pop_front();
        era  = reset_era;
        repeat ($urandom_range(3)) @(posedge clk);
        for (int unsigned beat = 0; beat <= head.len && era == reset_era; beat++) begin
          logic [ADDR_W-1:0] addr;
          addr = head.addr + ADDR_W'(beat * 16);
          m_rvalid <= 1'b1;
          m_rid    <= head.id;
          m_rdata  <= mem_read(addr);
          m_rresp  <= mem_err.exists(addr[ADDR_W-1:4]) ? SLVERR : OKAY;
          m_rlast  <= (beat == head.len);
          do @(posedge clk); while (!m_rready && rst_n);
          if (!rst_n) begin
            m_rvalid <= 1'b0;
            break;
          end
          if (beat == head.len || $urandom_range(99) < stall_pct) begin
            m_rvalid <= 1'b0;
            if (beat != head.len) @(posedge clk);
          end
        end
        reads_out--;
      end
    end
  end

  // B responses
  initial begin
    forever begin
      @(posedge clk);
      if (b_queue.size() != 0 && rst_n) begin
        logic [MEM_ID_W+1:0] head;
        int unsigned era;
        head = b_queue.pop_front();
        era  = reset_era;
        repeat ($urandom_range(2)) @(posedge clk);
        if (era != reset_era) continue;
        m_bvalid <= 1'b1;
        {m_bid, m_bresp} <= head;
        do @(posedge clk); while (!m_bready && rst_n);
        m_bvalid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register port
  // --------------------------------------------------------------------------

  initial begin
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
    awaddr  <= '0;
    wdata   <= '0;
    wstrb   <= '0;
    araddr  <= '0;
  end

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    fork
      begin
        repeat ($urandom_range(2)) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr;
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        repeat ($urandom_range(2)) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    bready <= ($urandom_range(1) == 1);
    do begin
      @(posedge clk);
      if (!(bvalid && bready)) bready <= ($urandom_range(1) == 1);
    end while (!(bvalid && bready));
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= ($urandom_range(1) == 1);
    do begin
      @(posedge clk);
      if (!(rvalid && rready)) rready <= 1'b1;
    end while (!(rvalid && rready));
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    reg_write(addr, data, 4'hF, resp);
    if (resp != OKAY) fail($sformatf("write %h answered %b", addr, resp));
  endtask

  task automatic check_read(input logic [11:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    reg_read(addr, data, resp);
    if (resp != OKAY) fail($sformatf("%s: read %h answered %b", what, addr, resp));
    if (data !== expected)
      fail($sformatf("%s: read %h gave %h, expected %h", what, addr, data, expected));
  endtask

  function automatic logic [11:0] ring_reg(input int ring, input logic [11:0] field);
    return REG_RING_BASE + 12'(ring * REG_RING_STRIDE) + field;
  endfunction

  function automatic logic [11:0] tag_reg(input int tag, input logic [11:0] field);
    return REG_TAG_BASE + 12'(tag * REG_TAG_STRIDE) + field;
  endfunction

  // --------------------------------------------------------------------------
  // Scheduler model
  // --------------------------------------------------------------------------

  desc_entry_t received[NUM_RINGS][$];
  int unsigned received_order[$];
  int unsigned desc_ready_pct;
  logic [NUM_RINGS-1:0] credit;

  always @(posedge clk) begin
    if (rst_n && desc_valid && desc_ready) begin
      if (!credit[desc.ring])
        fail($sformatf("descriptor of ring %0d handed over without credit", desc.ring));
      received[desc.ring].push_back(desc);
      received_order.push_back(desc.ring);
    end
    desc_ready <= ($urandom_range(99) < desc_ready_pct);
  end

  assign pool_credit = credit;

  // --------------------------------------------------------------------------
  // External requesters
  // --------------------------------------------------------------------------

  int unsigned              ext_reads_left    [NUM_REQ];
  int unsigned              ext_writes_left   [NUM_REQ];
  int unsigned              ext_beats_seen    [NUM_REQ];
  int unsigned              ext_b_seen        [NUM_REQ];
  int unsigned              ext_bursts_written[NUM_REQ];
  int unsigned              ar_grants         [NUM_REQ];
  int unsigned              ar_grant_log      [      $];
  logic        [ADDR_W-1:0] ext_write_base    [NUM_REQ];
  bit                       cross_4k;

  initial begin
    req_ar_valid <= '0;
    req_aw_valid <= '0;
    req_w_valid  <= '0;
    req_ar       <= '0;
    req_aw       <= '0;
    req_w        <= '0;
    req_r_ready  <= '0;
    req_b_ready  <= '0;
  end

  always @(posedge clk) begin
    for (int index = 1; index < NUM_REQ; index++) begin
      req_r_ready[index] <= ($urandom_range(99) < 80);
      req_b_ready[index] <= ($urandom_range(99) < 80);
    end
    if (rst_n) begin
      for (int index = 0; index < NUM_REQ; index++) begin
        if (req_ar_valid[index] && req_ar_ready[index]) begin
          ar_grants[index]++;
          ar_grant_log.push_back(index);
        end
      end
    end
  end

  for (genvar index = 1; index < NUM_REQ; index++) begin : g_ext

    // reads
    initial begin
      forever begin
        @(posedge clk);
        if (ext_reads_left[index] != 0 && !req_ar_valid[index]) begin
          logic        [ADDR_W-1:0] addr;
          int unsigned              len;
          len = $urandom_range(7);
          addr = {12'h800 + 12'(index), 12'h000, 8'h00};
          addr[11:4] = 8'($urandom_range(255 - len));
          if (cross_4k && index == 1) begin
            addr = 32'h0000_2FF0;
            len  = 3;
          end
          req_ar[index].addr  <= addr;
          req_ar[index].len   <= MEM_LEN_W'(len);
          req_ar_valid[index] <= 1'b1;
          do @(posedge clk); while (!req_ar_ready[index]);
          req_ar_valid[index] <= 1'b0;
          ext_reads_left[index]--;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && req_r_valid[index] && req_r_ready[index]) begin
        ext_beats_seen[index]++;
      end
    end

    // writes, one burst at a time, W may lead AW
    initial begin
      forever begin
        @(posedge clk);
        if (ext_writes_left[index] != 0) begin
          logic        [ADDR_W-1:0] addr;
          int unsigned              len;
          len  = $urandom_range(5);
          addr = ext_write_base[index] + ADDR_W'(ext_bursts_written[index] * 128);
          fork
            begin
              req_aw[index].addr  <= addr;
              req_aw[index].len   <= MEM_LEN_W'(len);
              req_aw_valid[index] <= 1'b1;
              do @(posedge clk); while (!req_aw_ready[index]);
              req_aw_valid[index] <= 1'b0;
            end
            begin
              for (int unsigned beat = 0; beat <= len; beat++) begin
                req_w[index].data <= {
                  32'(index), 32'(ext_bursts_written[index]), 32'(beat), addr + 32'(beat * 16)
                };
                req_w[index].strb <= '1;
                req_w[index].last <= (beat == len);
                req_w_valid[index] <= 1'b1;
                do @(posedge clk); while (!req_w_ready[index]);
              end
              req_w_valid[index] <= 1'b0;
            end
          join
          ext_bursts_written[index]++;
          ext_writes_left[index]--;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && req_b_valid[index] && req_b_ready[index]) begin
        ext_b_seen[index]++;
        if (req_b_resp != OKAY)
          fail($sformatf("requester %0d got B response %b", index, req_b_resp));
      end
    end

  end

  // R data of requester reads returns the pattern of the address, checked in order
  logic        [ADDR_W-1:0] r_expect_addr[NUM_REQ] [$];
  int unsigned              r_expect_beat[NUM_REQ];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 1; index < NUM_REQ; index++) begin
        if (req_ar_valid[index] && req_ar_ready[index]) begin
          for (int unsigned beat = 0; beat <= 32'(req_ar[index].len); beat++) begin
            r_expect_addr[index].push_back(req_ar[index].addr + ADDR_W'(beat * 16));
          end
        end
        if (req_r_valid[index] && req_r_ready[index]) begin
          logic [ADDR_W-1:0] addr;
          addr = r_expect_addr[index].pop_front();
          if (req_r.data !== pattern(addr))
            fail($sformatf("requester %0d read %h wrong data", index, addr));
        end
      end
    end
  end

  always @(posedge clk) begin
    if ($test$plusargs("trace") && rst_n) begin
      if (m_arvalid && m_arready)
        $display("%0d AR id %0d addr %h len %0d", cycle, m_arid, m_araddr, m_arlen);
      if (m_rvalid || m_rready)
        $display("%0d R v %0d r %0d id %0d last %0d", cycle, m_rvalid, m_rready, m_rid, m_rlast);
    end
  end

  // --------------------------------------------------------------------------
  // Other inputs
  // --------------------------------------------------------------------------

  initial begin
    slot_strobe     = 1'b0;
    irq_status      = 2'b00;
    cpl_prod        = '0;
    tag_state       = '0;
    tag_readers     = '0;
    pool_count      = '0;
    err_event       = '0;
    err_result_addr = '0;
    err_tag         = '0;
    res_events      = '0;
    core_busy       = '0;
    result_idle     = 1'b1;
    credit          = '1;
    desc_ready_pct  = 70;
    stall_pct       = 20;
    void'($value$plusargs("stall=%d", stall_pct));
  end

  int unsigned tag_pulses;
  tag_cfg_t    last_tag_cfg;
  logic [3:0]  last_tag_idx;
  int unsigned irq_err_pulses;
  int unsigned clear_pulses;
  logic [1:0]  last_clear;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tag_cfg_we) begin
        tag_pulses++;
        last_tag_cfg = tag_cfg;
        last_tag_idx = tag_cfg_idx;
      end
      if (irq_err_set) irq_err_pulses++;
      if (irq_clear != 0) begin
        clear_pulses++;
        last_clear = irq_clear;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor helpers
  // --------------------------------------------------------------------------

  logic        [ADDR_W-1:0] ring_base[NUM_RINGS];
  int unsigned              ring_size[NUM_RINGS];
  int unsigned              ring_cons[NUM_RINGS];
  int unsigned              ring_prod[NUM_RINGS];
  desc_entry_t              expected [NUM_RINGS] [$];

  // first list sizes step through every value, each checked at the pool
  int unsigned              first_next = 0;
  bit                       first_seen [16];
  int unsigned              known_seen = 0;

  function automatic desc_t make_desc(input int ring, input int index, input int serial);
    logic [511:0] bits;
    for (int word = 0; word < 16; word++) begin
      bits[word*32+:32] = $urandom;
    end
    bits[0+:16]  = 16'(serial);
    bits[28+:4]  = 4'(first_next);
    bits[48+:16] = 16'(ring * 4096 + index);
    first_next   = (first_next + 1) % 16;

    // known mask and values, all ones in every fourth descriptor
    if (serial % 4 == 3) bits[320+:64] = '1;
    return desc_t'(bits);
  endfunction

  task automatic post(input int ring, input int count);
    for (int entry = 0; entry < count; entry++) begin
      desc_t                    value;
      logic        [     511:0] bits;
      logic        [ADDR_W-1:0] addr;
      desc_entry_t              item;
      value = make_desc(ring, ring_prod[ring], entry);
      bits  = value;
      addr  = ring_base[ring] + ADDR_W'(ring_prod[ring] * 64);
      for (int beat = 0; beat < 4; beat++) begin
        mem[(addr+ADDR_W'(beat*16))>>4] = bits[beat*128+:128];
      end
      item.ring  = 2'(ring);
      item.index = RING_IDX_W'(ring_prod[ring]);
      item.desc  = value;
      expected[ring].push_back(item);
      ring_prod[ring] = (ring_prod[ring] + 1) % ring_size[ring];
    end
    wr(ring_reg(ring, RING_PROD), 32'(ring_prod[ring]));
  endtask

  task automatic wait_drained(input int limit);
    int waited;
    waited = 0;
    while (waited < limit) begin
      bit done;
      done = 1;
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (received[ring].size() < expected[ring].size()) done = 0;
      end
      if (done) break;
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic check_received(input string what);
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (received[ring].size() != expected[ring].size()) begin
        fail($sformatf(
             "%s: ring %0d delivered %0d of %0d",
             what,
             ring,
             received[ring].size(),
             expected[ring].size()
             ));
      end
      while (received[ring].size() != 0 && expected[ring].size() != 0) begin
        desc_entry_t got;
        desc_entry_t want;
        got  = received[ring].pop_front();
        want = expected[ring].pop_front();
        if (got !== want)
          fail($sformatf(
               "%s: ring %0d index %0d wrong descriptor (got index %0d)",
               what,
               ring,
               want.index,
               got.index
               ));
        else first_seen[got.desc.first_list] = 1;
        if ((got.desc.known_mask !== want.desc.known_mask) ||
            (got.desc.known_value !== want.desc.known_value))
          fail($sformatf(
               "%s: ring %0d index %0d known words %h %h, expected %h %h",
               what,
               ring,
               want.index,
               got.desc.known_mask,
               got.desc.known_value,
               want.desc.known_mask,
               want.desc.known_value
               ));
        else if (want.desc.known_mask == '1) known_seen++;
      end
      expected[ring].delete();
      received[ring].delete();
    end
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  task automatic test_registers();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] build;

    // BUILD of each build in release 7, with a list limit of 16 reading as 0
    // in [19:16] and the core count in [15:12]
    case (gw_cfg_pkg::BUILD_ID)
      1:       build = 32'h7408_2A91;
      2:       build = 32'h7408_39A2;
      3:       build = 32'h7082_1773;
      4:       build = 32'h7400_29A4;
      default: fail($sformatf("no BUILD value known for build %0d", gw_cfg_pkg::BUILD_ID));
    endcase
    check_read(REG_ID, 32'h4757_5343, "ID");
    check_read(REG_BUILD, build, "BUILD");
    check_read(REG_CTRL, 32'h0, "CTRL reset");
    check_read(REG_STATUS, 32'h10, "STATUS reset (idle)");
    check_read(REG_IRQ_MASK, 32'h0, "IRQ_MASK reset");

    // read-only writes are ignored
    wr(REG_ID, 32'hFFFF_FFFF);
    check_read(REG_ID, 32'h4757_5343, "ID after write");

    // unmapped addresses
    reg_read(12'h030, data, resp);
    if (resp != SLVERR || data != 0) fail($sformatf("read of 0x030 gave %b %h", resp, data));
    reg_read(12'hFFC, data, resp);
    if (resp != SLVERR || data != 0) fail("read of 0xFFC not SLVERR");
    reg_read(12'h140, data, resp);
    if (resp != SLVERR) fail("read of 0x140 not SLVERR");
    reg_write(12'h034, 32'h1, 4'hF, resp);
    if (resp != SLVERR) fail("write of 0x034 not SLVERR");
    reg_write(12'h190, 32'h1, 4'hF, resp);
    if (resp != SLVERR) fail("write of 0x190 not SLVERR");

    // byte strobes
    wr(ring_reg(1, RING_PROD), 32'h0000_1234);
    reg_write(ring_reg(1, RING_PROD), 32'h0000_AB00, 4'b0010, resp);
    check_read(ring_reg(1, RING_PROD), 32'h0000_AB34, "PROD after byte 1 write");
    reg_write(ring_reg(1, RING_PROD), 32'h0000_00CD, 4'b0000, resp);
    check_read(ring_reg(1, RING_PROD), 32'h0000_AB34, "PROD after empty strobe");
    wr(ring_reg(1, RING_PROD), 32'h0);
    wr(REG_IRQ_COALESCE, 32'h0000_0011);
    reg_write(REG_IRQ_COALESCE, 32'h0000_0022, 4'b0010, resp);
    check_read(REG_IRQ_COALESCE, 32'h0000_0011, "coalesce after upper-byte write");
    reg_write(REG_IRQ_MASK, 32'h3, 4'b0001, resp);
    check_read(REG_IRQ_MASK, 32'h3, "IRQ_MASK");
    if (irq_mask != 2'b11) fail("irq_mask_o");

    // CTRL fields
    wr(REG_CTRL, 32'h0000_0F1E);
    check_read(REG_CTRL, 32'h0000_0F1E, "CTRL");
    if (ctrl.enable || !ctrl.sc_rate0 || !ctrl.sc_rate1 || !ctrl.sc_rep || !ctrl.sc_spc ||
        ctrl.ring_en != 4'hF)
      fail("ctrl_o");
    wr(REG_CTRL, 32'h0000_0F0E);
    check_read(REG_CTRL, 32'h0000_0F0E, "CTRL");
    if (ctrl.sc_spc) fail("ctrl_o SPC enable");

    // ring ADDR and SIZE are locked while the ring is enabled
    wr(ring_reg(2, RING_ADDR), 32'h0001_0000);
    check_read(ring_reg(2, RING_ADDR), 32'h0, "ring ADDR write while enabled");
    check_read(REG_ERR_STATUS, 32'(1 << ERR_REG), "ERR_REG");
    if (irq_err_pulses != 1)
      fail($sformatf("irq_err_set pulses %0d after ERR_REG", irq_err_pulses));
    wr(ring_reg(2, RING_SIZE), 32'd16);
    if (irq_err_pulses != 1) fail("a second ERR_REG raised the interrupt again");
    wr(REG_ERR_STATUS, 32'(1 << ERR_REG));
    check_read(REG_ERR_STATUS, 32'h0, "ERR_STATUS after W1C");
    wr(REG_CTRL, 32'h0000_0000);
    wr(ring_reg(2, RING_ADDR), 32'h0001_0047);
    check_read(ring_reg(2, RING_ADDR), 32'h0001_0040, "ring ADDR alignment");

    // completion ring registers are locked while enabled
    wr(REG_CTRL, 32'h1);
    wr(REG_CPL_ADDR, 32'h0002_0000);
    check_read(REG_CPL_ADDR, 32'h0, "CPL_ADDR while enabled");
    check_read(REG_ERR_STATUS, 32'(1 << ERR_REG), "ERR_REG from CPL_ADDR");
    wr(REG_CTRL, 32'h0);
    wr(REG_ERR_STATUS, 32'hFF);
    wr(REG_CPL_ADDR, 32'h0002_0008);
    wr(REG_CPL_SIZE, 32'd64);
    wr(REG_CPL_CONS, 32'd5);
    check_read(REG_CPL_ADDR, 32'h0002_0000, "CPL_ADDR");
    if (cpl_addr != 32'h0002_0000 || cpl_size != 64 || cpl_cons != 5) fail("cpl outputs");
    cpl_prod = 16'd9;
    check_read(REG_CPL_PROD, 32'd9, "CPL_PROD");
    wr(REG_CPL_PROD, 32'd1);
    check_read(REG_CPL_PROD, 32'd9, "CPL_PROD read only");

    // IRQ_STATUS clear pulse
    irq_status = 2'b11;
    check_read(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS");
    wr(REG_IRQ_STATUS, 32'h2);
    @(posedge clk);
    if (clear_pulses != 1 || last_clear != 2'b10) fail("irq_clear pulse");
    irq_status = 2'b00;

    // error capture
    @(posedge clk);
    err_event[ERR_RESULT]    <= 1'b1;
    err_result_addr          <= 32'h0004_5670;
    err_event[ERR_TAG_REARM] <= 1'b1;
    err_tag                  <= 4'd9;
    @(posedge clk);
    err_event <= '0;
    check_read(REG_ERR_RESULT, 32'h0004_5670, "ERR_RESULT");
    check_read(REG_ERR_TAG, 32'd9, "ERR_TAG");
    check_read(REG_ERR_STATUS, 32'(1 << ERR_RESULT | 1 << ERR_TAG_REARM), "ERR_STATUS two bits");
    wr(REG_ERR_STATUS, 32'hFF);

    // tags
    wr(tag_reg(5, TAG_ADDR), 32'h0003_0000);
    wr(tag_reg(5, TAG_LEN), 32'd864);
    wr(tag_reg(5, TAG_CFG), 32'h8000_0001);
    repeat (2) @(posedge clk);
    if (tag_pulses != 1) fail($sformatf("tag arm pulses %0d", tag_pulses));
    if (last_tag_idx != 5 || last_tag_cfg.addr != 32'h0003_0000 || last_tag_cfg.len != 864 ||
        !last_tag_cfg.accumulate)
      fail("tag arm values");
    wr(tag_reg(5, TAG_CFG), 32'h0000_0000);
    if (tag_pulses != 1) fail("CFG write without bit 31 armed the tag");
    check_read(tag_reg(5, TAG_CFG), 32'h0, "TAG CFG");
    check_read(tag_reg(5, TAG_LEN), 32'd864, "TAG LEN");
    tag_state[7]   = '{gen: 8'd42, armed: 1'b1, writing: 1'b0, error: 1'b1};
    tag_readers[7] = 5'd3;
    check_read(tag_reg(7, TAG_STATE), 32'h0003_052A, "TAG STATE");

    // counters count and clear on any write
    @(posedge clk);
    res_events.done <= 1'b1;
    res_events.miss <= 1'b1;
    core_busy       <= '1;
    slot_strobe     <= 1'b1;
    repeat (3) @(posedge clk);
    res_events  <= '0;
    core_busy   <= '0;
    slot_strobe <= 1'b0;
    @(posedge clk);
    check_read(REG_CNT_DONE, 32'd3, "CNT_DONE");
    check_read(REG_CNT_MISS, 32'd3, "CNT_MISS");
    check_read(REG_CNT_BUSY1, 32'd3, "CNT_BUSY1");
    check_read(REG_CNT_SLOT, 32'd3, "CNT_SLOT");
    check_read(REG_CNT_CRC_FAIL, 32'd0, "CNT_CRC_FAIL");
    reg_write(REG_CNT_DONE, 32'h1234, 4'h0, resp);
    check_read(REG_CNT_DONE, 32'd0, "CNT_DONE after write");
    check_read(REG_CNT_MISS, 32'd3, "CNT_MISS untouched");

    // busy counters of each core, busy for 2, 5 and 7 cycles
    wr(REG_CNT_BUSY0, 32'd0);
    wr(REG_CNT_BUSY1, 32'd0);
    wr(REG_CNT_BUSY2, 32'd0);
    @(posedge clk);
    for (int step = 0; step < 7; step++) begin
      core_busy[0] <= (step < 2);
      core_busy[1] <= (step < 5);
      if (NCORES > 2) core_busy[NCORES-1] <= 1'b1;
      @(posedge clk);
    end
    core_busy <= '0;
    @(posedge clk);
    check_read(REG_CNT_BUSY0, 32'd2, "CNT_BUSY0 of core 0");
    check_read(REG_CNT_BUSY1, 32'd5, "CNT_BUSY1 of core 1");
    check_read(REG_CNT_BUSY2, (NCORES > 2) ? 32'd7 : 32'd0, "CNT_BUSY2 of core 2");
    wr(REG_CNT_BUSY2, 32'hFFFF_FFFF);
    check_read(REG_CNT_BUSY2, 32'd0, "CNT_BUSY2 after write");
    check_read(REG_CNT_BUSY1, 32'd5, "CNT_BUSY1 untouched");
    check_read(REG_CNT_BUSY0, 32'd2, "CNT_BUSY0 untouched");
    reg_read(REG_CNT_BUSY2 + 12'd4, data, resp);
    if (resp != SLVERR || data != 0) fail("read past CNT_BUSY2 not SLVERR");

    // status
    pool_count  = 5'd7;
    result_idle = 1'b1;
    check_read(REG_STATUS, 32'h0000_0700, "STATUS busy pool");
    check_read(REG_POOL, 32'd7, "POOL");
    pool_count = 5'd0;
  endtask

  task automatic setup_rings();
    ring_size = '{4, 8, 2, 16};
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      ring_base[ring] = 32'h0010_0000 + ADDR_W'(ring * 32'h1000);
      ring_cons[ring] = 0;
      ring_prod[ring] = 0;
      wr(ring_reg(ring, RING_ADDR), ring_base[ring]);
      wr(ring_reg(ring, RING_SIZE), ring_size[ring]);
      wr(ring_reg(ring, RING_PROD), 0);
    end
  endtask

  task automatic test_rings();
    // priority: every ring has work before the block is enabled
    desc_ready_pct = 100;
    for (int ring = 0; ring < NUM_RINGS; ring++) post(ring, 1);
    received_order.delete();
    wr(REG_CTRL, 32'h0000_0F01);
    wait_drained(2000);
    if (received_order.size() != 4) begin
      fail("priority round did not deliver four descriptors");
    end else begin
      for (int index = 0; index < 4; index++) begin
        if (received_order[index] != index)
          fail($sformatf("priority order: position %0d is ring %0d", index, received_order[index]));
      end
    end
    check_received("priority");

    // wrap-around on every ring with random ready and stalls
    desc_ready_pct = 60;
    for (int round = 0; round < 6; round++) begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        post(ring, ring_size[ring] - 1);
      end
      wait_drained(20000);
      check_received($sformatf("wrap round %0d", round));
    end
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      check_read(ring_reg(ring, RING_CONS), 32'(ring_prod[ring]), $sformatf("CONS of ring %0d", ring
                 ));
    end

    // no credit, no hand-over
    credit = 4'b1011;
    post(2, 1);
    post(0, 2);
    repeat (200) @(posedge clk);
    if (received[2].size() != 0) fail("ring 2 delivered without credit");
    if (received[0].size() != 2) fail("ring 0 blocked by ring 2");
    credit = 4'b1111;
    wait_drained(2000);
    check_received("credit");

    // disabled ring and disabled block fetch nothing
    wr(REG_CTRL, 32'h0000_0B01);
    post(2, 1);
    repeat (200) @(posedge clk);
    if (received[2].size() != 0) fail("disabled ring 2 delivered");
    wr(REG_CTRL, 32'h0000_0F00);
    post(1, 1);
    repeat (200) @(posedge clk);
    if (received[1].size() != 0) fail("ring 1 delivered while CTRL.enable is clear");
    wr(REG_CTRL, 32'h0000_0F01);
    wait_drained(2000);
    check_received("re-enable");
  endtask

  task automatic test_fetch_error();
    logic        [ADDR_W-1:0] bad;
    int unsigned              pulses;
    bad = ring_base[1] + ADDR_W'(ring_prod[1] * 64) + 32;
    mem_err[bad[ADDR_W-1:4]] = 1'b1;
    pulses = irq_err_pulses;
    post(1, 2);
    post(3, 3);
    repeat (300) @(posedge clk);
    if (received[1].size() != 0) fail("failed descriptor reached the pool");
    if (received[3].size() != 3) fail("ring 3 stopped by the ring 1 error");
    check_read(REG_STATUS, 32'h0000_0012, "STATUS halt");
    check_read(REG_ERR_DESC, bad - 32, "ERR_DESC");
    check_read(REG_ERR_STATUS, 32'(1 << ERR_DESC_FETCH), "ERR_DESC_FETCH");
    check_read(ring_reg(1, RING_CONS), 32'(ring_cons_of(1)), "CONS stays at the failed entry");
    if (irq_err_pulses != pulses + 1) fail("no error interrupt for the fetch error");
    mem_err.delete();
    wr(REG_CTRL, 32'h0000_0D01);
    check_read(REG_STATUS, 32'h0000_0010, "halt cleared by ring disable");
    wr(REG_CTRL, 32'h0000_0F01);
    wait_drained(2000);
    check_received("retry after error");
    wr(REG_ERR_STATUS, 32'hFF);

    // the second of two prefetched entries fails while the first waits
    // behind a ring 3 descriptor that holds the output
    desc_ready_pct = 0;
    bad = ring_base[2] + ADDR_W'(((ring_prod[2] + 1) % ring_size[2]) * 64);
    mem_err[bad[ADDR_W-1:4]] = 1'b1;
    post(3, 1);
    repeat (100) @(posedge clk);
    post(2, 1);
    post(2, 1);
    repeat (200) @(posedge clk);
    desc_ready_pct = 70;
    repeat (200) @(posedge clk);
    if (received[3].size() != 1) fail("ring 3 entry that held the output was not delivered");
    if (received[2].size() != 1)
      fail($sformatf("ring 2 delivered %0d entries around its failed fetch", received[2].size()));
    check_read(REG_STATUS, 32'h0000_0014, "STATUS halt of ring 2");
    check_read(REG_ERR_DESC, bad, "ERR_DESC of the second entry");
    check_read(ring_reg(2, RING_CONS), 32'(expected[2][1].index),
               "CONS at the failed second entry");
    mem_err.delete();
    wr(REG_CTRL, 32'h0000_0B01);
    wr(REG_CTRL, 32'h0000_0F01);
    wait_drained(2000);
    check_received("retry of the second entry");
    wr(REG_ERR_STATUS, 32'hFF);
  endtask

  function automatic int unsigned ring_cons_of(input int ring);
    return expected[ring].size() != 0 ? 32'(expected[ring][0].index) : ring_prod[ring];
  endfunction

  task automatic test_arbiter();
    int unsigned total;
    // fairness with every requester saturated
    stall_pct = 0;
    for (int index = 1; index < NUM_REQ; index++) begin
      ext_reads_left[index] = 40;
      ar_grants[index]      = 0;
    end
    ar_grant_log.delete();
    for (int index = 1; index < NUM_REQ; index++)
      ext_write_base[index] = 32'h0040_0000 + 32'(index * 32'h1000);
    for (int index = 1; index < NUM_REQ; index++) ext_writes_left[index] = 12;
    repeat (2) @(posedge clk);
    while (1) begin
      total = 0;
      for (int index = 1; index < NUM_REQ; index++)
      total += ext_reads_left[index] + ext_writes_left[index];
      if (total == 0) break;
      @(posedge clk);
    end
    for (int waited = 0; waited < 20000; waited++) begin
      total = 0;
      for (int index = 1; index < NUM_REQ; index++) begin
        total += r_expect_addr[index].size() + ext_bursts_written[index] - ext_b_seen[index];
      end
      if (total == 0) break;
      @(posedge clk);
    end

    // while all four held requests, grants went round in turn
    for (int position = 4; position < 100 && position < ar_grant_log.size(); position++) begin
      if (ar_grant_log[position] == ar_grant_log[position-1]) begin
        fail($sformatf("requester %0d granted twice in a row", ar_grant_log[position]));
        break;
      end
    end
    for (int index = 1; index < NUM_REQ; index++) begin
      if (ar_grants[index] != 40)
        fail($sformatf("requester %0d got %0d read grants", index, ar_grants[index]));
      if (r_expect_addr[index].size() != 0)
        fail($sformatf("requester %0d missing %0d beats", index, r_expect_addr[index].size()));
      if (ext_b_seen[index] != ext_bursts_written[index])
        fail($sformatf(
             "requester %0d B count %0d of %0d", index, ext_b_seen[index], ext_bursts_written[index]
             ));
    end

    // written data landed whole, burst by burst
    for (int index = 1; index < NUM_REQ; index++) begin
      for (int unsigned burst = 0; burst < ext_bursts_written[index]; burst++) begin
        logic [ADDR_W-1:0] addr;
        addr = ext_write_base[index] + ADDR_W'(burst * 128);
        if (mem[addr>>4] !== {32'(index), 32'(burst), 32'(0), addr}) begin
          fail($sformatf("requester %0d burst %0d data wrong", index, burst));
        end
      end
    end
    $display("arbiter: most reads outstanding at memory %0d", max_reads_out);
    if (max_reads_out < 2) fail("never more than one read outstanding");
    void'($value$plusargs("stall=%d", stall_pct));
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    logic [31:0] data;
    logic [ 1:0] resp;

    cycle    = 0;
    errors   = 0;
    cross_4k = $test$plusargs("cross4k");
    rst_n    = 1'b0;
    repeat (5) @(posedge clk);
    if (awready || wready || arready) fail("register port ready in reset");
    rst_n <= 1'b1;

    // access in the first cycle after reset
    reg_read(REG_ID, data, resp);
    if (data != GW_ID_VALUE) fail("first read after reset");

    if (cross_4k) begin
      ext_reads_left[1] = 1;
      repeat (50) @(posedge clk);
      $display("TEST FAILED: a burst across 4 KB was not flagged");
      $finish;
    end

    test_registers();
    setup_rings();
    test_rings();
    test_fetch_error();
    test_arbiter();

    // reset in mid-traffic, then a clean round
    for (int index = 1; index < NUM_REQ; index++) ext_reads_left[index] = 0;
    post(3, 4);
    repeat (3) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    reset_era++;
    read_queue.delete();
    write_queue.delete();
    for (int index = 0; index < NUM_REQ; index++) r_expect_addr[index].delete();
    b_queue.delete();
    w_beat = 0;
    m_rvalid <= 1'b0;
    m_bvalid <= 1'b0;
    repeat (3) @(posedge clk);
    if (desc_valid || awready || arready) fail("outputs active in reset");
    rst_n <= 1'b1;
    check_read(REG_CTRL, 32'h0, "CTRL after reset");
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      received[ring].delete();
      expected[ring].delete();
    end
    setup_rings();
    wr(REG_CTRL, 32'h0000_0F01);
    for (int ring = 0; ring < NUM_RINGS; ring++) post(ring, 1);
    wait_drained(2000);
    check_received("after reset");
    foreach (first_seen[value]) begin
      if (!first_seen[value]) fail($sformatf("first list size %0d never reached the pool", value));
    end
    if (known_seen == 0) fail("no descriptor with a full known mask reached the pool");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
