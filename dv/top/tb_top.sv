// ============================================================================
// tb_top.sv : top-level scenario testbench of gw_top
// ============================================================================

module tb_top;

  import gw_pkg::*;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  localparam int unsigned FLAG_FIELDS = 1 << 0;
  localparam int unsigned FLAG_NORECORD = 1 << 1;
  localparam int unsigned FLAG_EXPIRE = 1 << 2;
  localparam int unsigned FLAG_OPTIONAL = 1 << 3;
  localparam int unsigned FLAG_CYCLES = 1 << 4;
  localparam int unsigned FLAG_SEGMENT = 1 << 5;
  localparam int unsigned FLAG_NEVER = 1 << 6;
  localparam int unsigned FLAG_ALT_TAG = 1 << 7;
  localparam int unsigned FLAG_SEGTIME = 1 << 8;

  localparam int unsigned EXPIRE_SLACK = 2000;

  // cycles from a failed attempt to the next one
  localparam int unsigned ATTEMPT_GAP = 4;

  // reset trigger events
  localparam int unsigned EV_NOW = 0;
  localparam int unsigned EV_AW = 1;
  localparam int unsigned EV_W = 2;
  localparam int unsigned EV_AR = 3;
  localparam int unsigned EV_R = 4;
  localparam int unsigned EV_B = 5;
  localparam int unsigned EV_S = 6;
  // beats that are not the last of their burst or segment
  localparam int unsigned EV_R_INNER = 7;
  localparam int unsigned EV_W_INNER = 8;
  localparam int unsigned EV_S_INNER = 9;

  // --------------------------------------------------------------------------
  // Clock, reset and ports
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  // the clock stops low while clk_run is clear
  bit clk_run = 1'b1;
  always #2 clk = clk_run ? ~clk : 1'b0;

  logic [REG_ADDR_W-1:0] s_axil_awaddr;
  logic                  s_axil_awvalid;
  logic                  s_axil_awready;
  logic [          31:0] s_axil_wdata;
  logic [           3:0] s_axil_wstrb;
  logic                  s_axil_wvalid;
  logic                  s_axil_wready;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_bvalid;
  logic                  s_axil_bready;
  logic [REG_ADDR_W-1:0] s_axil_araddr;
  logic                  s_axil_arvalid;
  logic                  s_axil_arready;
  logic [          31:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic                  s_axil_rvalid;
  logic                  s_axil_rready;

  logic [  MEM_ID_W-1:0] m_axi_awid;
  logic [    ADDR_W-1:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [MEM_DATA_W-1:0] m_axi_wdata;
  logic [MEM_STRB_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [  MEM_ID_W-1:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [  MEM_ID_W-1:0] m_axi_arid;
  logic [    ADDR_W-1:0] m_axi_araddr;
  logic [           7:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [  MEM_ID_W-1:0] m_axi_rid;
  logic [MEM_DATA_W-1:0] m_axi_rdata;
  logic [           1:0] m_axi_rresp;
  logic                  m_axi_rlast;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;

  logic [          63:0] s_axis_tdata;
  logic [           3:0] s_axis_tuser;
  logic                  s_axis_tlast;
  logic                  s_axis_tvalid;
  logic                  s_axis_tready;

  logic                  slot_strobe;
  logic [   CYCLE_W-1:0] cycle_count;
  logic                  irq;

  // --------------------------------------------------------------------------
  // Design and models
  // --------------------------------------------------------------------------

  gw_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr),
      .s_axil_awprot_i (3'd0),
      .s_axil_awvalid_i(s_axil_awvalid),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_wdata_i  (s_axil_wdata),
      .s_axil_wstrb_i  (s_axil_wstrb),
      .s_axil_wvalid_i (s_axil_wvalid),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (s_axil_bready),
      .s_axil_araddr_i (s_axil_araddr),
      .s_axil_arprot_i (3'd0),
      .s_axil_arvalid_i(s_axil_arvalid),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_rdata_o  (s_axil_rdata),
      .s_axil_rresp_o  (s_axil_rresp),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (s_axil_rready),
      .m_axi_awid_o    (m_axi_awid),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (m_axi_awready),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (m_axi_wready),
      .m_axi_bid_i     (m_axi_bid),
      .m_axi_bresp_i   (m_axi_bresp),
      .m_axi_bvalid_i  (m_axi_bvalid),
      .m_axi_bready_o  (m_axi_bready),
      .m_axi_arid_o    (m_axi_arid),
      .m_axi_araddr_o  (m_axi_araddr),
      .m_axi_arlen_o   (m_axi_arlen),
      .m_axi_arsize_o  (m_axi_arsize),
      .m_axi_arburst_o (m_axi_arburst),
      .m_axi_arvalid_o (m_axi_arvalid),
      .m_axi_arready_i (m_axi_arready),
      .m_axi_rid_i     (m_axi_rid),
      .m_axi_rdata_i   (m_axi_rdata),
      .m_axi_rresp_i   (m_axi_rresp),
      .m_axi_rlast_i   (m_axi_rlast),
      .m_axi_rvalid_i  (m_axi_rvalid),
      .m_axi_rready_o  (m_axi_rready),
      .s_axis_tdata_i  (s_axis_tdata),
      .s_axis_tuser_i  (s_axis_tuser),
      .s_axis_tlast_i  (s_axis_tlast),
      .s_axis_tvalid_i (s_axis_tvalid),
      .s_axis_tready_o (s_axis_tready),
      .slot_strobe_i   (slot_strobe),
      .cycle_count_i   (cycle_count),
      .irq_o           (irq)
  );

  tb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .cycle_i  (cycle_count),
      .awid_i   (m_axi_awid),
      .awaddr_i (m_axi_awaddr),
      .awlen_i  (m_axi_awlen),
      .awsize_i (m_axi_awsize),
      .awburst_i(m_axi_awburst),
      .awvalid_i(m_axi_awvalid),
      .awready_o(m_axi_awready),
      .wdata_i  (m_axi_wdata),
      .wstrb_i  (m_axi_wstrb),
      .wlast_i  (m_axi_wlast),
      .wvalid_i (m_axi_wvalid),
      .wready_o (m_axi_wready),
      .bid_o    (m_axi_bid),
      .bresp_o  (m_axi_bresp),
      .bvalid_o (m_axi_bvalid),
      .bready_i (m_axi_bready),
      .arid_i   (m_axi_arid),
      .araddr_i (m_axi_araddr),
      .arlen_i  (m_axi_arlen),
      .arsize_i (m_axi_arsize),
      .arburst_i(m_axi_arburst),
      .arvalid_i(m_axi_arvalid),
      .arready_o(m_axi_arready),
      .rid_o    (m_axi_rid),
      .rdata_o  (m_axi_rdata),
      .rresp_o  (m_axi_rresp),
      .rlast_o  (m_axi_rlast),
      .rvalid_o (m_axi_rvalid),
      .rready_i (m_axi_rready)
  );

  // stream gate release tied to the AW and W handshake of one register write
  int unsigned        gate_requests = 0;
  int unsigned        gate_served = 0;
  bit                 gate_aw_taken = 1'b0;
  bit                 gate_w_taken = 1'b0;
  logic        [31:0] gate_write_cycle = '0;
  logic               gate_pending;
  logic               gate_fire;

  assign gate_pending = gate_requests != gate_served;
  assign gate_fire = gate_pending && (gate_aw_taken || (s_axil_awvalid && s_axil_awready)) &&
      (gate_w_taken || (s_axil_wvalid && s_axil_wready));

  always @(posedge clk) begin
    if (gate_fire) begin
      gate_served      <= gate_requests;
      gate_aw_taken    <= 1'b0;
      gate_w_taken     <= 1'b0;
      gate_write_cycle <= cycle_count;
    end else if (gate_pending) begin
      if (s_axil_awvalid && s_axil_awready) gate_aw_taken <= 1'b1;
      if (s_axil_wvalid && s_axil_wready) gate_w_taken <= 1'b1;
    end
  end

  tb_llr_source u_src (
      .clk_i   (clk),
      .rst_ni  (rst_ni),
      .cycle_i (cycle_count),
      .gate_release_i(gate_fire),
      .tdata_o (s_axis_tdata),
      .tuser_o (s_axis_tuser),
      .tlast_o (s_axis_tlast),
      .tvalid_o(s_axis_tvalid),
      .tready_i(s_axis_tready)
  );

  tb_slot_timer u_timer (
      .clk_i        (clk),
      .cycle_count_o(cycle_count),
      .slot_strobe_o(slot_strobe)
  );

  // --------------------------------------------------------------------------
  // Testbench state
  // --------------------------------------------------------------------------

  typedef struct {
    bit          expected;
    bit          posted;
    bit          seen;
    int unsigned status;
    int unsigned flags;
    int unsigned rnti_idx;
    int unsigned metric;
    int unsigned gap;
    int unsigned cycles;
    int unsigned metric2;
    int unsigned gap2;
    int unsigned cycles2;
    int unsigned bound;
    int unsigned nbits;
    logic [31:0] words[$];
    logic [31:0] desc[16];
    int unsigned ring;
    int unsigned index;
    int unsigned place;
    logic [31:0] deadline;
    logic [31:0] post_cycle;
    logic [31:0] cpl_cycle;
    logic [31:0] predicted;
    logic [31:0] actual;
    int unsigned record_cycles;
    int unsigned record_cycles2;
    int unsigned core;
    bit          entered;
    logic [31:0] entered_by;
    bit          took_tag;
    bit          adaptive;
    int unsigned list_used;
    int unsigned list_used2;
    int unsigned attempt;
    int unsigned attempt2;
    int unsigned attempt_count;
    bit          known_given;
    int unsigned mismatches;
    int unsigned mismatches2;
    bit          recorded;
    logic [31:0] record[8];
    bit          fetch_seen;
    logic [31:0] fetched;
    bit          coded_seen;
    logic [31:0] coded_done;
    bit          record_started;
    int          record_seq;
    logic [31:0] record_aw;
    logic [31:0] entry_aw;
    bit          ready_given;
    int unsigned ready_source;
    int unsigned ready_low;
    int unsigned ready_high;
    int unsigned ready_group;
  } job_t;

  job_t               jobs                 [int];

  // results that a job may give in place of its expectation
  class alt_c;
    int unsigned status;
    int unsigned rnti_idx;
    int unsigned metric;
    int unsigned gap;
    int unsigned cycles;
    int unsigned metric2;
    int unsigned gap2;
    int unsigned cycles2;
    int unsigned nbits;
    logic [31:0] words[$];
  endclass

  alt_c               alts                 [int][$];
  longint             alt_taken            [int];

  int                 errors = 0;
  longint             cycles = 0;
  longint             watchdog = 3_000_000;
  int                 fd;
  string              scenario;

  bit                 bus_lock = 1'b0;
  int unsigned        lite_bp = 0;

  logic        [31:0] ring_addr            [NUM_RINGS];
  int unsigned        ring_size            [NUM_RINGS];
  int unsigned        ring_prod            [NUM_RINGS];
  int unsigned        ring_cons            [NUM_RINGS];
  int unsigned        ring_posts           [NUM_RINGS];

  logic        [31:0] cpl_addr = '0;
  int unsigned        cpl_size = 0;
  int unsigned        cpl_cons = 0;
  bit                 cpl_on = 1'b0;
  bit                 cpl_paused = 1'b0;
  bit                 irq_mode = 1'b1;
  int unsigned        irq_wait = 60000;
  int unsigned        poll_period = 200;
  logic        [31:0] err_seen = '0;
  logic        [31:0] err_allow = '0;

  longint             checked = 0;
  longint             ran = 0;
  longint             finish_equal = 0;
  longint             finish_early = 0;
  longint             finish_split = 0;
  longint             attempts_seen        [int];
  longint             lost_at_reset = 0;
  longint             resets = 0;
  longint             replayed = 0;
  int unsigned        reseed = 0;
  logic        [31:0] saved_reads          [int];
  logic        [31:0] mark_cycle = '0;

  // per-core figures of the next util command, in 0.1 %
  int unsigned        util_minimum = 0;
  int unsigned        util_expected = 0;
  int unsigned        util_whole = 0;

  // completion entries whose own write is made to fail
  bit                 lost_entries         [logic       [31:0]];
  logic        [31:0] last_lost = '0;


  // --------------------------------------------------------------------------
  // Reporting
  // --------------------------------------------------------------------------

  function automatic job_t blank_job();
    job_t job;
    job.expected = 1'b0;
    job.posted   = 1'b0;
    job.seen     = 1'b0;
    job.status   = 0;
    job.flags    = 0;
    job.rnti_idx = 0;
    job.metric   = 0;
    job.gap      = 0;
    job.cycles   = 0;
    job.metric2  = 0;
    job.gap2     = 0;
    job.cycles2  = 0;
    job.bound    = 0;
    job.nbits    = 0;
    job.words.delete();
    job.ring          = 0;
    job.index         = 0;
    job.place         = 0;
    job.deadline      = '0;
    job.post_cycle    = '0;
    job.cpl_cycle     = '0;
    job.predicted     = '0;
    job.actual        = '0;
    job.record_cycles = 0;
    job.record_cycles2 = 0;
    job.core          = 0;
    job.entered       = 1'b0;
    job.entered_by    = '0;
    job.took_tag      = 1'b0;
    job.adaptive      = 1'b0;
    job.list_used     = 0;
    job.list_used2    = 0;
    job.attempt       = 0;
    job.attempt2      = 0;
    job.attempt_count = 0;
    job.known_given   = 1'b0;
    job.mismatches    = 0;
    job.mismatches2   = 0;
    job.recorded      = 1'b0;
    job.fetch_seen    = 1'b0;
    job.fetched       = '0;
    job.coded_seen    = 1'b0;
    job.coded_done    = '0;
    job.record_started = 1'b0;
    job.record_seq    = -1;
    job.record_aw     = '0;
    job.entry_aw      = '0;
    job.ready_given   = 1'b0;
    job.ready_source  = 0;
    job.ready_low     = 0;
    job.ready_high    = 0;
    job.ready_group   = 0;
    for (int i = 0; i < 8; i++) job.record[i] = '0;
    for (int i = 0; i < 16; i++) job.desc[i] = '0;
    return job;
  endfunction

  function automatic void fail(string text);
    $display("ERROR: [%0t] cycle %08h: %s", $time, cycle_count, text);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (cycles > watchdog) begin
      $display("ERROR: watchdog expired after %0d cycles", cycles);
      foreach (jobs[id]) begin
        if (jobs[id].expected && !jobs[id].seen && jobs[id].posted)
          $display("  job %0d still outstanding", id);
      end
      $display("TEST FAILED");
      $finish;
    end
  end

  // --------------------------------------------------------------------------
  // Port rules
  // --------------------------------------------------------------------------

  // quiet while in reset and for two cycles after
  //
  // The first clock edge after power-on is not checked. Its outputs depend
  // on the random initial state: with some seeds they are high there and
  // low from the second edge on. Resets in mid-traffic are checked from
  // their first edge.
  int unsigned since_reset = 0;
  bit          powered = 1'b0;
  function automatic logic [11:0] port_active();
    return {
      s_axil_awready,
      s_axil_wready,
      s_axil_arready,
      s_axil_bvalid,
      s_axil_rvalid,
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_arvalid,
      m_axi_bready,
      m_axi_rready,
      s_axis_tready,
      1'b0
    };
  endfunction

  always @(posedge clk) begin
    automatic logic [11:0] active = port_active();
    if (!rst_ni) since_reset = 0;
    if (powered && (!rst_ni || since_reset < 2)) begin
      if (active != '0)
        fail($sformatf("port handshake signal high in or just after reset (%03h)", active));
    end
    powered = 1'b1;
    if (rst_ni && since_reset < 1000) since_reset++;
  end

  property stable_while_waiting(logic valid, logic ready, logic [255:0] payload);
    @(posedge clk) disable iff (!rst_ni) (valid && !ready) |=> (valid && $stable(
        payload
    ));
  endproperty

  a_aw_stable :
  assert property (stable_while_waiting(
      m_axi_awvalid,
      m_axi_awready,
      256'({
        m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst
      })
  ));
  a_w_stable :
  assert property (stable_while_waiting(
      m_axi_wvalid, m_axi_wready, 256'({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  ));
  a_ar_stable :
  assert property (stable_while_waiting(
      m_axi_arvalid,
      m_axi_arready,
      256'({
        m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst
      })
  ));
  a_b_stable :
  assert property (stable_while_waiting(s_axil_bvalid, s_axil_bready, 256'(s_axil_bresp)));
  a_r_stable :
  assert property (stable_while_waiting(
      s_axil_rvalid, s_axil_rready, 256'({s_axil_rdata, s_axil_rresp})
  ));

  // handshake cycle of a marked register write, the later of AW and W
  bit          mark_pending = 1'b0;
  bit          mark_aw = 1'b0;
  bit          mark_w = 1'b0;
  logic [31:0] mark_cycle_write = '0;
  int          arm_offsets           [$];

  always @(posedge clk) begin
    if (mark_pending) begin
      if (s_axil_awvalid && s_axil_awready) mark_aw = 1'b1;
      if (s_axil_wvalid && s_axil_wready) mark_w = 1'b1;
      if (mark_aw && mark_w) begin
        mark_cycle_write = cycle_count;
        mark_pending     = 1'b0;
        mark_aw          = 1'b0;
        mark_w           = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Core done monitor
  // --------------------------------------------------------------------------

  longint done_two = 0;
  longint done_three = 0;
  int     done_most = 0;
  int     done_wanted = 0;

  always @(posedge clk) begin
    if (rst_ni) begin
      automatic int together = $countones(u_dut.core_done);
      if (together == 2) done_two++;
      if (together == 3) done_three++;
      if (together > done_most) done_most = together;
    end
  end

  // --------------------------------------------------------------------------
  // Memory port monitor
  // --------------------------------------------------------------------------

  localparam int unsigned NUM_IDS = 1 << MEM_ID_W;

  typedef struct {
    int unsigned id;
    bit          write;
    logic [31:0] low;
    logic [31:0] high;
  } window_t;

  // bursts in flight per ID, from the address handshake to the last response
  int      reads_open           [NUM_IDS];
  int      writes_open          [NUM_IDS];
  longint  reads_issued         [NUM_IDS];
  longint  reads_closed         [NUM_IDS];
  longint  writes_issued        [NUM_IDS];
  longint  writes_closed        [NUM_IDS];
  window_t windows              [      $];
  longint  all_busy_cycles = 0;
  longint  fill_busy_cycles = 0;
  longint  ar_switches = 0;
  int      last_arid = -1;

  initial begin
    for (int id = 0; id < NUM_IDS; id++) begin
      reads_open[id]    = 0;
      writes_open[id]   = 0;
      reads_issued[id]  = 0;
      reads_closed[id]  = 0;
      writes_issued[id] = 0;
      writes_closed[id] = 0;
    end
  end

  // a burst outside every window of its ID and direction went to the wrong requester
  function automatic void check_window(bit write, logic [3:0] id, logic [31:0] addr,
                                       logic [7:0] len);
    automatic logic [31:0] last = {addr[31:4], 4'd0} + (32'(len) + 32'd1) * 32'd16;
    automatic bit          known = 1'b0;
    automatic bit          matched = 1'b0;
    foreach (windows[i]) begin
      if (windows[i].id == int'(id) && windows[i].write == write) begin
        known = 1'b1;
        if (addr >= windows[i].low && last <= windows[i].high) matched = 1'b1;
      end
    end
    if (windows.size() != 0 && !matched) begin
      fail($sformatf(
           "%s burst of ID %0d at %08h len %0d is outside %s",
           write ? "write" : "read",
           id,
           addr,
           len,
           known ? "every window of that ID" : "any window (ID unused)"
           ));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_ni) begin
      // bursts cut by the reset are neither lost nor answered
      for (int id = 0; id < NUM_IDS; id++) begin
        reads_issued[id]  = reads_closed[id];
        writes_issued[id] = writes_closed[id];
        reads_open[id]    = 0;
        writes_open[id]   = 0;
      end
      last_arid = -1;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        check_window(1'b0, m_axi_arid, m_axi_araddr, m_axi_arlen);
        reads_open[m_axi_arid]++;
        reads_issued[m_axi_arid]++;
        if (last_arid >= 0 && last_arid != int'(m_axi_arid)) ar_switches++;
        last_arid = int'(m_axi_arid);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        check_window(1'b1, m_axi_awid, m_axi_awaddr, m_axi_awlen);
        writes_open[m_axi_awid]++;
        writes_issued[m_axi_awid]++;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        reads_open[m_axi_rid]--;
        reads_closed[m_axi_rid]++;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        writes_open[m_axi_bid]--;
        writes_closed[m_axi_bid]++;
      end

      // descriptor fetch, intake reads, recovery, encoder and result writer together
      if (reads_open[0] > 0 && reads_open[1] > 0 && reads_open[2] > 0 &&
          (reads_open[3] > 0 || writes_open[3] > 0) && writes_open[4] > 0)
        all_busy_cycles++;
      if (reads_open[1] > 0 && reads_open[2] > 0) fill_busy_cycles++;
    end
  end

  // every burst answered and the memory model empty
  task automatic wait_quiet(longint timeout);
    automatic longint start = cycles;
    forever begin
      automatic bit busy = u_mem.aw_queue.size() != 0 || u_mem.w_queue.size() != 0;
      for (int id = 0; id < NUM_IDS; id++) begin
        if (reads_open[id] != 0 || writes_open[id] != 0) busy = 1'b1;
        if (u_mem.r_pending[id].size() != 0 || u_mem.b_pending[id].size() != 0) busy = 1'b1;
      end
      if (!busy) break;
      if (cycles - start > timeout) begin
        fail($sformatf(
             "memory port still busy after %0d cycles (write queue %0d, data queue %0d)",
             timeout,
             u_mem.aw_queue.size(),
             u_mem.w_queue.size()
             ));
        break;
      end
      @(posedge clk);
    end
    for (int id = 0; id < NUM_IDS; id++) begin
      if (reads_issued[id] != 0 || writes_issued[id] != 0) begin
        $display(
            "RESULT bursts: ID %0d read %0d issued %0d answered, write %0d issued %0d answered",
            id, reads_issued[id], reads_closed[id], writes_issued[id], writes_closed[id]);
      end
      if (reads_issued[id] != reads_closed[id] || writes_issued[id] != writes_closed[id]) begin
        fail($sformatf("ID %0d: bursts issued and answered differ", id));
      end
      if (reads_open[id] < 0 || writes_open[id] < 0)
        fail($sformatf("ID %0d: response without a burst", id));
    end
  endtask

  // --------------------------------------------------------------------------
  // Result writer order monitor
  // --------------------------------------------------------------------------

  localparam int unsigned SOURCE_CORE = 0;
  localparam int unsigned SOURCE_ENCODER = 1;
  localparam int unsigned SOURCE_REJECT = 2;
  localparam int unsigned PORT_DELAY = 2;
  localparam int unsigned SLICE_LAG = 4;
  localparam int unsigned ENCODER_DEPTH = 1;
  localparam int unsigned REJECT_DEPTH = 3;
  localparam int unsigned ENTRY_DELAY = 2;
  localparam longint NEVER = -(64'sd1 <<< 62);

  bit                 writer_on = 1'b0;
  int unsigned        writer_bound = 0;
  int unsigned        entry_bound = 0;
  int                 records_started = 0;
  int                 entries_checked = 0;
  int                 desc_job             [logic [31:0]];
  int                 coded_job            [logic [27:0]];
  int                 record_job           [logic [31:0]];
  logic        [31:0] entry_aw_at          [int unsigned];
  logic        [31:0] desc_reads           [$];
  int unsigned        desc_beat = 0;
  logic        [31:0] coded_writes         [$];

  // signed distance a - b of two cycle stamps
  function automatic longint since(logic [31:0] a, logic [31:0] b);
    return longint'($signed(a - b));
  endfunction

  always @(posedge clk) begin
    if (!rst_ni) begin
      desc_reads.delete();
      desc_beat = 0;
      coded_writes.delete();
    end else begin
      // descriptor fetches, done at the last beat of each descriptor
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == MEM_ID_W'(0)) desc_reads.push_back(m_axi_araddr);
      if (m_axi_rvalid && m_axi_rready && m_axi_rid == MEM_ID_W'(0) && desc_reads.size() != 0) begin
        automatic logic [31:0] addr = {desc_reads[0][31:4], 4'd0} + 32'(16 * desc_beat) - 32'd48;
        if (desc_job.exists(addr)) begin
          jobs[desc_job[addr]].fetch_seen = 1'b1;
          jobs[desc_job[addr]].fetched    = cycle_count;
        end
        desc_beat++;
        if (m_axi_rlast) begin
          void'(desc_reads.pop_front());
          desc_beat = 0;
        end
      end

      // coded bits of the encoder, done at their last response
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == MEM_ID_W'(3))
        coded_writes.push_back(m_axi_awaddr);
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == MEM_ID_W'(3) && coded_writes.size() != 0) begin
        automatic logic [31:0] addr = coded_writes.pop_front();
        if (coded_job.exists(addr[31:4])) begin
          jobs[coded_job[addr[31:4]]].coded_seen = 1'b1;
          jobs[coded_job[addr[31:4]]].coded_done = cycle_count;
        end
      end

      // record starts and completion entries in write order
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == MEM_ID_W'(4)) begin
        if (record_job.exists(m_axi_awaddr) && !jobs[record_job[m_axi_awaddr]].record_started) begin
          automatic int id = record_job[m_axi_awaddr];
          jobs[id].record_started = 1'b1;
          jobs[id].record_seq     = records_started++;
          jobs[id].record_aw      = cycle_count;
        end else if (cpl_on && m_axi_awaddr >= cpl_addr && m_axi_awaddr < cpl_addr + 32'(16 * cpl_size)) begin
          entry_aw_at[int'((m_axi_awaddr - cpl_addr) >> 4)] = cycle_count;
        end
      end
    end
  end

  // completion entries must follow the records
  function automatic void check_entry_order(int id, int unsigned slot);
    if (!writer_on) return;
    if (!jobs[id].record_started) begin
      fail($sformatf("job %0d: completion entry without a record start on the port", id));
    end else if (jobs[id].record_seq != entries_checked) begin
      fail($sformatf("job %0d: completion entry %0d belongs to record %0d", id, entries_checked,
                     jobs[id].record_seq));
    end
    if (entry_aw_at.exists(slot)) jobs[id].entry_aw = entry_aw_at[slot];
    else fail($sformatf("job %0d: no write of its completion entry seen", id));
    entries_checked++;
  endfunction

  // --------------------------------------------------------------------------
  // Stream first-beat monitor
  // --------------------------------------------------------------------------

  localparam int unsigned MAX_SEGMENTS = 256;

  // segment ids in stream order, as queued by the scenario
  int     stream_ids            [           $];
  bit     stream_first = 1'b1;
  bit     stream_offered = 1'b0;
  bit     stream_rule = 1'b1;
  int     first_ready           [MAX_SEGMENTS];
  longint first_beats = 0;
  longint first_ready_high = 0;

  // outcome of each reader race round against the offer's distance from the descriptor
  int     race_offsets          [           $];
  bit     race_tags             [           $];

  initial for (int i = 0; i < MAX_SEGMENTS; i++) first_ready[i] = -1;

  always @(posedge clk) begin
    if (!rst_ni) begin
      stream_ids.delete();
      stream_first   = 1'b1;
      stream_offered = 1'b0;
    end else if (s_axis_tvalid) begin
      // TREADY in the first cycle a segment's first beat is offered
      if (stream_first && !stream_offered) begin
        automatic int segment = (stream_ids.size() != 0) ? stream_ids[0] : -1;
        stream_offered = 1'b1;
        first_beats++;
        if (s_axis_tready) first_ready_high++;
        if (segment >= 0) first_ready[segment] = int'(s_axis_tready);
        if (stream_rule && s_axis_tready) begin
          fail($sformatf(
               "segment %0d: TREADY high in the first cycle its first beat was offered", segment));
        end
      end
      if (s_axis_tready) begin
        stream_first   = s_axis_tlast;
        stream_offered = 1'b0;
        if (s_axis_tlast && stream_ids.size() != 0) void'(stream_ids.pop_front());
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register port driver
  // --------------------------------------------------------------------------

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  localparam int unsigned LITE_TIMEOUT = 20000;

  function automatic void lite_hung(string what, logic [11:0] addr);
    $display("ERROR: register port never answered the %s of %03h", what, addr);
    $display("TEST FAILED");
    $finish;
  endfunction

  task automatic lock_bus();
    while (bus_lock) @(posedge clk);
    bus_lock = 1'b1;
  endtask

  task automatic unlock_bus();
    bus_lock = 1'b0;
  endtask

  // AW and W go together or in either order, and every wait aborts on reset
  task automatic lite_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp, output bit ok);
    automatic int unsigned order = $urandom % 3;
    automatic bit aw_done = 1'b0;
    automatic bit w_done = 1'b0;
    automatic int unsigned waited = 0;
    ok   = 1'b0;
    resp = RESP_OKAY;
    s_axil_awaddr  <= addr;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= strb;
    s_axil_awvalid <= (order != 2);
    s_axil_wvalid  <= (order != 1);
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (++waited > LITE_TIMEOUT) lite_hung("write", addr);
      if (!rst_ni) begin
        s_axil_awvalid <= 1'b0;
        s_axil_wvalid  <= 1'b0;
        return;
      end
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
      if (order == 1 && aw_done && !w_done) s_axil_wvalid <= 1'b1;
      if (order == 2 && w_done && !aw_done) s_axil_awvalid <= 1'b1;
    end
    s_axil_bready <= !chance(lite_bp);
    forever begin
      @(posedge clk);
      if (++waited > LITE_TIMEOUT) lite_hung("write response", addr);
      if (!rst_ni) begin
        s_axil_bready <= 1'b0;
        return;
      end
      if (s_axil_bvalid && s_axil_bready) break;
      s_axil_bready <= !chance(lite_bp);
    end
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
    ok = 1'b1;
  endtask

  // starts in the current cycle, so a call at reset release offers the first cycle
  task automatic lite_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp, output bit ok);
    automatic int unsigned waited = 0;
    ok   = 1'b0;
    data = '0;
    resp = RESP_OKAY;
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    forever begin
      @(posedge clk);
      if (++waited > LITE_TIMEOUT) lite_hung("read", addr);
      if (!rst_ni) begin
        s_axil_arvalid <= 1'b0;
        return;
      end
      if (s_axil_arvalid && s_axil_arready) break;
    end
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= !chance(lite_bp);
    forever begin
      @(posedge clk);
      if (++waited > LITE_TIMEOUT) lite_hung("read data", addr);
      if (!rst_ni) begin
        s_axil_rready <= 1'b0;
        return;
      end
      if (s_axil_rvalid && s_axil_rready) break;
      s_axil_rready <= !chance(lite_bp);
    end
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
    ok = 1'b1;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    bit ok;
    lock_bus();
    lite_write(addr, data, 4'hF, resp, ok);
    unlock_bus();
    if (ok && resp != RESP_OKAY)
      fail($sformatf("write %03h = %08h answered resp %0d", addr, data, resp));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    bit ok;
    lock_bus();
    lite_read(addr, data, resp, ok);
    unlock_bus();
    if (ok && resp != RESP_OKAY) fail($sformatf("read %03h answered resp %0d", addr, resp));
  endtask

  // --------------------------------------------------------------------------
  // Completion checks
  // --------------------------------------------------------------------------

  function automatic logic [31:0] ring_reg(int unsigned ring, logic [11:0] field);
    return 32'(REG_RING_BASE) + 32'(ring * REG_RING_STRIDE) + 32'(field);
  endfunction

  function automatic bit is_encode_type(logic [3:0] job_type);
    return job_type[2];
  endfunction

  function automatic void check_payload(int id, logic [31:0] base, string what);
    automatic int mismatches = 0;
    foreach (jobs[id].words[i]) begin
      automatic logic [31:0] actual = u_mem.read_word(base + 32'(4 * i));
      if (actual !== jobs[id].words[i]) begin
        if (mismatches < 4) begin
          fail($sformatf(
               "job %0d %s word %0d: expected %08h, observed %08h",
               id,
               what,
               i,
               jobs[id].words[i],
               actual
               ));
        end
        mismatches++;
      end
      u_mem.forget_line(base + 32'(4 * i));
    end
    if (mismatches > 4)
      fail($sformatf("job %0d %s: %0d words differ in all", id, what, mismatches));
  endfunction

  function automatic void check_record(int id, logic [31:0] cpl_actual);
    automatic logic [31:0] base = jobs[id].desc[5];
    automatic logic [31:0] record[8];
    automatic logic [3:0] job_type = jobs[id].desc[0][3:0];
    automatic bit encode = is_encode_type(job_type);
    automatic
    bit
    did_run = (jobs[id].status == ST_OK) || (!encode && jobs[id].status == ST_CRC_FAIL);
    automatic bit segmented = (jobs[id].flags & FLAG_SEGMENT) != 0;

    if (!u_mem.line_was_written(base) || !u_mem.line_was_written(base + 16)) begin
      fail($sformatf("job %0d: record at %08h was not written", id, base));
    end
    for (int i = 0; i < 8; i++) record[i] = u_mem.read_word(base + 32'(4 * i));
    u_mem.forget_line(base);
    u_mem.forget_line(base + 16);

    if (record[0][3:0] != 4'(jobs[id].status)) begin
      fail($sformatf("job %0d: record status %0d, expected %0d", id, record[0][3:0], jobs[id].status
           ));
    end
    if (record[0][7:4] != job_type) fail($sformatf("job %0d: record type %0d", id, record[0][7:4]));
    if (record[0][13:12] != 2'(jobs[id].ring))
      fail($sformatf("job %0d: record ring %0d", id, record[0][13:12]));
    if (record[0][31:16] != 16'(id))
      fail($sformatf("job %0d: record job_id %0d", id, record[0][31:16]));
    if (record[2] != cpl_actual) begin
      fail($sformatf(
           "job %0d: record actual finish %08h, completion %08h", id, record[2], cpl_actual));
    end
    jobs[id].predicted     = record[1];
    jobs[id].actual        = record[2];
    jobs[id].record_cycles = int'(record[5][31:16]);
    jobs[id].record_cycles2 = int'(record[7][31:16]);
    jobs[id].core          = int'(record[0][15:14]);
    if ((record[0][8] != record[0][14]) || (jobs[id].core >= gw_cfg_pkg::NUM_CORES))
      fail($sformatf("job %0d: record core fields %0d and %0d", id, record[0][15:14], record[0][8]));
    jobs[id].recorded      = 1'b1;
    for (int i = 0; i < 8; i++) jobs[id].record[i] = record[i];

    if (!jobs[id].adaptive && jobs[id].desc[0][31:28] == '0) begin
      check_fixed_list(id, record, did_run && !encode, segmented);
    end
    check_mismatches(id, record, did_run && !encode);
    if (did_run) begin
      ran++;
      if (jobs[id].adaptive) check_attempts(id, record);
      else if (record[1] == record[2]) finish_equal++;
      else fail($sformatf("job %0d: predicted finish %08h, actual %08h", id, record[1], record[2]));
      if (cycle_after(record[1], jobs[id].deadline)) begin
        fail($sformatf(
             "job %0d: admitted with predicted finish %08h after its deadline %08h",
             id,
             record[1],
             jobs[id].deadline
             ));
      end
      if (cycle_after(record[2], jobs[id].deadline)) begin
        fail($sformatf(
             "job %0d: finished at %08h after its deadline %08h", id, record[2], jobs[id].deadline
             ));
      end
      if (record[5][10:0] != jobs[id].desc[1][10:0]) begin
        fail($sformatf("job %0d: record A %0d", id, record[5][10:0]));
      end
      if (!encode && record[0][11] != segmented)
        fail($sformatf("job %0d: record segmented %0d", id, record[0][11]));
    end else if (encode && jobs[id].status == ST_MEM_ERR) begin
      // the finish cycles of an encode with a memory error are not specified
      if (record[1] != record[2]) begin
        fail($sformatf("job %0d: predicted finish %08h, actual %08h", id, record[1], record[2]));
      end
    end else begin
      if (jobs[id].adaptive && (record[3][24:20] != '0 || record[6][24:20] != '0)) begin
        fail($sformatf(
             "job %0d: rejected job has list sizes %0d %0d, expected 0",
             id,
             record[3][24:20],
             record[6][24:20]
             ));
      end
      if (record[1] != '0 || record[2] != '0) begin
        fail($sformatf(
             "job %0d: rejected job has finish cycles %08h %08h, expected 0",
             id,
             record[1],
             record[2]
             ));
      end
    end

    if ((jobs[id].flags & FLAG_FIELDS) != 0) begin
      if (record[0][10:9] != 2'(jobs[id].rnti_idx)) begin
        fail($sformatf(
             "job %0d: RNTI index %0d, expected %0d", id, record[0][10:9], jobs[id].rnti_idx));
      end
      if (record[3][19:0] != 20'(jobs[id].metric)) begin
        fail($sformatf("job %0d: metric %0d, expected %0d", id, record[3][19:0], jobs[id].metric));
      end
      if (record[4][15:0] != 16'(jobs[id].gap)) begin
        fail($sformatf("job %0d: gap %04h, expected %04h", id, record[4][15:0], 16'(jobs[id].gap)));
      end
      if (segmented) begin
        if (record[6][19:0] != 20'(jobs[id].metric2)) begin
          fail($sformatf("job %0d: metric2 %0d, expected %0d", id, record[6][19:0], jobs[id].metric2
               ));
        end
        if (record[7][15:0] != 16'(jobs[id].gap2)) begin
          fail($sformatf(
               "job %0d: gap2 %04h, expected %04h", id, record[7][15:0], 16'(jobs[id].gap2)));
        end
        if (record[7][31:16] != 16'(jobs[id].cycles2)) begin
          fail($sformatf(
               "job %0d: cycles2 %0d, expected %0d", id, record[7][31:16], jobs[id].cycles2));
        end
      end
    end
    if ((jobs[id].flags & (FLAG_FIELDS | FLAG_CYCLES)) != 0) begin
      if (record[5][31:16] != 16'(jobs[id].cycles)) begin
        fail($sformatf(
             "job %0d: cycle count %0d, expected %0d", id, record[5][31:16], jobs[id].cycles));
      end
    end

    if (jobs[id].nbits != 0) begin
      if (encode) check_payload(id, jobs[id].desc[6], "coded bits");
      else check_payload(id, base + 32, "payload");
    end
  endfunction

  // --------------------------------------------------------------------------
  // Known payload bits
  // --------------------------------------------------------------------------

  // mismatch counts of words 3 and 6 from the model, 0 for a job without known bits or that did not decode
  function automatic void check_mismatches(int id, logic [31:0] record[8], bit decoded);
    automatic bit segmented = (jobs[id].flags & FLAG_SEGMENT) != 0;
    automatic bit given = decoded && jobs[id].known_given;
    automatic logic [5:0] expected = given ? 6'(jobs[id].mismatches) : '0;
    automatic logic [5:0] expected2 = (given && segmented) ? 6'(jobs[id].mismatches2) : '0;

    if (decoded && !given && jobs[id].desc[10] != '0) begin
      fail($sformatf("job %0d: known mask %08h but no mismatch count from the model", id, jobs[id].desc[10]));
    end
    if (record[3][31] || record[6][31]) begin
      fail($sformatf("job %0d: reserved bit 31 set in word 3 (%08h) or word 6 (%08h)", id, record[3], record[6]));
    end
    if (record[3][30:25] != expected || record[6][30:25] != expected2) begin
      fail($sformatf("job %0d: mismatches %0d and %0d in words 3 and 6, expected %0d and %0d", id,
                     record[3][30:25], record[6][30:25], expected, expected2));
    end
    if (jobs[id].desc[10] != '0)
      $display("job %0d: known mask %08h, mismatches %0d and %0d", id, jobs[id].desc[10], record[3][30:25],
               record[6][30:25]);
  endfunction

  // --------------------------------------------------------------------------
  // Adaptive list size
  // --------------------------------------------------------------------------

  function automatic int unsigned list_of_field(logic [3:0] field);
    return (field == '0) ? 16 : int'(field);
  endfunction

  function automatic int unsigned attempts_of(int unsigned first, int unsigned list_size);
    automatic int unsigned size = first;
    automatic int unsigned count = 1;
    if (first == 0) return 1;
    while (size < list_size) begin
      size = (2 * size < list_size) ? 2 * size : list_size;
      count++;
    end
    return count;
  endfunction

  // cycles that a job finishing at attempt k runs short of its predicted finish
  function automatic logic [31:0] early_by(int unsigned count, int unsigned attempt,
                                           int unsigned decode);
    return 32'((count - attempt) * (decode + ATTEMPT_GAP));
  endfunction

  // L in word 3 and for segment 2 in word 6 of a decode that ran, 0 elsewhere
  function automatic void check_fixed_list(int id, logic [31:0] record[8], bit decoded, bit segmented);
    automatic logic [4:0] list_size = decoded ? 5'(list_of_field(jobs[id].desc[0][7:4])) : '0;
    automatic logic [4:0] list_size2 = segmented ? list_size : '0;
    if (record[3][24:20] != list_size || record[6][24:20] != list_size2) begin
      fail($sformatf("job %0d: list sizes %0d and %0d in words 3 and 6, expected %0d and %0d", id,
                     record[3][24:20], record[6][24:20], list_size, list_size2));
    end
  endfunction

  function automatic void check_attempts(int id, logic [31:0] record[8]);
    automatic int unsigned count = attempts_of(int'(jobs[id].desc[0][31:28]),
                                               list_of_field(jobs[id].desc[0][7:4]));
    automatic bit segmented = (jobs[id].flags & FLAG_SEGMENT) != 0;
    automatic int unsigned decode = int'(record[5][31:16]);
    automatic int unsigned decode2 = int'(record[7][31:16]);
    automatic logic [31:0] observed = record[1] - record[2];
    logic [31:0] short1;
    logic [31:0] short2;

    // a count of 1 on an adaptive descriptor is a job expected to run once at L
    if (jobs[id].attempt_count == 1 && count > 1) begin
      $display("job %0d: one attempt at L in place of %0d attempts", id, count);
      count = 1;
    end
    if (count != jobs[id].attempt_count) begin
      fail($sformatf("job %0d: scenario gives %0d attempts, the descriptor %0d", id, jobs[id].attempt_count,
                     count));
    end
    short1 = early_by(count, jobs[id].attempt, decode);
    short2 = early_by(count, jobs[id].attempt2, decode2);
    $display("job %0d: core %0d, finish %08h predicted and %08h actual, D %0d, list size %0d of attempt %0d",
             id, record[0][15:14], record[1], record[2], decode, record[3][24:20], jobs[id].attempt);
    if (record[3][24:20] != 5'(jobs[id].list_used)) begin
      fail($sformatf("job %0d: list size of the last attempt %0d, expected %0d", id, record[3][24:20],
                     jobs[id].list_used));
    end
    if (segmented && record[6][24:20] != 5'(jobs[id].list_used2)) begin
      fail($sformatf("job %0d: segment 2 list size of the last attempt %0d, expected %0d", id,
                     record[6][24:20], jobs[id].list_used2));
    end

    // Segment 2 may start after segment 1 on the same core, so the later
    // finish of a segmented job can belong to either segment.
    if ((jobs[id].flags & FLAG_SEGTIME) != 0) begin
      $display("job %0d: finish left to segtime", id);
    end else if (observed == short1 || (segmented && observed == short2)) begin
      if (observed == '0) finish_equal++;
      else finish_early++;
      if (!attempts_seen.exists(jobs[id].attempt)) attempts_seen[jobs[id].attempt] = 0;
      attempts_seen[jobs[id].attempt]++;
    end else if (segmented && ((record[1] - record[2]) <= ((short1 > short2) ? short1 : short2))) begin
      // Segments on two cores start independently, and the record's two
      // finishes can then come from different segments. Their gap is only
      // bounded by the larger early finish of the two.
      finish_split++;
      $display("job %0d: segments on two cores, finish %0d cycles early", id, observed);
    end else if (segmented) begin
      fail($sformatf(
           "job %0d: predicted finish %08h, actual %08h, expected %0d (attempt %0d of %0d) or %0d (attempt %0d) cycles early",
           id, record[1], record[2], short1, jobs[id].attempt, count, short2, jobs[id].attempt2));
    end else begin
      fail($sformatf(
           "job %0d: predicted finish %08h, actual %08h, expected %0d cycles early (attempt %0d of %0d, D %0d)",
           id, record[1], record[2], short1, jobs[id].attempt, count, decode));
    end
  endfunction

  // Both segments were admitted behind jobs first and second, one on each
  // core, so each segment starts 4 cycles after the predicted finish of
  // the job on its core and the record's finish cycles follow exactly.
  function automatic void check_segment_times(int id, int first, int second);
    automatic int unsigned count = attempts_of(int'(jobs[id].desc[0][31:28]),
                                               list_of_field(jobs[id].desc[0][7:4]));
    automatic int same = (jobs[first].core == jobs[id].core) ? first : second;
    automatic int other = (same == first) ? second : first;
    automatic logic [31:0] start1 = jobs[same].predicted + ATTEMPT_GAP;
    automatic logic [31:0] start2 = jobs[other].predicted + ATTEMPT_GAP;
    automatic int unsigned decode1 = jobs[id].record_cycles;
    automatic int unsigned decode2 = jobs[id].record_cycles2;
    automatic logic [31:0] worst1 = start1 + 32'(count * decode1 + ATTEMPT_GAP * (count - 1));
    automatic logic [31:0] worst2 = start2 + 32'(count * decode2 + ATTEMPT_GAP * (count - 1));
    automatic logic [31:0] end1 = worst1 - early_by(count, jobs[id].attempt, decode1);
    automatic logic [31:0] end2 = worst2 - early_by(count, jobs[id].attempt2, decode2);
    automatic logic [31:0] predicted = cycle_after(worst2, worst1) ? worst2 : worst1;
    automatic logic [31:0] actual = cycle_after(end2, end1) ? end2 : end1;

    if (jobs[first].core == jobs[second].core) begin
      fail($sformatf("segment check of job %0d: jobs %0d and %0d share core %0d", id, first, second,
                     jobs[first].core));
      return;
    end
    $display("job %0d: segments start at %08h and %08h, end at %08h and %08h", id, start1, start2, end1,
             end2);
    if (jobs[id].predicted != predicted || jobs[id].actual != actual) begin
      fail($sformatf("job %0d: finish %08h predicted and %08h actual, expected %08h and %08h", id,
                     jobs[id].predicted, jobs[id].actual, predicted, actual));
    end
  endfunction

  function automatic bit ran_job(int id);
    return jobs.exists(id) && jobs[id].seen && jobs[id].actual != '0;
  endfunction

  // predicted start, the predicted finish less the worst-case decode time
  function automatic logic [31:0] start_cycle(int id);
    automatic int unsigned count = attempts_of(int'(jobs[id].desc[0][31:28]),
                                               list_of_field(jobs[id].desc[0][7:4]));
    return jobs[id].predicted - 32'(count * jobs[id].record_cycles + ATTEMPT_GAP * (count - 1));
  endfunction

  function automatic bit alt_fits(int id, alt_c alt, logic [3:0] status);
    automatic logic [31:0] base = jobs[id].desc[5];
    automatic logic [31:0] record[8];
    for (int i = 0; i < 8; i++) record[i] = u_mem.read_word(base + 32'(4 * i));
    if (status != 4'(alt.status) || record[0][3:0] != 4'(alt.status)) return 1'b0;
    if (record[0][10:9] != 2'(alt.rnti_idx) || record[3][19:0] != 20'(alt.metric)) return 1'b0;
    if (record[4][15:0] != 16'(alt.gap) || record[5][31:16] != 16'(alt.cycles)) return 1'b0;
    if ((jobs[id].flags & FLAG_SEGMENT) != 0) begin
      if (record[6][19:0] != 20'(alt.metric2) || record[7][15:0] != 16'(alt.gap2)) return 1'b0;
      if (record[7][31:16] != 16'(alt.cycles2)) return 1'b0;
    end
    foreach (alt.words[i]) begin
      if (u_mem.read_word(base + 32 + 32'(4 * i)) !== alt.words[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // the first alternative that the record fits replaces the expectation
  function automatic void pick_alternative(int id, logic [3:0] status);
    if (!alts.exists(id)) return;
    foreach (alts[id][k]) begin
      if (alt_fits(id, alts[id][k], status)) begin
        jobs[id].status   = alts[id][k].status;
        jobs[id].rnti_idx = alts[id][k].rnti_idx;
        jobs[id].metric   = alts[id][k].metric;
        jobs[id].gap      = alts[id][k].gap;
        jobs[id].cycles   = alts[id][k].cycles;
        jobs[id].metric2  = alts[id][k].metric2;
        jobs[id].gap2     = alts[id][k].gap2;
        jobs[id].cycles2  = alts[id][k].cycles2;
        jobs[id].nbits    = alts[id][k].nbits;
        jobs[id].words    = alts[id][k].words;
        if (!alt_taken.exists(k)) alt_taken[k] = 0;
        alt_taken[k]++;
        $display("job %0d fits alternative %0d of %0d (D %0d)", id, k, alts[id].size(),
                 alts[id][k].cycles);
        return;
      end
    end
    $display("job %0d fits none of its %0d alternatives", id, alts[id].size());
  endfunction

  function automatic void check_entry(logic [31:0] entry_addr);
    automatic logic [31:0] word[4];
    automatic int          id;
    if (lost_entries.exists(entry_addr)) begin
      lost_entries.delete(entry_addr);
      if (u_mem.line_was_written(entry_addr))
        fail($sformatf("completion entry at %08h was written although its write failed", entry_addr
             ));
      u_mem.forget_line(entry_addr);
      return;
    end
    for (int i = 0; i < 4; i++) word[i] = u_mem.read_word(entry_addr + 32'(4 * i));
    id = int'(word[0][15:0]);
    if (!u_mem.line_was_written(entry_addr))
      fail($sformatf("completion entry at %08h was not written", entry_addr));
    if (!jobs.exists(id) || !jobs[id].expected || !jobs[id].posted) begin
      fail($sformatf("unexpected completion for job %0d (status %0d)", id, word[0][19:16]));
      u_mem.forget_line(entry_addr);
      return;
    end
    if ((jobs[id].flags & FLAG_NEVER) != 0) begin
      fail($sformatf("job %0d completed although its record write failed", id));
    end
    if (jobs[id].seen) begin
      fail($sformatf("duplicate completion for job %0d", id));
      u_mem.forget_line(entry_addr);
      return;
    end
    jobs[id].seen      = 1'b1;
    jobs[id].cpl_cycle = u_mem.write_cycle(entry_addr);
    check_entry_order(id, int'((entry_addr - cpl_addr) >> 4));
    u_mem.forget_line(entry_addr);
    checked++;

    // a job allowed to lose its generation is checked as a plain LLR_TAG rejection
    if ((jobs[id].flags & FLAG_ALT_TAG) != 0 && word[0][19:16] == 4'(ST_LLR_TAG)) begin
      jobs[id].took_tag = 1'b1;
      jobs[id].status   = ST_LLR_TAG;
      jobs[id].flags    = jobs[id].flags & ~(FLAG_FIELDS | FLAG_SEGMENT);
      jobs[id].nbits    = 0;
      jobs[id].words.delete();
    end

    if ((jobs[id].flags & FLAG_NORECORD) == 0) pick_alternative(id, word[0][19:16]);

    if (word[0][19:16] != 4'(jobs[id].status)) begin
      fail($sformatf("job %0d: status %0d, expected %0d", id, word[0][19:16], jobs[id].status));
    end
    if (word[0][23:20] != jobs[id].desc[0][3:0])
      fail($sformatf("job %0d: completion type %0d", id, word[0][23:20]));
    if (word[0][25:24] != 2'(jobs[id].ring))
      fail($sformatf("job %0d: completion ring %0d", id, word[0][25:24]));
    if (word[1][15:0] != 16'(jobs[id].index)) begin
      fail($sformatf(
           "job %0d: descriptor index %0d, expected %0d", id, word[1][15:0], jobs[id].index));
    end
    if (word[2] != {jobs[id].desc[5][31:4], 4'd0})
      fail($sformatf("job %0d: completion result_addr %08h", id, word[2]));

    if ((jobs[id].flags & FLAG_NORECORD) == 0) check_record(id, word[3]);

    if ((jobs[id].flags & FLAG_EXPIRE) != 0) begin
      automatic logic [31:0] earliest = jobs[id].deadline - 32'(jobs[id].bound);
      if (cycle_after(earliest, jobs[id].cpl_cycle)) begin
        fail($sformatf(
             "job %0d: rejected at %08h, before it became unreachable at %08h",
             id,
             jobs[id].cpl_cycle,
             earliest
             ));
      end
      if (cycle_after(jobs[id].cpl_cycle, jobs[id].deadline + EXPIRE_SLACK)) begin
        fail($sformatf(
             "job %0d: expiry reported at %08h, long after its deadline %08h",
             id,
             jobs[id].cpl_cycle,
             jobs[id].deadline
             ));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Completion ring consumer
  // --------------------------------------------------------------------------

  task automatic service_completions(bit timed_out);
    logic [31:0] value;
    logic [31:0] prod;
    int unsigned found = 0;

    if (irq_mode) begin
      reg_read(REG_IRQ_STATUS, value);
      if (!rst_ni) return;
      if (value[1:0] != 2'b00) reg_write(REG_IRQ_STATUS, {30'd0, value[1:0]});
      if (value[IRQ_ERR]) begin
        logic [31:0] err;
        reg_read(REG_ERR_STATUS, err);
        err_seen |= err;
        $display("[%0t] host: error interrupt, ERR_STATUS %08h", $time, err);
      end
    end
    reg_read(REG_CPL_PROD, prod);
    if (!rst_ni || !cpl_on) return;
    while (cpl_cons != int'(prod) % cpl_size) begin
      check_entry(cpl_addr + 32'(16 * cpl_cons));
      cpl_cons = (cpl_cons + 1) % cpl_size;
      found++;
    end
    if (found != 0) reg_write(REG_CPL_CONS, 32'(cpl_cons));
    if (found != 0 && timed_out && irq_mode) begin
      fail($sformatf("%0d completion entries were written but no interrupt came", found));
    end
  endtask

  initial begin : consumer
    forever begin
      automatic int unsigned waited = 0;
      @(posedge clk);
      if (!rst_ni || !cpl_on || cpl_paused) continue;
      while (rst_ni && cpl_on && !cpl_paused && waited < (irq_mode ? irq_wait : poll_period) &&
             !(irq_mode && irq)) begin
        @(posedge clk);
        waited++;
      end
      if (!rst_ni || !cpl_on || cpl_paused) continue;
      service_completions(!irq);
    end
  end

  // --------------------------------------------------------------------------
  // Scenario reading
  // --------------------------------------------------------------------------

  function automatic logic [31:0] next_value();
    logic [31:0] value;
    int count;
    count = $fscanf(fd, "%h", value);
    if (count != 1) begin
      $display("ERROR: scenario ends inside a command");
      $display("TEST FAILED");
      $finish;
    end
    return value;
  endfunction

  function automatic void drop_outstanding();
    foreach (jobs[id]) begin
      if (jobs[id].expected && !jobs[id].seen) begin
        jobs[id].expected = 1'b0;
        if (jobs[id].posted) lost_at_reset++;
      end
    end
  endfunction

  task automatic wait_done(longint timeout);
    longint start = cycles;
    forever begin
      automatic int missing = 0;
      foreach (jobs[id]) begin
        if (jobs[id].expected && jobs[id].posted && !jobs[id].seen && (jobs[id].flags & (FLAG_OPTIONAL | FLAG_NEVER)) == 0) begin
          missing++;
        end
      end
      if (missing == 0) return;
      if (cycles - start > timeout) begin
        foreach (jobs[id]) begin
          if (jobs[id].expected && jobs[id].posted && !jobs[id].seen && (jobs[id].flags & (FLAG_OPTIONAL | FLAG_NEVER)) == 0) begin
            fail($sformatf("job %0d: no completion after %0d cycles", id, timeout));
          end
        end
        foreach (jobs[id]) if (!jobs[id].seen) jobs[id].expected = 1'b0;
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic do_post(int unsigned ring, bit deadline_relative, bit kick, logic [31:0] desc[16]);
    automatic int    id = int'(desc[2][15:0]);
    automatic longint start = cycles;
    logic [31:0] value;

    while ((ring_prod[ring] + 1) % ring_size[ring] == ring_cons[ring]) begin
      reg_read(ring_reg(ring, RING_CONS), value);
      ring_cons[ring] = int'(value);
      if ((ring_prod[ring] + 1) % ring_size[ring] != ring_cons[ring]) break;
      if (cycles - start > 400000) begin
        fail($sformatf("ring %0d stays full, job %0d not posted", ring, id));
        return;
      end
      repeat (50) @(posedge clk);
    end

    if (deadline_relative) desc[3] = desc[3] + cycle_count;
    for (int i = 0; i < 16; i++)
      u_mem.write_word(ring_addr[ring] + 32'(64 * ring_prod[ring] + 4 * i), desc[i]);
    if (!jobs.exists(id)) jobs[id] = blank_job();
    if (!jobs[id].expected) fail($sformatf("job %0d posted without an expectation", id));
    if (jobs[id].posted) fail($sformatf("job id %0d posted twice by the scenario", id));
    jobs[id].posted     = 1'b1;
    jobs[id].desc       = desc;
    jobs[id].ring       = ring;
    jobs[id].index      = ring_prod[ring];
    jobs[id].place      = ring_posts[ring]++;
    jobs[id].deadline   = desc[3];
    jobs[id].post_cycle = cycle_count;
    desc_job[ring_addr[ring]+32'(64*ring_prod[ring])] = id;
    record_job[{desc[5][31:4], 4'd0}] = id;
    if (is_encode_type(desc[0][3:0])) begin
      for (int beat = 0; beat < (int'(desc[1][29:16]) + 127) / 128 + 2; beat++)
        coded_job[desc[6][31:4]+28'(beat)] = id;
    end
    u_mem.forget_line(desc[5]);
    u_mem.forget_line(desc[5] + 16);
    ring_prod[ring] = (ring_prod[ring] + 1) % ring_size[ring];
    if (kick) reg_write(ring_reg(ring, RING_PROD), 32'(ring_prod[ring]));
  endtask

  task automatic do_reset(int unsigned event_kind, longint nth, int unsigned hold, bit first_write = 1'b0,
                          logic [11:0] write_addr = '0, logic [31:0] write_data = '0,
                          bit stop_clock = 1'b0);
    longint base;
    longint start = cycles;
    logic [31:0] value;
    logic [1:0] resp;
    bit ok;

    case (event_kind)
      EV_AW:   base = u_mem.count_aw;
      EV_W:    base = u_mem.count_w;
      EV_AR:   base = u_mem.count_ar;
      EV_R:    base = u_mem.count_r;
      EV_B:    base = u_mem.count_b;
      EV_S:    base = u_src.count_beats;
      EV_R_INNER: base = u_mem.count_r_inner;
      EV_W_INNER: base = u_mem.count_w_inner;
      EV_S_INNER: base = u_src.count_inner;
      default: base = 0;
    endcase
    if (event_kind != EV_NOW) begin
      forever begin
        automatic longint count;
        case (event_kind)
          EV_AW:   count = u_mem.count_aw;
          EV_W:    count = u_mem.count_w;
          EV_AR:   count = u_mem.count_ar;
          EV_R:    count = u_mem.count_r;
          EV_B:    count = u_mem.count_b;
          EV_R_INNER: count = u_mem.count_r_inner;
          EV_W_INNER: count = u_mem.count_w_inner;
          EV_S_INNER: count = u_src.count_inner;
          default: count = u_src.count_beats;
        endcase
        if (count - base >= nth) break;
        if (cycles - start > 200000) begin
          fail($sformatf("reset trigger %0d never reached beat %0d", event_kind, nth));
          break;
        end
        @(posedge clk);
      end
    end

    // assert reset with the models, which see the same rst_ni
    $display("[%0t] reset asserted on event %0d beat %0d", $time, event_kind, nth);
    resets++;
    if (stop_clock) begin
      // reset with the clock stopped low, the outputs must fall without an edge
      automatic logic [11:0] outputs_prior;
      #1 clk_run = 1'b0;
      #3 outputs_prior = port_active();
      rst_ni = 1'b0;
      cpl_on = 1'b0;
      #2;
      $display("[%0t] clock stopped, outputs %03h before and %03h after rst_ni fell", $time, outputs_prior,
               port_active());
      if (port_active() != '0) begin
        fail($sformatf("port handshake signal high with rst_ni low and the clock stopped (%03h)",
                       port_active()));
      end
      #1 clk_run = 1'b1;
    end else begin
      rst_ni <= 1'b0;
      cpl_on = 1'b0;
    end
    @(posedge clk);
    drop_outstanding();
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_prod[r]  = 0;
      ring_cons[r]  = 0;
      ring_posts[r] = 0;
    end
    cpl_cons = 0;
    repeat (hold) @(posedge clk);
    while (bus_lock) @(posedge clk);

    // first access offered in the first cycle after reset
    lock_bus();
    @(posedge clk);
    rst_ni <= 1'b1;
    if (first_write) begin
      lite_write(write_addr, write_data, 4'hF, resp, ok);
      unlock_bus();
      if (!ok || resp != RESP_OKAY) begin
        fail($sformatf("first write after reset to %03h: ok %0d resp %0d", write_addr, ok, resp));
      end
    end else begin
      lite_read(REG_ID, value, resp, ok);
      unlock_bus();
      if (!ok || resp != RESP_OKAY || value != GW_ID_VALUE) begin
        fail($sformatf("first read after reset: ok %0d resp %0d data %08h", ok, resp, value));
      end
    end
  endtask

  task automatic do_poll(logic [11:0] addr, int unsigned op, logic [31:0] value, logic [31:0] mask,
                         longint timeout);
    longint start = cycles;
    logic [31:0] data;
    forever begin
      automatic bit match;
      reg_read(addr, data);
      match = (op == 0) ? ((data & mask) == value) : ((data & mask) != value);
      if (match) return;
      if (cycles - start > timeout) begin
        fail($sformatf(
             "poll of %03h timed out: %08h, mask %08h, %s %08h",
             addr,
             data,
             mask,
             (op == 0) ? "wanted" : "wanted not",
             value
             ));
        return;
      end
      repeat (8) @(posedge clk);
    end
  endtask

  function automatic logic [31:0] last_completion(int low, int high);
    automatic logic [31:0] last = '0;
    automatic bit          any = 1'b0;
    for (int id = low; id <= high; id++) begin
      if (jobs.exists(id) && jobs[id].seen) begin
        if (!any || cycle_after(jobs[id].cpl_cycle, last)) last = jobs[id].cpl_cycle;
        any = 1'b1;
      end
    end
    return last;
  endfunction

  // busy share of each core from its first start to its last finish, and over the whole span
  // --------------------------------------------------------------------------
  // Result writer order
  // --------------------------------------------------------------------------

  // cycles relative to the enable of the check
  typedef struct {
    int          id;
    int unsigned source;
    int unsigned core;
    int unsigned group;
    longint      anchor;
    longint      low;
    longint      high;
    longint      earliest;
    longint      latest;
    longint      written;
    longint      finished;
    int unsigned ring;
    int unsigned place;
    longint      fetched;
    longint      held;
    longint      room;
  } ready_t;

  logic [31:0] writer_base = '0;
  string       source_names[3] = '{"core", "encoder", "reject"};

  // 1 when first goes ahead, 0 when second does, -1 when the ports cannot tell
  function automatic int rank_before(ready_t first, ready_t second);
    if (first.source != second.source) return (first.source < second.source) ? 1 : 0;
    if (first.source == SOURCE_CORE && first.core != second.core)
      return (first.core < second.core) ? 1 : 0;
    return -1;
  endfunction

  function automatic int goes_before(ready_t first, ready_t second);
    if (first.group != 0 && first.group == second.group) begin
      if (first.anchor != second.anchor) return (first.anchor < second.anchor) ? 1 : 0;
      return rank_before(first, second);
    end
    if (first.latest < second.earliest) return 1;
    if (second.latest < first.earliest) return 0;
    if (first.earliest == first.latest && second.earliest == second.latest &&
        first.earliest == second.earliest)
      return rank_before(first, second);
    return -1;
  endfunction

  function automatic void report_writer_order();
    ready_t records        [int];
    ready_t queued         [$];
    int     order          [$];
    longint compared = 0;
    longint skipped = 0;
    int     violations = 0;
    int     longest_sure   [3];
    int     longest_most   [3];
    int     longest_id     [3];
    int     entries_sure   [3];
    int     entries_most   [3];
    int     counts         [3];
    longint longest_room = -1;
    int     longest_room_id = 0;

    for (int k = 0; k < 3; k++) begin
      longest_sure[k] = -1;
      longest_most[k] = -1;
      longest_id[k]   = 0;
      entries_sure[k] = -1;
      entries_most[k] = -1;
      counts[k]       = 0;
    end
    if (!writer_on) begin
      fail("writer order report without cfg writerorder");
      return;
    end

    // ready window of every record from what the ports showed
    foreach (jobs[id]) begin
      automatic ready_t      entry;
      automatic logic [31:0] anchor;
      automatic bit          known = 1'b1;
      if (!jobs[id].posted || !jobs[id].expected) continue;
      if (!jobs[id].seen || !jobs[id].record_started) begin
        fail($sformatf("job %0d: no record or completion for the order check", id));
        continue;
      end
      if (!jobs[id].ready_given) begin
        fail($sformatf("job %0d: no ready window in the scenario", id));
        continue;
      end
      case (jobs[id].ready_source)
        SOURCE_CORE: begin
          known  = jobs[id].recorded && jobs[id].actual != '0;
          anchor = jobs[id].actual;
        end
        SOURCE_ENCODER: begin
          known  = jobs[id].coded_seen;
          anchor = jobs[id].coded_done;
        end
        default: begin
          known  = jobs[id].fetch_seen;
          anchor = jobs[id].fetched;
        end
      endcase
      if (!known) begin
        fail($sformatf("job %0d: the ports did not show the anchor of its %s record", id,
                       source_names[jobs[id].ready_source]));
        continue;
      end
      if (!jobs[id].fetch_seen) begin
        fail($sformatf("job %0d: the ports did not show its descriptor fetch", id));
        continue;
      end
      entry.id       = id;
      entry.source   = jobs[id].ready_source;
      entry.core     = jobs[id].core;
      entry.group    = jobs[id].ready_group;
      entry.anchor   = since(anchor, writer_base);
      entry.low      = longint'(jobs[id].ready_low);
      entry.high     = longint'(jobs[id].ready_high);
      entry.earliest = entry.anchor + entry.low;
      entry.latest   = entry.anchor + entry.high;
      entry.written  = since(jobs[id].record_aw, writer_base);
      entry.finished = since(jobs[id].entry_aw, writer_base);
      entry.ring     = jobs[id].ring;
      entry.place    = jobs[id].place;
      entry.fetched  = since(jobs[id].fetched, writer_base);
      entry.held     = NEVER;
      entry.room     = entry.fetched;
      records[jobs[id].record_seq] = entry;
    end
    foreach (records[seq]) order.push_back(seq);

    // a queued record enters its queue only when the record depth places ahead has left
    foreach (order[i]) begin
      automatic int unsigned depth = (records[order[i]].source == SOURCE_ENCODER) ? ENCODER_DEPTH :
          REJECT_DEPTH;
      if (records[order[i]].source == SOURCE_CORE) continue;
      queued.delete();
      for (int j = 0; j < i; j++) begin
        if (records[order[j]].source == records[order[i]].source) queued.push_back(records[order[j]]);
      end
      if (queued.size() >= depth)
        records[order[i]].held = queued[queued.size()-depth].written + records[order[i]].high;
    end

    // Latest ready cycles in ring order. A ring has room once every job two
    // or more places ahead has left the pool, by its latest ready cycle.
    // Entries of higher-priority rings in between are not visible and not
    // counted.
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      automatic int     on_ring[int];
      automatic longint entry_ahead = NEVER;
      automatic longint latest_ahead = NEVER;
      automatic longint left_by = NEVER;
      automatic int     next_place = 0;
      automatic bit     gap = 1'b0;

      foreach (records[seq]) begin
        if (records[seq].ring != ring) continue;
        if (on_ring.exists(records[seq].place))
          fail($sformatf("job %0d: ring %0d place %0d taken twice in the order check", records[seq].id, ring,
                         records[seq].place));
        on_ring[records[seq].place] = seq;
      end

      foreach (on_ring[place]) begin
        automatic int     seq = on_ring[place];
        automatic longint room = records[seq].fetched;
        if (place != next_place) gap = 1'b1;
        next_place = place + 1;
        if (entry_ahead > room) room = entry_ahead;
        if (left_by > room) room = left_by;
        records[seq].room = room;
        if (records[seq].source == SOURCE_REJECT) begin
          if (gap)
            fail($sformatf("job %0d: a job ahead on ring %0d is not in the order check", records[seq].id, ring));
          records[seq].latest = room + records[seq].high;
        end
        if (records[seq].held > records[seq].latest) records[seq].latest = records[seq].held;
        if (records[seq].latest > records[seq].written - PORT_DELAY)
          records[seq].latest = records[seq].written - PORT_DELAY;
        if (latest_ahead > left_by) left_by = latest_ahead;
        latest_ahead = records[seq].latest;
        entry_ahead  = room + ENTRY_DELAY;
      end
    end

    // every pair against the rule
    foreach (order[i]) begin
      for (int j = i + 1; j < order.size(); j++) begin
        automatic int verdict = goes_before(records[order[j]], records[order[i]]);
        if (verdict < 0) begin
          skipped++;
          continue;
        end
        compared++;
        if (verdict == 1) begin
          violations++;
          if (violations <= 20) begin
            fail($sformatf(
                 "job %0d (%s %0d, ready %0d to %0d) written at %0d before job %0d (%s %0d, ready %0d to %0d)",
                 records[order[i]].id, source_names[records[order[i]].source], records[order[i]].core,
                 records[order[i]].earliest, records[order[i]].latest, records[order[i]].written,
                 records[order[j]].id, source_names[records[order[j]].source], records[order[j]].core,
                 records[order[j]].earliest, records[order[j]].latest));
          end
        end
      end
    end
    if (violations > 20) fail($sformatf("%0d order violations in all", violations));

    // Records taken ahead after the ready cycle, the one in the writer
    // included. A record whose first AW came after the ready cycle was
    // either taken later or held by the writer then, so the sure count uses
    // the latest ready cycle. The upper count adds one for a held record
    // whose AW came before the earliest.
    foreach (order[i]) begin
      automatic ready_t entry = records[order[i]];
      automatic int     sure = 0;
      automatic int     most = 1;
      automatic int     entry_sure = 0;
      automatic int     entry_most = 0;
      for (int j = 0; j < i; j++) begin
        if (records[order[j]].written > entry.latest) sure++;
        if (records[order[j]].written >= entry.earliest) most++;
        if (records[order[j]].finished - SLICE_LAG > entry.latest) entry_sure++;
        if (records[order[j]].finished >= entry.earliest) entry_most++;
      end
      if (most > i) most = i;
      counts[entry.source]++;
      if (sure > longest_sure[entry.source]) begin
        longest_sure[entry.source] = sure;
        longest_id[entry.source]   = entry.id;
      end
      if (most > longest_most[entry.source]) longest_most[entry.source] = most;
      if (entry_sure > entries_sure[entry.source]) entries_sure[entry.source] = entry_sure;
      if (entry_most > entries_most[entry.source]) entries_most[entry.source] = entry_most;
      if (sure > int'(writer_bound)) begin
        fail($sformatf("job %0d (%s): %0d records taken ahead after it was ready, bound %0d", entry.id,
                       source_names[entry.source], sure, writer_bound));
      end
      if (entry_sure > int'(entry_bound)) begin
        fail($sformatf("job %0d (%s): %0d other completion entries before its own after it was ready, bound %0d",
                       entry.id, source_names[entry.source], entry_sure, entry_bound));
      end
      if (entry.source == SOURCE_REJECT && entry.room - entry.fetched > longest_room) begin
        longest_room    = entry.room - entry.fetched;
        longest_room_id = entry.id;
      end
      $display("WRITER %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", entry.id, entry.source,
               entry.core, entry.group, entry.anchor, entry.low, entry.high, entry.written, entry.finished,
               entry.ring, entry.place, entry.fetched);
    end

    $display("RESULT writer: %0d records, %0d pairs compared, %0d undecided, %0d violations",
             order.size(), compared, skipped, violations);
    for (int k = 0; k < 3; k++) begin
      if (counts[k] == 0) $display("RESULT writer: no %s records", source_names[k]);
      else
        $display(
            "RESULT writer: %0d %s records, longest wait %0d (at most %0d) at job %0d, bound %0d, entries %0d (at most %0d), bound %0d",
            counts[k], source_names[k], longest_sure[k], longest_most[k], longest_id[k], writer_bound,
            entries_sure[k], entries_most[k], entry_bound);
    end
    if (longest_room >= 0)
      $display("RESULT writer: reject room cycle up to %0d cycles after the last descriptor beat at job %0d",
               longest_room, longest_room_id);
    if (compared == 0) fail("writer order check compared no pair");
  endfunction

  task automatic report_utilization(int low, int high);
    logic   [31:0] busy     [3];
    logic   [31:0] first    [3];
    logic   [31:0] last     [3];
    longint        decode   [3];
    int unsigned   count    [3];
    logic   [31:0] span_first = '0;
    logic   [31:0] span_last = '0;
    longint        busy_sum = 0;
    longint        record_sum = 0;
    int unsigned   total = 0;
    bit            segmented = 1'b0;
    automatic logic [31:0] to_end = last_completion(low, high) - mark_cycle;

    reg_read(REG_CNT_BUSY0, busy[0]);
    reg_read(REG_CNT_BUSY1, busy[1]);
    reg_read(REG_CNT_BUSY2, busy[2]);
    if (gw_cfg_pkg::NUM_CORES < 3 && busy[2] != '0)
      fail($sformatf("CNT_BUSY2 reads %0d in a two-core build", busy[2]));

    for (int core = 0; core < 3; core++) begin
      first[core]  = '0;
      last[core]   = '0;
      decode[core] = 0;
      count[core]  = 0;
    end
    for (int id = low; id <= high; id++) begin
      if (ran_job(id)) begin
        automatic int unsigned core = jobs[id].core;
        automatic logic [31:0] start = start_cycle(id);
        if (count[core] == 0 || cycle_after(first[core], start)) first[core] = start;
        if (count[core] == 0 || cycle_after(jobs[id].actual, last[core])) last[core] = jobs[id].actual;
        if (total == 0 || cycle_after(span_first, start)) span_first = start;
        if (total == 0 || cycle_after(jobs[id].actual, span_last)) span_last = jobs[id].actual;
        decode[core] += longint'(jobs[id].actual - start);
        record_sum += longint'(jobs[id].actual - start);
        count[core]++;
        total++;
        if ((jobs[id].flags & FLAG_SEGMENT) != 0) segmented = 1'b1;
      end
    end

    for (int core = 0; core < gw_cfg_pkg::NUM_CORES; core++) busy_sum += longint'(busy[core]);
    $display(
        "RESULT utilization: %0d cycles from the mark to the last completion, %0.1f %% over %0d cores, decode cycles %0d",
        to_end, 100.0 * real'(busy_sum) / (real'(gw_cfg_pkg::NUM_CORES) * real'(to_end == 0 ? 1 : to_end)),
        gw_cfg_pkg::NUM_CORES, record_sum);

    for (int core = 0; core < gw_cfg_pkg::NUM_CORES; core++) begin
      automatic logic [31:0] span = last[core] - first[core];
      automatic real share = 100.0 * real'(busy[core]) / real'(span == '0 ? 1 : span);
      $display(
          "RESULT utilization: core %0d, %0d jobs from %08h to %08h, %0d cycles, CNT_BUSY%0d %0d, decode cycles %0d, %0.1f %% busy (model %0.1f %%, minimum %0.1f %%)",
          core, count[core], first[core], last[core], span, core, busy[core], decode[core], share,
          real'(util_expected) / 10.0, real'(util_minimum) / 10.0);
      // the counter may take in the start cycle or the finish cycle of a job
      if (!segmented && (longint'(busy[core]) > decode[core] + count[core] ||
                         longint'(busy[core]) < decode[core] - count[core])) begin
        fail($sformatf("CNT_BUSY%0d reads %0d, the records of its %0d jobs give %0d", core, busy[core],
                       count[core], decode[core]));
      end
      if (util_minimum != 0 && (count[core] == 0 || 10.0 * share < real'(util_minimum))) begin
        fail($sformatf("core %0d busy %0.1f %% from its first start to its last finish, minimum %0.1f %%", core,
                       share, real'(util_minimum) / 10.0));
      end
    end
    begin
      automatic logic [31:0] span = span_last - span_first;
      $display("RESULT utilization: whole span %0d cycles, %0.1f %% busy over %0d cores (model %0.1f %%)", span,
               100.0 * real'(busy_sum) / (real'(gw_cfg_pkg::NUM_CORES) * real'(span == '0 ? 1 : span)),
               gw_cfg_pkg::NUM_CORES, real'(util_whole) / 10.0);
    end
  endtask

  task automatic run_scenario();
    string keyword;
    string rest;
    logic [31:0] desc[16];

    forever begin
      if ($fscanf(fd, "%s", keyword) != 1) break;

      case (keyword)
        "#": void'($fgets(rest, fd));

        "cfg": begin
          automatic string name;
          automatic logic [31:0] value;
          void'($fscanf(fd, "%s", name));
          value = next_value();
          case (name)
            "watchdog":   watchdog = longint'(value);
            "timer":      u_timer.start(value, int'(next_value()));
            "irq":        irq_mode = value[0];
            "irqwait":    irq_wait = value;
            "poll":       poll_period = value;
            "litebp":     lite_bp = value;
            "interleave": u_mem.interleave = value[0];
            "errallow":   err_allow = value;
            "streamrule": stream_rule = value[0];
            "writerorder": begin
              writer_on       = value != 0;
              writer_bound    = value;
              writer_base     = cycle_count;
              records_started = 0;
              entries_checked = 0;
            end
            "writerentries": entry_bound = value;
            // $urandom draws from one generator per thread in Verilator, so
            // a new seed also restarts the memory model, the stream source
            // and the register driver. Two passes reseeded in the same cycle
            // of the timer see the same stimulus while the block answers alike.
            "seed":       reseed = $urandom(value);
            default:      fail($sformatf("unknown cfg %s", name));
          endcase
        end

        "mem": begin
          automatic logic [31:0] addr = next_value();
          automatic int unsigned count = next_value();
          for (int i = 0; i < count; i++) u_mem.write_word(addr + 32'(4 * i), next_value());
        end

        "zero": begin
          automatic logic [31:0] addr = next_value();
          automatic int unsigned count = next_value();
          for (int i = 0; i < count; i += 4) u_mem.write_word(addr + 32'(i), '0);
        end

        "wr": begin
          automatic logic [11:0] addr = 12'(next_value());
          automatic logic [31:0] data = next_value();
          automatic logic [3:0] strb = 4'(next_value());
          automatic logic [1:0] want = 2'(next_value());
          logic [1:0] resp;
          bit ok;
          lock_bus();
          lite_write(addr, data, strb, resp, ok);
          unlock_bus();
          if (ok && resp != want)
            fail($sformatf("write %03h: resp %0d, expected %0d", addr, resp, want));
        end

        "rd": begin
          automatic logic [11:0] addr = 12'(next_value());
          automatic logic [31:0] want = next_value();
          automatic logic [31:0] mask = next_value();
          automatic logic [1:0] want_resp = 2'(next_value());
          logic [31:0] data;
          logic [1:0] resp;
          bit ok;
          lock_bus();
          lite_read(addr, data, resp, ok);
          unlock_bus();
          if (addr == REG_ERR_STATUS) err_seen |= data;
          if (ok && resp != want_resp)
            fail($sformatf("read %03h: resp %0d, expected %0d", addr, resp, want_resp));
          if (ok && (data & mask) != want) begin
            fail($sformatf(
                 "read %03h: %08h under mask %08h, expected %08h", addr, data & mask, mask, want));
          end
        end

        // register value of an earlier pass, kept or compared
        "rdsave", "rdsame": begin
          automatic int index = int'(next_value());
          automatic logic [11:0] addr = 12'(next_value());
          logic [31:0] data;
          reg_read(addr, data);
          if (keyword == "rdsave") begin
            saved_reads[index] = data;
          end else if (!saved_reads.exists(index)) begin
            fail($sformatf("read %03h compared with value %0d, which was never saved", addr, index));
          end else if (data != saved_reads[index]) begin
            fail($sformatf("read %03h: %08h, saved value %0d was %08h", addr, data, index, saved_reads[index]));
          end
        end

        "poll": begin
          automatic logic [11:0] addr = 12'(next_value());
          automatic int unsigned op = next_value();
          automatic logic [31:0] value = next_value();
          automatic logic [31:0] mask = next_value();
          automatic longint timeout = longint'(next_value());
          do_poll(addr, op, value, mask, timeout);
        end

        "irq": begin
          automatic logic want = next_value() != 0;
          if (irq !== want) fail($sformatf("irq_o is %0d, expected %0d", irq, want));
        end

        "ring": begin
          automatic int unsigned ring = next_value();
          ring_addr[ring] = next_value();
          ring_size[ring] = next_value();
          ring_prod[ring] = 0;
          ring_cons[ring] = 0;
          ring_posts[ring] = 0;
          reg_write(ring_reg(ring, RING_ADDR), ring_addr[ring]);
          reg_write(ring_reg(ring, RING_SIZE), 32'(ring_size[ring]));
        end

        "cpl": begin
          cpl_addr = next_value();
          cpl_size = next_value();
          cpl_cons = 0;
          reg_write(REG_CPL_ADDR, cpl_addr);
          reg_write(REG_CPL_SIZE, 32'(cpl_size));
          reg_write(REG_CPL_CONS, '0);
          cpl_on = 1'b1;
        end

        "exp": begin
          automatic int   id = int'(next_value());
          automatic job_t job = blank_job();
          job.expected = 1'b1;
          job.status   = next_value();
          job.flags    = next_value();
          job.rnti_idx = next_value();
          job.metric   = next_value();
          job.gap      = next_value();
          job.cycles   = next_value();
          job.metric2  = next_value();
          job.gap2     = next_value();
          job.cycles2  = next_value();
          job.bound    = next_value();
          job.nbits    = next_value();
          for (int i = 0; i < int'((job.nbits + 127) / 128) * 4; i++)
          job.words.push_back(next_value());
          if (jobs.exists(id)) fail($sformatf("job id %0d used twice by the scenario", id));
          jobs[id] = job;
        end

        "adapt": begin
          automatic int id = int'(next_value());
          automatic int unsigned list_used = next_value();
          automatic int unsigned list_used2 = next_value();
          automatic int unsigned attempt = next_value();
          automatic int unsigned attempt2 = next_value();
          automatic int unsigned count = next_value();
          if (!jobs.exists(id) || !jobs[id].expected || jobs[id].posted) begin
            fail($sformatf("attempts of job %0d given outside its expectation", id));
          end else begin
            jobs[id].adaptive      = 1'b1;
            jobs[id].list_used     = list_used;
            jobs[id].list_used2    = list_used2;
            jobs[id].attempt       = attempt;
            jobs[id].attempt2      = attempt2;
            jobs[id].attempt_count = count;
          end
        end

        "known": begin
          automatic int id = int'(next_value());
          automatic int unsigned mismatches = next_value();
          automatic int unsigned mismatches2 = next_value();
          if (!jobs.exists(id) || !jobs[id].expected || jobs[id].posted) begin
            fail($sformatf("mismatch counts of job %0d given outside its expectation", id));
          end else begin
            jobs[id].known_given = 1'b1;
            jobs[id].mismatches  = mismatches;
            jobs[id].mismatches2 = mismatches2;
          end
        end

        "alt": begin
          automatic int id = int'(next_value());
          automatic alt_c alt = new();
          alt.status   = next_value();
          alt.rnti_idx = next_value();
          alt.metric   = next_value();
          alt.gap      = next_value();
          alt.cycles   = next_value();
          alt.metric2  = next_value();
          alt.gap2     = next_value();
          alt.cycles2  = next_value();
          alt.nbits    = next_value();
          for (int i = 0; i < int'((alt.nbits + 127) / 128) * 4; i++) alt.words.push_back(next_value());
          if (!jobs.exists(id) || !jobs[id].expected || jobs[id].posted) begin
            fail($sformatf("alternative for job %0d outside its expectation", id));
          end else begin
            if (!alts.exists(id)) begin
              automatic alt_c main_result = new();
              main_result.status   = jobs[id].status;
              main_result.rnti_idx = jobs[id].rnti_idx;
              main_result.metric   = jobs[id].metric;
              main_result.gap      = jobs[id].gap;
              main_result.cycles   = jobs[id].cycles;
              main_result.metric2  = jobs[id].metric2;
              main_result.gap2     = jobs[id].gap2;
              main_result.cycles2  = jobs[id].cycles2;
              main_result.nbits    = jobs[id].nbits;
              main_result.words    = jobs[id].words;
              alts[id].push_back(main_result);
            end
            alts[id].push_back(alt);
          end
        end

        "altsummary": begin
          foreach (alt_taken[k]) $display("RESULT alternative %0d taken by %0d jobs", k, alt_taken[k]);
        end

        "postrel": begin
          // deadline at the reference job's post-to-finish time plus delta
          automatic int unsigned ring = next_value();
          automatic int ref_id = int'(next_value());
          automatic logic [31:0] delta = next_value();
          for (int i = 0; i < 16; i++) desc[i] = next_value();
          if (!jobs.exists(ref_id) || !jobs[ref_id].seen || jobs[ref_id].actual == '0) begin
            fail($sformatf("reference job %0d has not run", ref_id));
          end
          desc[3] = jobs[ref_id].actual - jobs[ref_id].post_cycle + delta;
          $display("job %0d: deadline %0d cycles after its post (reference job %0d, delta %0d)",
                   int'(desc[2][15:0]), desc[3], ref_id, int'(signed'(delta)));
          do_post(ring, 1'b1, 1'b1, desc);
        end

        "slack": begin
          automatic int id = int'(next_value());
          automatic logic [31:0] low = next_value();
          automatic logic [31:0] high = next_value();
          if (jobs.exists(id) && jobs[id].seen && jobs[id].status == ST_DEADLINE) begin
            // a DEADLINE that the job was allowed to give, otherwise already failed
            $display("job %0d: rejected with DEADLINE", id);
          end else if (!jobs.exists(id) || !jobs[id].seen || jobs[id].actual == '0) begin
            fail($sformatf("job %0d has no finish to measure", id));
          end else begin
            automatic logic [31:0] slack = jobs[id].deadline - jobs[id].predicted;
            $display("job %0d: finish %0d cycles before its deadline, post to finish %0d", id, slack,
                     jobs[id].actual - jobs[id].post_cycle);
            if (slack < low || slack > high)
              fail($sformatf("job %0d: slack %0d, expected %0d to %0d", id, slack, low, high));
          end
        end

        "post", "kick": begin
          automatic int unsigned ring = next_value();
          if (keyword == "kick") begin
            reg_write(ring_reg(ring, RING_PROD), 32'(ring_prod[ring]));
          end else begin
            automatic bit relative = next_value() != 0;
            automatic bit kick = next_value() != 0;
            for (int i = 0; i < 16; i++) desc[i] = next_value();
            do_post(ring, relative, kick, desc);
          end
        end

        "stream": begin
          automatic int                 segment = int'(next_value());
          automatic logic         [3:0] tag = 4'(next_value());
          automatic int unsigned        gap = next_value();
          automatic int unsigned        llrs = next_value();
          automatic byte unsigned       data                         [$];
          for (int i = 0; i < int'((llrs + 3) / 4); i++) begin
            automatic logic [31:0] word = next_value();
            for (int b = 0; b < 4; b++) if (4 * i + b < int'(llrs)) data.push_back(word[8*b+:8]);
          end
          u_src.push(segment, tag, gap, data);
          stream_ids.push_back(segment);
        end

        "swait": begin
          automatic longint timeout = longint'(next_value());
          automatic longint start = cycles;
          while (!u_src.idle() && cycles - start <= timeout) @(posedge clk);
          if (!u_src.idle()) fail($sformatf("stream still busy after %0d cycles", timeout));
        end

        "hold": begin
          automatic int          segment = int'(next_value());
          automatic int unsigned low = next_value();
          automatic int unsigned high = next_value();
          $display("segment %0d held %0d cycles at its first beat", segment,
                   u_src.hold_cycles[segment]);
          if (u_src.hold_cycles[segment] < low || u_src.hold_cycles[segment] > high) begin
            fail($sformatf(
                 "segment %0d held %0d cycles, expected %0d to %0d",
                 segment,
                 u_src.hold_cycles[segment],
                 low,
                 high
                 ));
          end
        end

        "wait": begin
          automatic int unsigned count = next_value();
          repeat (count) @(posedge clk);
        end

        "done": wait_done(longint'(next_value()));

        "cpause": cpl_paused = next_value() != 0;

        "inject": begin
          automatic bit                 write = next_value() != 0;
          automatic logic        [31:0] id = next_value();
          automatic int unsigned        nth = next_value();
          automatic logic        [31:0] low = next_value();
          automatic logic        [31:0] high = next_value();
          automatic logic        [ 1:0] resp = 2'(next_value());
          u_mem.add_inject(write, (id == '1) ? -1 : int'(id), nth, low, high, resp);
        end

        "range": begin
          automatic bit          write = next_value() != 0;
          automatic logic [31:0] low = next_value();
          automatic logic [31:0] high = next_value();
          automatic logic [ 1:0] resp = 2'(next_value());
          u_mem.add_range(write, low, high, resp);
        end

        "lat": begin
          automatic logic [31:0] id = next_value();
          automatic int unsigned low = next_value();
          automatic int unsigned high = next_value();
          u_mem.set_latency((id == '1) ? -1 : int'(id), low, high);
        end

        "wrhold": begin
          automatic longint delay = longint'(next_value());
          automatic longint length = longint'(next_value());
          automatic int unsigned count = next_value();
          automatic longint gap = longint'(next_value());
          automatic bit hold_b = next_value() != 0;
          u_mem.add_write_holds(delay, length, count, gap, hold_b);
        end

        "rdywin": begin
          automatic int id = int'(next_value());
          if (!jobs.exists(id)) jobs[id] = blank_job();
          jobs[id].ready_given  = 1'b1;
          jobs[id].ready_source = next_value();
          jobs[id].ready_low    = next_value();
          jobs[id].ready_high   = next_value();
          jobs[id].ready_group  = next_value();
        end

        "writerorder": report_writer_order();

        "bp": begin
          automatic int unsigned aw = next_value();
          automatic int unsigned w = next_value();
          automatic int unsigned ar = next_value();
          automatic int unsigned r = next_value();
          automatic int unsigned b = next_value();
          u_mem.set_backpressure(aw, w, ar, r, b);
        end

        "reset": begin
          automatic int unsigned event_kind = next_value();
          automatic longint nth = longint'(next_value());
          automatic int unsigned hold = next_value();
          do_reset(event_kind, nth, hold);
        end

        "areset": begin
          automatic int unsigned hold = next_value();
          do_reset(EV_NOW, 0, hold, 1'b0, '0, '0, 1'b1);
        end

        "resetw": begin
          automatic int unsigned event_kind = next_value();
          automatic longint nth = longint'(next_value());
          automatic int unsigned hold = next_value();
          automatic logic [11:0] addr = 12'(next_value());
          automatic logic [31:0] data = next_value();
          do_reset(event_kind, nth, hold, 1'b1, addr, data);
        end

        "jump": u_timer.jump(next_value());

        "mark": begin
          mark_cycle = cycle_count;
          reg_write(REG_CNT_BUSY0, '0);
          reg_write(REG_CNT_BUSY1, '0);
          if (gw_cfg_pkg::NUM_CORES > 2) reg_write(REG_CNT_BUSY2, '0);
        end

        "latency": begin
          automatic int segment = int'(next_value());
          automatic int low = int'(next_value());
          automatic int high = int'(next_value());
          automatic int unsigned target = next_value();
          automatic
          logic [31:0]
          span = last_completion(
              low, high
          ) - 32'(u_src.last_beat_at[segment]);
          $display(
              "RESULT latency: jobs %0d to %0d reported %0d cycles after the last LLR (target %0d)",
              low, high, span, target);
          if (!u_src.finished[segment]) fail($sformatf("segment %0d never finished", segment));
          if (span > target)
            fail($sformatf("latency %0d cycles exceeds the target %0d", span, target));
        end

        "utilmin": begin
          util_minimum  = next_value();
          util_expected = next_value();
          util_whole    = next_value();
        end

        "util": begin
          automatic int low = int'(next_value());
          automatic int high = int'(next_value());
          report_utilization(low, high);
          util_minimum  = 0;
          util_expected = 0;
          util_whole    = 0;
        end

        "corejobs": begin
          automatic int low = int'(next_value());
          automatic int high = int'(next_value());
          automatic int unsigned core = next_value();
          automatic int unsigned least = next_value();
          automatic int unsigned most = next_value();
          automatic int unsigned count = 0;
          for (int id = low; id <= high; id++) if (ran_job(id) && jobs[id].core == core) count++;
          $display("RESULT placement: core %0d ran %0d of jobs %0d to %0d, expected %0d to %0d", core, count,
                   low, high, least, most);
          if (count < least || count > most)
            fail($sformatf("core %0d ran %0d jobs, expected %0d to %0d", core, count, least, most));
        end

        "slotjobs": begin
          automatic int low = int'(next_value());
          automatic int high = int'(next_value());
          automatic int unsigned window = next_value();
          automatic int unsigned three = next_value();
          automatic int unsigned two = next_value();
          automatic int unsigned want = (gw_cfg_pkg::NUM_CORES > 2) ? three : two;
          automatic int unsigned count = 0;
          for (int id = low; id <= high; id++) begin
            if (ran_job(id) && jobs[id].actual - mark_cycle <= window) count++;
          end
          $display(
              "RESULT slot: %0d of jobs %0d to %0d decoded within %0d cycles of the mark, model %0d with three cores and %0d with two",
              count, low, high, window, three, two);
          if (count < want)
            fail($sformatf("%0d jobs decoded within the slot, the model gives %0d", count, want));
        end

        "donemeet": done_wanted = int'(next_value());
        "order": begin
          automatic int first = int'(next_value());
          automatic int second = int'(next_value());
          if (!jobs.exists(
                  first
              ) || !jobs.exists(
                  second
              ) || !jobs[first].seen || !jobs[second].seen) begin
            fail($sformatf("order check of jobs %0d and %0d without both completions", first, second
                 ));
          end else if (cycle_after(jobs[first].cpl_cycle, jobs[second].cpl_cycle)) begin
            fail($sformatf("job %0d completed after job %0d", first, second));
          end
        end

        "core": begin
          automatic int first = int'(next_value());
          automatic int second = int'(next_value());
          automatic bit same = next_value() != 0;
          if (!ran_job(first) || !ran_job(second)) begin
            fail($sformatf("core check of jobs %0d and %0d without both records", first, second));
          end else if ((jobs[first].core == jobs[second].core) != same) begin
            fail($sformatf("jobs %0d and %0d ran on cores %0d and %0d, expected %s", first, second,
                           jobs[first].core, jobs[second].core, same ? "the same core" : "different cores"));
          end
        end

        "oncore": begin
          automatic int id = int'(next_value());
          automatic int unsigned core = next_value();
          if (!ran_job(id)) begin
            fail($sformatf("core check of job %0d without its record", id));
          end else if (jobs[id].core != core) begin
            fail($sformatf("job %0d ran on core %0d, expected core %0d", id, jobs[id].core, core));
          end
        end

        // record and completion cycle of a job that repeats an earlier one
        "same": begin
          automatic int first = int'(next_value());
          automatic int second = int'(next_value());
          if (!jobs.exists(first) || !jobs.exists(second) || !jobs[first].recorded ||
              !jobs[second].recorded) begin
            fail($sformatf("replay check of jobs %0d and %0d without both records", first, second));
          end else begin
            automatic int differ = 0;
            for (int i = 0; i < 8; i++) begin
              automatic logic [31:0] mask = (i == 0) ? 32'h0000_FFFF : 32'hFFFF_FFFF;
              if (((jobs[first].record[i] ^ jobs[second].record[i]) & mask) != '0) begin
                fail($sformatf("job %0d: record word %0d %08h, job %0d gave %08h", second, i,
                               jobs[second].record[i], first, jobs[first].record[i]));
                differ++;
              end
            end
            if (jobs[first].cpl_cycle != jobs[second].cpl_cycle) begin
              fail($sformatf("job %0d: completion written at %08h, job %0d at %08h", second,
                             jobs[second].cpl_cycle, first, jobs[first].cpl_cycle));
              differ++;
            end
            if (differ == 0) replayed++;
          end
        end

        // a repeated job whose finish cycles and completion moved by exactly offset
        "samerel": begin
          automatic int first = int'(next_value());
          automatic int second = int'(next_value());
          automatic logic [31:0] offset = next_value();
          if (!jobs.exists(first) || !jobs.exists(second) || !jobs[first].recorded ||
              !jobs[second].recorded || !jobs[first].seen || !jobs[second].seen) begin
            fail($sformatf("replay check of jobs %0d and %0d without both records", first, second));
          end else begin
            automatic int differ = 0;
            for (int i = 0; i < 8; i++) begin
              automatic logic [31:0] mask = (i == 0) ? 32'h0000_FFFF : 32'hFFFF_FFFF;
              automatic logic [31:0] shift = ((i == 1 || i == 2) && jobs[first].record[i] != '0) ? offset : '0;
              if (((jobs[first].record[i] + shift ^ jobs[second].record[i]) & mask) != '0) begin
                fail($sformatf("job %0d: record word %0d %08h, job %0d gave %08h before the offset %08h",
                               second, i, jobs[second].record[i], first, jobs[first].record[i], shift));
                differ++;
              end
            end
            if (jobs[second].cpl_cycle - jobs[first].cpl_cycle != offset) begin
              fail($sformatf("job %0d: completion written at %08h, job %0d at %08h", second,
                             jobs[second].cpl_cycle, first, jobs[first].cpl_cycle));
              differ++;
            end
            if (differ == 0) replayed++;
          end
        end

        "segtime": begin
          automatic int id = int'(next_value());
          automatic int first = int'(next_value());
          automatic int second = int'(next_value());
          if (!ran_job(id) || !ran_job(first) || !ran_job(second)) begin
            fail($sformatf("segment check of job %0d without the records of jobs %0d and %0d", id, first,
                           second));
          end else begin
            check_segment_times(id, first, second);
          end
        end

        "startgap": begin
          automatic int first = int'(next_value());
          automatic int second = int'(next_value());
          automatic int unsigned mark = next_value();
          automatic int low = int'(signed'(next_value()));
          automatic int high = int'(signed'(next_value()));
          if (!ran_job(first) || !ran_job(second)) begin
            fail($sformatf("start check of jobs %0d and %0d without both records", first, second));
          end else begin
            automatic logic [31:0] reference;
            automatic string what;
            automatic int gap;
            case (mark)
              0: begin
                reference = jobs[first].predicted;
                what = "predicted finish";
              end
              1: begin
                reference = jobs[first].actual;
                what = "actual finish";
              end
              default: begin
                reference = start_cycle(first);
                what = "start";
              end
            endcase
            gap = int'(signed'(start_cycle(second) - reference));
            $display("job %0d: starts %0d cycles after the %s of job %0d", second, gap, what, first);
            if (gap < low || gap > high)
              fail($sformatf("job %0d: start gap %0d, expected %0d to %0d", second, gap, low, high));
          end
        end

        "cycmax": begin
          automatic int          id = int'(next_value());
          automatic int unsigned limit = next_value();
          if (!jobs.exists(id) || !jobs[id].seen) begin
            fail($sformatf("job %0d has no record to measure", id));
          end else begin
            $display("RESULT decode time: job %0d took %0d cycles (target at most %0d)", id,
                     jobs[id].record_cycles, limit);
            if (jobs[id].record_cycles > limit)
              fail($sformatf("job %0d decode time over its target", id));
          end
        end

        "gate": begin
          if (next_value() != 0) u_src.close_gate(0);
          else u_src.release_gate(0);
        end

        "beat": begin
          automatic int segment = int'(next_value());
          $display(
              "segment %0d first beat presented at %08h, taken at %08h, held %0d cycles, TREADY %0d when first offered",
              segment, 32'(u_src.first_cycle[segment]), 32'(u_src.accept_cycle[segment]),
              u_src.hold_cycles[segment], first_ready[segment]);
        end

        "wrgate": begin
          automatic logic [11:0] addr = 12'(next_value());
          automatic logic [31:0] data = next_value();
          automatic logic [3:0] strb = 4'(next_value());
          automatic logic [1:0] want = 2'(next_value());
          automatic int unsigned delay = next_value();
          logic [1:0] resp;
          bit ok;
          lock_bus();
          u_src.close_gate(delay);
          gate_requests++;
          lite_write(addr, data, strb, resp, ok);
          unlock_bus();
          if (ok && resp != want)
            fail($sformatf("write %03h: resp %0d, expected %0d", addr, resp, want));
          $display("[%0t] host: write of %03h taken at %08h, stream gate opens %0d cycles later",
                   $time, addr, gate_write_cycle, delay);
        end

        "kickgate": begin
          automatic int unsigned ring = next_value();
          automatic int unsigned delay = next_value();
          logic [1:0] resp;
          bit ok;
          lock_bus();
          u_src.close_gate(delay);
          gate_requests++;
          lite_write(ring_reg(ring, RING_PROD), 32'(ring_prod[ring]), 4'hF, resp, ok);
          unlock_bus();
          if (ok && resp != RESP_OKAY)
            fail($sformatf("RING_PROD write of ring %0d: resp %0d", ring, resp));
          $display(
              "[%0t] host: RING_PROD of ring %0d taken at %08h, stream gate opens %0d cycles later",
              $time, ring, gate_write_cycle, delay);
        end

        "wrmark": begin
          automatic logic [11:0] addr = 12'(next_value());
          automatic logic [31:0] data = next_value();
          automatic logic [3:0] strb = 4'(next_value());
          automatic logic [1:0] want = 2'(next_value());
          logic [1:0] resp;
          bit ok;
          lock_bus();
          mark_pending = 1'b1;
          lite_write(addr, data, strb, resp, ok);
          unlock_bus();
          if (ok && resp != want)
            fail($sformatf("write %03h: resp %0d, expected %0d", addr, resp, want));
        end

        "armrace": begin
          automatic int segment = int'(next_value());
          logic [31:0] value;
          reg_read(REG_ERR_STATUS, value);
          err_seen |= value;
          if (u_src.accept_cycle[segment] < 0) begin
            fail($sformatf("segment %0d was never accepted", segment));
          end else begin
            automatic logic [31:0] offered = 32'(u_src.first_cycle[segment]) + 32'd1;
            automatic int offset = int'(offered - mark_cycle_write);
            automatic bit refused = value[4];
            $display(
                "RESULT arm race: segment %0d offered %0d cycles after the arm's handshake, held %0d, arm %s",
                segment, offset, u_src.hold_cycles[segment], refused ? "refused" : "taken");
            arm_offsets.push_back(offset);
            // the arm waits from the cycle after its handshake, and a beat offered from then on waits for it
            if (offset >= 1 && refused)
              fail($sformatf(
                   "arm refused although segment %0d was offered after it started waiting", segment
                   ));
            if (offset <= 0 && !refused)
              fail($sformatf(
                   "arm taken although segment %0d was decided before it started waiting", segment
                   ));
            if (offset <= 0 && u_src.hold_cycles[segment] != 1)
              fail($sformatf(
                   "segment %0d decided ahead of the arm but held %0d cycles",
                   segment,
                   u_src.hold_cycles[segment]
                   ));
          end
        end

        "armsummary": begin
          automatic bit at_handshake = 1'b0;
          foreach (arm_offsets[i]) if (arm_offsets[i] == 0) at_handshake = 1'b1;
          $display(
              "RESULT arm race: %0d rounds, %s with the first beat offered in the handshake cycle",
              arm_offsets.size(), at_handshake ? "one or more" : "none");
          // the cycle after the handshake is covered by the arm written through wrgate
          if (!at_handshake)
            fail("no arm race round offered the first beat in the arm's handshake cycle");
        end

        "cplfail": begin
          logic [31:0] prod;
          reg_read(REG_CPL_PROD, prod);
          last_lost = cpl_addr + 32'(16 * (int'(prod) % cpl_size));
          lost_entries[last_lost] = 1'b1;
          u_mem.add_inject(1'b1, 4, 1, last_lost, last_lost + 32'd16, RESP_SLVERR);
        end

        "cplerr": begin
          logic [31:0] value;
          reg_read(REG_ERR_RESULT, value);
          if (value != last_lost)
            fail($sformatf("ERR_RESULT %08h, expected the failed entry at %08h", value, last_lost));
          reg_read(REG_CPL_PROD, value);
          if (cpl_addr + 32'(16 * (int'(value) % cpl_size)) == last_lost)
            fail("CPL_PROD did not advance past the failed entry");
        end

        "watch": begin
          automatic int          slot = int'(next_value());
          automatic int          id = int'(next_value());
          automatic logic [31:0] low = next_value();
          automatic logic [31:0] high = next_value();
          u_mem.set_watch(slot, id, low, high);
        end

        "watchdesc": begin
          automatic int slot = int'(next_value());
          automatic int id = int'(next_value());
          if (!jobs.exists(id) || !jobs[id].posted) begin
            fail($sformatf("descriptor watch on job %0d, which is not posted", id));
          end else begin
            automatic logic [31:0] entry;
            entry = ring_addr[jobs[id].ring] + 32'(64 * jobs[id].index);
            u_mem.set_watch(slot, 0, entry, entry + 32'd64);
          end
        end

        "at": begin
          automatic int            id = int'(next_value());
          automatic logic   [31:0] offset = next_value();
          automatic logic   [31:0] target;
          automatic longint        start = cycles;
          if (!jobs.exists(id) || !jobs[id].posted) begin
            fail($sformatf("wait on the deadline of job %0d, which is not posted", id));
          end else begin
            target = jobs[id].deadline + offset;
            $display("[%0t] host: waiting for %08h, job %0d deadline %08h", $time, target, id,
                     jobs[id].deadline);
            if (!cycle_after(cycle_count, target)) begin
              while (cycle_count != target && cycles - start < 64'h4000_0000) @(posedge clk);
            end
          end
        end

        "entered": begin
          automatic int            id = int'(next_value());
          automatic longint        timeout = longint'(next_value());
          automatic longint        start = cycles;
          logic             [31:0] cons;
          if (!jobs.exists(id) || !jobs[id].posted) begin
            fail($sformatf("pool entry of job %0d, which is not posted", id));
          end else begin
            forever begin
              reg_read(ring_reg(jobs[id].ring, RING_CONS), cons);
              if (int'(cons) != jobs[id].index) begin
                jobs[id].entered    = 1'b1;
                jobs[id].entered_by = cycle_count;
                break;
              end
              if (cycles - start > timeout) begin
                fail($sformatf("job %0d did not enter the pool within %0d cycles", id, timeout));
                break;
              end
            end
          end
        end

        "after": begin
          automatic int segment = int'(next_value());
          automatic int slot = int'(next_value());
          if (u_src.accept_cycle[segment] < 0) begin
            fail($sformatf("segment %0d was never accepted", segment));
          end else if (u_mem.watch_beats[slot] == 0) begin
            fail($sformatf("no read beats in watch %0d", slot));
          end else begin
            automatic logic [31:0] taken = 32'(u_src.accept_cycle[segment]);
            $display("segment %0d first beat at %08h, last watched read beat at %08h (%0d beats)",
                     segment, taken, u_mem.watch_last[slot], u_mem.watch_beats[slot]);
            if (!cycle_after(taken, u_mem.watch_last[slot])) begin
              fail($sformatf(
                   "segment %0d taken at %08h, before the reader's last LLR beat at %08h",
                   segment,
                   taken,
                   u_mem.watch_last[slot]
                   ));
            end
          end
        end

        "armrule": begin
          automatic int id = int'(next_value());
          automatic int segment = int'(next_value());
          automatic int slot = int'(next_value());
          logic [31:0] value;
          reg_read(REG_ERR_STATUS, value);
          err_seen |= value;
          if (!jobs.exists(id) || !jobs[id].seen) begin
            fail($sformatf("arm rule of job %0d without its completion", id));
          end else begin
            $display("job %0d: %s, ERR_STATUS %08h", id, jobs[id].took_tag ? "LLR_TAG" : "decoded",
                     value);
            // a refused arm leaves the segment on an unarmed tag, an accepted one makes the job a reader
            if (jobs[id].took_tag && !value[4])
              fail($sformatf("job %0d got LLR_TAG although the arm was accepted", id));
            if (!jobs[id].took_tag && value[4])
              fail($sformatf("job %0d decoded although the arm was refused", id));
            if (!jobs[id].took_tag) begin
              if (u_src.accept_cycle[segment] < 0 || u_mem.watch_beats[slot] == 0) begin
                fail($sformatf("segment %0d or the reads of job %0d not seen", segment, id));
              end else if (!cycle_after(
                      32'(u_src.accept_cycle[segment]), u_mem.watch_last[slot]
                  )) begin
                fail($sformatf("segment %0d taken before job %0d finished its reads", segment, id));
              end
            end
          end
        end

        "tagrule": begin
          automatic int id = int'(next_value());
          automatic int segment = int'(next_value());
          automatic int slot = int'(next_value());
          if (!jobs.exists(id) || !jobs[id].seen || !jobs[id].entered) begin
            fail($sformatf("generation rule of job %0d without its completion or pool entry", id));
          end else if (u_src.accept_cycle[segment] < 0) begin
            fail($sformatf("segment %0d was never accepted", segment));
          end else if (u_mem.watch_beats[slot] == 0) begin
            fail($sformatf("descriptor fetch of job %0d not seen", id));
          end else begin
            automatic logic [31:0] taken = 32'(u_src.accept_cycle[segment]);
            automatic logic [31:0] fetched = u_mem.watch_last[slot];
            $display(
                "job %0d: descriptor read at %08h, in the pool by %08h, segment %0d first beat at %08h, %s",
                id, fetched, jobs[id].entered_by, segment, taken,
                jobs[id].took_tag ? "LLR_TAG" : "decoded");
            // LLR_TAG needs the segment to start before entry, a decode needs entry before it
            if (jobs[id].took_tag && cycle_after(taken, jobs[id].entered_by)) begin
              fail($sformatf(
                   "job %0d got LLR_TAG, but its generation was retired only after it entered the pool",
                   id
                   ));
            end
            if (!jobs[id].took_tag && !cycle_after(taken, fetched)) begin
              fail($sformatf(
                   "job %0d decoded, but its generation was retired before its descriptor arrived",
                   id
                   ));
            end
          end
        end

        "idwin": begin
          automatic window_t window;
          window.id    = next_value();
          window.write = next_value() != 0;
          window.low   = next_value();
          window.high  = next_value();
          windows.push_back(window);
        end

        "quiet": wait_quiet(longint'(next_value()));

        "memchk": begin
          automatic logic [31:0] addr = next_value();
          automatic int unsigned count = next_value();
          automatic int unsigned mismatches = 0;
          for (int i = 0; i < count; i++) begin
            automatic logic [31:0] want = next_value();
            automatic logic [31:0] actual = u_mem.read_word(addr + 32'(4 * i));
            if (actual !== want) begin
              if (mismatches < 4) begin
                fail($sformatf(
                     "memory word at %08h: expected %08h, observed %08h",
                     addr + 32'(4 * i),
                     want,
                     actual
                     ));
              end
              mismatches++;
            end
          end
          if (mismatches > 4)
            fail($sformatf("%0d of %0d words from %08h differ in all", mismatches, count, addr));
        end

        "concur": begin
          automatic int unsigned kind = next_value();
          automatic longint minimum = longint'(next_value());
          automatic longint seen = (kind == 0) ? all_busy_cycles : fill_busy_cycles;
          $display(
              "RESULT concurrency: %0d cycles with all five requesters in flight, %0d with intake and recovery reads together, %0d read grant changes of ID",
              all_busy_cycles, fill_busy_cycles, ar_switches);
          if (seen < minimum) begin
            fail($sformatf(
                 "%0d cycles of %s, expected at least %0d",
                 seen,
                 (kind == 0) ? "all requesters in flight" : "intake and recovery reads",
                 minimum
                 ));
          end
        end

        "firstbeats": begin
          automatic longint want = longint'(next_value());
          $display("RESULT stream: %0d first beats, TREADY high in the first offered cycle of %0d",
                   first_beats, first_ready_high);
          if (first_ready_high != want) begin
            fail($sformatf(
                 "TREADY high in the first offered cycle of %0d first beats, expected %0d",
                 first_ready_high,
                 want
                 ));
          end
        end

        "racerule": begin
          automatic int id = int'(next_value());
          automatic int segment = int'(next_value());
          automatic int desc_slot = int'(next_value());
          automatic int read_slot = int'(next_value());
          if (!jobs.exists(id) || !jobs[id].seen || !jobs[id].entered) begin
            fail($sformatf("race rule of job %0d without its completion or pool entry", id));
          end else if (u_src.accept_cycle[segment] < 0 || u_mem.watch_beats[desc_slot] == 0) begin
            fail($sformatf("segment %0d or the descriptor fetch of job %0d not seen", segment, id));
          end else begin
            automatic logic [31:0] fetched = u_mem.watch_last[desc_slot];
            automatic logic [31:0] offered = 32'(u_src.first_cycle[segment]) + 32'd1;
            automatic logic [31:0] taken = 32'(u_src.accept_cycle[segment]);
            automatic int offset = int'(offered - fetched);
            $display(
                "RESULT race: job %0d descriptor in at %08h, segment %0d offered at %0d and taken at %0d cycles after it, %s",
                id, fetched, segment, offset, int'(taken - fetched),
                jobs[id].took_tag ? "LLR_TAG" : "decoded");
            race_offsets.push_back(offset);
            race_tags.push_back(jobs[id].took_tag);
            // a decode needs the segment held past the reader's last LLR read
            if (!jobs[id].took_tag) begin
              if (u_mem.watch_beats[read_slot] == 0) begin
                fail($sformatf("job %0d decoded without LLR reads in watch %0d", id, read_slot));
              end else if (!cycle_after(taken, u_mem.watch_last[read_slot])) begin
                fail($sformatf(
                     "segment %0d taken at %08h, before the reader's last LLR read at %08h",
                     segment,
                     taken,
                     u_mem.watch_last[read_slot]
                     ));
              end
            end
            // a segment that goes ahead of the reader is decided in the cycle it is offered
            if (jobs[id].took_tag && u_src.hold_cycles[segment] != 1) begin
              fail($sformatf(
                   "job %0d got LLR_TAG, but segment %0d was held %0d cycles, expected 1",
                   id,
                   segment,
                   u_src.hold_cycles[segment]
                   ));
            end
            // LLR_TAG needs the segment to have opened before the job was in the pool
            if (jobs[id].took_tag && cycle_after(taken, jobs[id].entered_by)) begin
              fail($sformatf(
                   "job %0d got LLR_TAG, but segment %0d opened at %08h, after the job entered the pool",
                   id,
                   segment,
                   taken
                   ));
            end
          end
        end

        "racesummary": begin
          automatic int latest_tag = -1000000;
          automatic int earliest_decode = 1000000;
          foreach (race_offsets[i]) begin
            if (race_tags[i] && race_offsets[i] > latest_tag) latest_tag = race_offsets[i];
            if (!race_tags[i] && race_offsets[i] < earliest_decode)
              earliest_decode = race_offsets[i];
          end
          $display(
              "RESULT race: %0d rounds, LLR_TAG up to an offer %0d cycles after the descriptor, decodes from %0d",
              race_offsets.size(), latest_tag, earliest_decode);
          // one threshold: a later offer never takes the generation from a job that an earlier one left alone
          if (latest_tag >= earliest_decode) begin
            fail($sformatf(
                 "LLR_TAG at offset %0d although a decode held an offer at %0d",
                 latest_tag,
                 earliest_decode
                 ));
          end
        end

        "end": break;

        default: begin
          fail($sformatf("unknown scenario command %s", keyword));
          void'($fgets(rest, fd));
        end
      endcase
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin : main
    logic [31:0] value;
    int total_errors;

    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_araddr  = '0;

    if (!$value$plusargs("scenario=%s", scenario)) begin
      $display("ERROR: no +scenario= file given");
      $display("TEST FAILED");
      $finish;
    end
    fd = $fopen(scenario, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", scenario);
      $display("TEST FAILED");
      $finish;
    end

    // a falling edge before the first clock lets every asynchronous reset act
    #1 rst_ni = 1'b0;
    repeat (10) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (4) @(posedge clk);

    run_scenario();
    $fclose(fd);

    // final checks
    wait_done(0);
    reg_read(REG_ERR_STATUS, value);
    err_seen |= value;
    if ((err_seen & ~err_allow) != '0)
      fail($sformatf("unexpected ERR_STATUS bits %08h", err_seen & ~err_allow));

    $display("summary: %0d cycles with two core done pulses together, %0d with three", done_two, done_three);
    if (done_wanted != 0 && done_most < done_wanted) begin
      fail($sformatf("at most %0d core done pulses in one cycle, expected a cycle with %0d", done_most,
                     done_wanted));
    end

    total_errors = errors + u_mem.errors + u_src.errors;
    if ($test$plusargs("gate_stats")) begin
      @(negedge clk);
      total_errors += gw_gate_stats_pkg::report();
    end
    $display(
        "summary: %0d completions checked, %0d jobs ran, %0d with predicted equal to actual, %0d lost at %0d resets",
        checked, ran, finish_equal, lost_at_reset, resets);
    $display("summary: %0d adaptive jobs finished early, %0d segmented jobs with segments on two cores",
             finish_early, finish_split);
    if (replayed != 0) $display("summary: %0d jobs repeated the record and completion cycle of an earlier run", replayed);
    foreach (attempts_seen[k]) begin
      $display("summary: %0d jobs passed or ended at attempt %0d", attempts_seen[k], k);
    end
    $display("summary: %0d memory error bursts injected, %0d cycles", u_mem.error_bursts, cycles);
    if (u_mem.held_cycles != 0) $display("summary: write channels held for %0d cycles", u_mem.held_cycles);
    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", total_errors);
    $finish;
  end

endmodule
