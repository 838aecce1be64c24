// ============================================================================
// gw_host_regs.sv : AXI4-Lite register file
// ============================================================================

`include "gw_assert.svh"

module gw_host_regs
  import gw_pkg::*;
#(
    parameter int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES
) (
    input logic clk_i,
    input logic rst_ni,

    // register port
    input  logic [  REG_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic                    s_axil_awvalid_i,
    output logic                    s_axil_awready_o,
    input  logic [  REG_DATA_W-1:0] s_axil_wdata_i,
    input  logic [REG_DATA_W/8-1:0] s_axil_wstrb_i,
    input  logic                    s_axil_wvalid_i,
    output logic                    s_axil_wready_o,
    output logic [             1:0] s_axil_bresp_o,
    output logic                    s_axil_bvalid_o,
    input  logic                    s_axil_bready_i,
    input  logic [  REG_ADDR_W-1:0] s_axil_araddr_i,
    input  logic                    s_axil_arvalid_i,
    output logic                    s_axil_arready_o,
    output logic [  REG_DATA_W-1:0] s_axil_rdata_o,
    output logic [             1:0] s_axil_rresp_o,
    output logic                    s_axil_rvalid_o,
    input  logic                    s_axil_rready_i,

    // control
    output ctrl_t       ctrl_o,
    output logic  [1:0] irq_mask_o,
    output logic  [7:0] irq_coalesce_o,
    output logic  [1:0] irq_clear_o,
    input  logic  [1:0] irq_status_i,
    output logic        irq_err_set_o,

    // rings
    output logic [ NUM_RINGS-1:0][    ADDR_W-1:0] ring_addr_o,
    output logic [ NUM_RINGS-1:0][RING_IDX_W-1:0] ring_size_o,
    output logic [ NUM_RINGS-1:0][RING_IDX_W-1:0] ring_prod_o,
    input  logic [ NUM_RINGS-1:0][RING_IDX_W-1:0] ring_cons_i,
    input  logic [ NUM_RINGS-1:0]                 ring_halted_i,
    output logic [    ADDR_W-1:0]                 cpl_addr_o,
    output logic [RING_IDX_W-1:0]                 cpl_size_o,
    output logic [RING_IDX_W-1:0]                 cpl_cons_o,
    input  logic [RING_IDX_W-1:0]                 cpl_prod_i,

    // LLR tags
    output logic                           tag_cfg_we_o,
    output logic       [         3:0]      tag_cfg_idx_o,
    output tag_cfg_t                       tag_cfg_o,
    output logic                           tag_arm_wait_o,
    output logic       [         3:0]      tag_arm_wait_idx_o,
    input  tag_state_t [NUM_TAGS-1:0]      tag_state_i,
    input  logic       [NUM_TAGS-1:0][4:0] tag_readers_i,

    // status, errors and counters
    input logic        [          4:0] pool_count_i,
    input logic                        result_idle_i,
    input logic                        fetch_err_i,
    input logic        [   ADDR_W-1:0] fetch_err_addr_i,
    input logic        [  NUM_ERR-1:0] err_event_i,
    input logic        [   ADDR_W-1:0] err_result_addr_i,
    input logic        [          3:0] err_tag_i,
    input res_events_t                 res_events_i,
    input logic        [NUM_CORES-1:0] core_busy_i,
    input logic                        slot_strobe_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned NUM_CNT = 9;
  localparam int unsigned SIZE_W = 13;
  localparam int unsigned TAG_LEN_W = E_W + 1;
  localparam int unsigned WORD_W = REG_ADDR_W - 2;

  typedef enum logic [3:0] {
    CNT_DONE     = 4'd0,
    CNT_CRC_FAIL = 4'd1,
    CNT_REJECT   = 4'd2,
    CNT_DEADLINE = 4'd3,
    CNT_MISS     = 4'd4,
    CNT_BUSY0    = 4'd5,
    CNT_BUSY1    = 4'd6,
    CNT_SLOT     = 4'd7,
    CNT_BUSY2    = 4'd8
  } counter_e;

  typedef logic [WORD_W-1:0] word_t;

  function automatic word_t word(input logic [REG_ADDR_W-1:0] byte_addr);
    return byte_addr[REG_ADDR_W-1:2];
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      result[lane*8+:8] = strb[lane] ? data[lane*8+:8] : old[lane*8+:8];
    end
    return result;
  endfunction

  function automatic logic [31:0] lane_mask(input logic [3:0] strb);
    logic [31:0] result;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      result[lane*8+:8] = {8{strb[lane]}};
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_BUILD,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_MASK,
    SEL_IRQ_COALESCE,
    SEL_ERR_STATUS,
    SEL_ERR_DESC,
    SEL_ERR_RESULT,
    SEL_ERR_TAG,
    SEL_POOL,
    SEL_CNT,
    SEL_RING,
    SEL_CPL,
    SEL_TAG
  } sel_e;

  typedef struct packed {
    sel_e       sel;
    logic [3:0] unit;
    logic [1:0] field;
  } decode_t;

  function automatic decode_t decode(input logic [REG_ADDR_W-1:0] addr);
    decode_t result;
    word_t   index;
    index        = word(addr);
    result.sel   = SEL_NONE;
    result.unit  = index[5:2];
    result.field = index[1:0];
    unique case (index)
      word(REG_ID):           result.sel = SEL_ID;
      word(REG_BUILD):        result.sel = SEL_BUILD;
      word(REG_CTRL):         result.sel = SEL_CTRL;
      word(REG_STATUS):       result.sel = SEL_STATUS;
      word(REG_IRQ_STATUS):   result.sel = SEL_IRQ_STATUS;
      word(REG_IRQ_MASK):     result.sel = SEL_IRQ_MASK;
      word(REG_IRQ_COALESCE): result.sel = SEL_IRQ_COALESCE;
      word(REG_ERR_STATUS):   result.sel = SEL_ERR_STATUS;
      word(REG_ERR_DESC):     result.sel = SEL_ERR_DESC;
      word(REG_ERR_RESULT):   result.sel = SEL_ERR_RESULT;
      word(REG_ERR_TAG):      result.sel = SEL_ERR_TAG;
      word(REG_POOL):         result.sel = SEL_POOL;
      default: begin
        if ((addr >= REG_CNT_DONE) && (addr <= REG_CNT_BUSY2 + 12'd3)) begin
          result.sel  = SEL_CNT;
          result.unit = 4'(index - word(REG_CNT_DONE));
        end else if ((addr >= REG_RING_BASE) &&
                     (addr < REG_RING_BASE + 12'(NUM_RINGS * REG_RING_STRIDE))) begin
          result.sel = SEL_RING;
        end else if ((addr >= REG_CPL_ADDR) && (addr <= REG_CPL_CONS + 12'd3)) begin
          result.sel = SEL_CPL;
        end else if ((addr >= REG_TAG_BASE) &&
                     (addr < REG_TAG_BASE + 12'(NUM_TAGS * REG_TAG_STRIDE))) begin
          result.sel = SEL_TAG;
        end
      end
    endcase
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Write channel
  // --------------------------------------------------------------------------

  logic                     active_q;
  logic                     aw_have_q;
  logic    [REG_ADDR_W-1:0] awaddr_q;
  logic                     w_have_q;
  logic    [REG_DATA_W-1:0] wdata_q;
  logic    [           3:0] wstrb_q;
  logic                     bvalid_q;
  logic    [           1:0] bresp_q;
  logic                     write_go;
  decode_t                  write_dec;

  assign s_axil_awready_o = active_q && !aw_have_q;
  assign s_axil_wready_o  = active_q && !w_have_q;
  assign write_go         = aw_have_q && w_have_q && !bvalid_q;
  assign write_dec        = decode(awaddr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      aw_have_q <= 1'b0;
      w_have_q  <= 1'b0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RESP_OKAY;
    end else begin
      active_q <= 1'b1;
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_have_q <= 1'b1;
      end else if (write_go) begin
        aw_have_q <= 1'b0;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_have_q <= 1'b1;
      end else if (write_go) begin
        w_have_q <= 1'b0;
      end
      if (write_go) begin
        bvalid_q <= 1'b1;
        bresp_q  <= (write_dec.sel == SEL_NONE) ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axil_awvalid_i && s_axil_awready_o) begin
      awaddr_q <= s_axil_awaddr_i;
    end
    if (s_axil_wvalid_i && s_axil_wready_o) begin
      wdata_q <= s_axil_wdata_i;
      wstrb_q <= s_axil_wstrb_i;
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o  = bresp_q;

  // write strobes per register group
  logic                 we_ctrl;
  logic                 we_irq_status;
  logic                 we_irq_mask;
  logic                 we_irq_coalesce;
  logic                 we_err_status;
  logic [  NUM_CNT-1:0] we_cnt;
  logic [NUM_RINGS-1:0] we_ring_addr;
  logic [NUM_RINGS-1:0] we_ring_size;
  logic [NUM_RINGS-1:0] we_ring_prod;
  logic                 we_cpl_addr;
  logic                 we_cpl_size;
  logic                 we_cpl_cons;
  logic [ NUM_TAGS-1:0] we_tag_addr;
  logic [ NUM_TAGS-1:0] we_tag_len;
  logic [ NUM_TAGS-1:0] we_tag_cfg;
  logic [         31:0] wmask;

  assign wmask           = lane_mask(wstrb_q);
  assign we_ctrl         = write_go && (write_dec.sel == SEL_CTRL);
  assign we_irq_status   = write_go && (write_dec.sel == SEL_IRQ_STATUS);
  assign we_irq_mask     = write_go && (write_dec.sel == SEL_IRQ_MASK);
  assign we_irq_coalesce = write_go && (write_dec.sel == SEL_IRQ_COALESCE);
  assign we_err_status   = write_go && (write_dec.sel == SEL_ERR_STATUS);
  assign we_cpl_addr     = write_go && (write_dec.sel == SEL_CPL) && (write_dec.field == 2'd0);
  assign we_cpl_size     = write_go && (write_dec.sel == SEL_CPL) && (write_dec.field == 2'd1);
  assign we_cpl_cons     = write_go && (write_dec.sel == SEL_CPL) && (write_dec.field == 2'd3);

  for (genvar index = 0; index < NUM_CNT; index++) begin : g_we_cnt
    assign we_cnt[index] = write_go && (write_dec.sel == SEL_CNT) && (write_dec.unit == 4'(index));
  end

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_we_ring
    logic hit;
    assign hit = write_go && (write_dec.sel == SEL_RING) && (write_dec.unit == 4'(ring));
    assign we_ring_addr[ring] = hit && (write_dec.field == 2'd0);
    assign we_ring_size[ring] = hit && (write_dec.field == 2'd1);
    assign we_ring_prod[ring] = hit && (write_dec.field == 2'd2);
  end

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_we_tag
    logic hit;
    assign hit              = write_go && (write_dec.sel == SEL_TAG) && (write_dec.unit == 4'(tag));
    assign we_tag_addr[tag] = hit && (write_dec.field == 2'd0);
    assign we_tag_len[tag]  = hit && (write_dec.field == 2'd1);
    assign we_tag_cfg[tag]  = hit && (write_dec.field == 2'd2);
  end

  // --------------------------------------------------------------------------
  // Control registers
  // --------------------------------------------------------------------------

  ctrl_t                                  ctrl_q;
  logic  [           1:0]                 irq_mask_q;
  logic  [           7:0]                 irq_coalesce_q;
  logic  [           1:0]                 irq_clear_q;
  logic  [ NUM_RINGS-1:0][    ADDR_W-1:0] ring_addr_q;
  logic  [ NUM_RINGS-1:0][    SIZE_W-1:0] ring_size_q;
  logic  [ NUM_RINGS-1:0][RING_IDX_W-1:0] ring_prod_q;
  logic  [    ADDR_W-1:0]                 cpl_addr_q;
  logic  [    SIZE_W-1:0]                 cpl_size_q;
  logic  [RING_IDX_W-1:0]                 cpl_cons_q;
  logic  [  NUM_TAGS-1:0][    ADDR_W-1:0] tag_addr_q;
  logic  [  NUM_TAGS-1:0][ TAG_LEN_W-1:0] tag_len_q;
  logic  [  NUM_TAGS-1:0]                 tag_acc_q;
  logic                                   tag_we_q;
  logic  [           3:0]                 tag_idx_q;
  logic                                   reg_err;
  logic  [          31:0]                 ctrl_word;
  logic  [ NUM_RINGS-1:0]                 ring_locked_err;

  assign ctrl_word = merge(
      {
        20'd0, ctrl_q.ring_en, 2'd0, ctrl_q.clk_on, ctrl_q.sc_spc, ctrl_q.sc_rep, ctrl_q.sc_rate1, ctrl_q.sc_rate0, ctrl_q.enable
      },
      wdata_q,
      wstrb_q
  );

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring_err
    assign ring_locked_err[ring] = (we_ring_addr[ring] || we_ring_size[ring]) && ctrl_q.ring_en[ring];
  end

  assign reg_err = (|ring_locked_err) || ((we_cpl_addr || we_cpl_size) && ctrl_q.enable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q         <= '0;
      irq_mask_q     <= '0;
      irq_coalesce_q <= '0;
      irq_clear_q    <= '0;
      ring_addr_q    <= '0;
      ring_size_q    <= '0;
      ring_prod_q    <= '0;
      cpl_addr_q     <= '0;
      cpl_size_q     <= '0;
      cpl_cons_q     <= '0;
      tag_addr_q     <= '0;
      tag_len_q      <= '0;
      tag_acc_q      <= '0;
      tag_we_q       <= 1'b0;
      tag_idx_q      <= '0;
    end else begin
      if (we_ctrl) begin
        ctrl_q.enable   <= ctrl_word[CTRL_ENABLE];
        ctrl_q.sc_rate0 <= ctrl_word[CTRL_SC_RATE0];
        ctrl_q.sc_rate1 <= ctrl_word[CTRL_SC_RATE1];
        ctrl_q.sc_rep   <= ctrl_word[CTRL_SC_REP];
        ctrl_q.sc_spc   <= ctrl_word[CTRL_SC_SPC];
        ctrl_q.clk_on   <= ctrl_word[CTRL_CLK_ON];
        ctrl_q.ring_en  <= ctrl_word[CTRL_RING_EN+:NUM_RINGS];
      end
      if (we_irq_mask) begin
        irq_mask_q <= 2'(merge(32'(irq_mask_q), wdata_q, wstrb_q));
      end
      if (we_irq_coalesce) begin
        irq_coalesce_q <= 8'(merge(32'(irq_coalesce_q), wdata_q, wstrb_q));
      end
      irq_clear_q <= we_irq_status ? 2'(wdata_q & wmask) : 2'b00;

      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (we_ring_addr[ring] && !ctrl_q.ring_en[ring]) begin
          ring_addr_q[ring] <=
              merge(ring_addr_q[ring], wdata_q, wstrb_q) & ~ADDR_W'(DESC_BYTES - 1);
        end
        if (we_ring_size[ring] && !ctrl_q.ring_en[ring]) begin
          ring_size_q[ring] <= SIZE_W'(merge(32'(ring_size_q[ring]), wdata_q, wstrb_q));
        end
        if (we_ring_prod[ring]) begin
          ring_prod_q[ring] <= RING_IDX_W'(merge(32'(ring_prod_q[ring]), wdata_q, wstrb_q));
        end
      end

      if (we_cpl_addr && !ctrl_q.enable) begin
        cpl_addr_q <= merge(cpl_addr_q, wdata_q, wstrb_q) & ~ADDR_W'(CPL_BYTES - 1);
      end
      if (we_cpl_size && !ctrl_q.enable) begin
        cpl_size_q <= SIZE_W'(merge(32'(cpl_size_q), wdata_q, wstrb_q));
      end
      if (we_cpl_cons) begin
        cpl_cons_q <= RING_IDX_W'(merge(32'(cpl_cons_q), wdata_q, wstrb_q));
      end

      tag_we_q <= 1'b0;
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (we_tag_addr[tag]) begin
          tag_addr_q[tag] <= merge(tag_addr_q[tag], wdata_q, wstrb_q) & ~ADDR_W'(15);
        end
        if (we_tag_len[tag]) begin
          tag_len_q[tag] <= TAG_LEN_W'(merge(32'(tag_len_q[tag]), wdata_q, wstrb_q));
        end
        if (we_tag_cfg[tag]) begin
          if (wstrb_q[0]) begin
            tag_acc_q[tag] <= wdata_q[0];
          end
          if (wstrb_q[3] && wdata_q[31]) begin
            tag_we_q  <= 1'b1;
            tag_idx_q <= 4'(tag);
          end
        end
      end
    end
  end

  assign ctrl_o         = ctrl_q;
  assign irq_mask_o     = irq_mask_q;
  assign irq_coalesce_o = irq_coalesce_q;
  assign irq_clear_o    = irq_clear_q;
  assign cpl_addr_o     = cpl_addr_q;
  assign cpl_size_o     = RING_IDX_W'(cpl_size_q);
  assign cpl_cons_o     = cpl_cons_q;
  assign ring_addr_o    = ring_addr_q;
  assign ring_prod_o    = ring_prod_q;

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring_size
    assign ring_size_o[ring] = RING_IDX_W'(ring_size_q[ring]);
  end

  // Staged values are read one cycle after the CFG write, so the pulse sees
  // the accumulate bit of that same write.
  // An arm counts from the cycle after its AW and W handshakes, so the
  // intake holds new segments on that tag while the write waits here.
  assign tag_arm_wait_o       = aw_have_q && w_have_q && (write_dec.sel == SEL_TAG) &&
                                (write_dec.field == 2'd2) && wstrb_q[3] && wdata_q[31];
  assign tag_arm_wait_idx_o   = write_dec.unit;
  assign tag_cfg_we_o         = tag_we_q;
  assign tag_cfg_idx_o        = tag_idx_q;
  assign tag_cfg_o.addr       = tag_addr_q[tag_idx_q];
  assign tag_cfg_o.len        = tag_len_q[tag_idx_q];
  assign tag_cfg_o.accumulate = tag_acc_q[tag_idx_q];

  // --------------------------------------------------------------------------
  // Errors
  // --------------------------------------------------------------------------

  logic [NUM_ERR-1:0] err_status_q;
  logic [NUM_ERR-1:0] err_new;
  logic [ ADDR_W-1:0] err_desc_q;
  logic [ ADDR_W-1:0] err_result_q;
  logic [        3:0] err_tag_q;
  logic               irq_err_set_q;
  logic               tag_err;

  always_comb begin
    err_new                 = err_event_i;
    err_new[ERR_DESC_FETCH] = err_event_i[ERR_DESC_FETCH] || fetch_err_i;
    err_new[ERR_REG]        = err_event_i[ERR_REG] || reg_err;
  end

  assign tag_err = err_event_i[ERR_TAG_LEN] || err_event_i[ERR_TAG_MEM] || err_event_i[ERR_TAG_REARM];

  // A new error wins over a W1C clear of the same bit in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q  <= '0;
      err_desc_q    <= '0;
      err_result_q  <= '0;
      err_tag_q     <= '0;
      irq_err_set_q <= 1'b0;
    end else begin
      err_status_q  <= (err_status_q & ~(we_err_status ? NUM_ERR'(wdata_q & wmask) : '0)) | err_new;
      irq_err_set_q <= |(err_new & ~err_status_q);
      if (fetch_err_i) begin
        err_desc_q <= fetch_err_addr_i;
      end
      if (err_event_i[ERR_RESULT]) begin
        err_result_q <= err_result_addr_i;
      end
      if (tag_err) begin
        err_tag_q <= err_tag_i;
      end
    end
  end

  assign irq_err_set_o = irq_err_set_q;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  // core indexes kept in range for builds without the core
  localparam int unsigned CORE1 = (NUM_CORES > 1) ? 1 : 0;
  localparam int unsigned CORE2 = (NUM_CORES > 2) ? 2 : 0;

  logic [NUM_CNT-1:0]       cnt_inc;
  logic [NUM_CNT-1:0][31:0] cnt_q;

  always_comb begin
    cnt_inc               = '0;
    cnt_inc[CNT_DONE]     = res_events_i.done;
    cnt_inc[CNT_CRC_FAIL] = res_events_i.crc_fail;
    cnt_inc[CNT_REJECT]   = res_events_i.reject;
    cnt_inc[CNT_DEADLINE] = res_events_i.deadline;
    cnt_inc[CNT_MISS]     = res_events_i.miss;
    cnt_inc[CNT_BUSY0]    = core_busy_i[0];
    cnt_inc[CNT_BUSY1]    = (NUM_CORES > 1) && core_busy_i[CORE1];
    cnt_inc[CNT_SLOT]     = slot_strobe_i;
    cnt_inc[CNT_BUSY2]    = (NUM_CORES > 2) && core_busy_i[CORE2];
  end

  // Any write clears a counter, whatever its data and strobes. CNT_BUSY2 is
  // a constant zero in a two-core build.
  for (genvar index = 0; index < NUM_CNT; index++) begin : g_cnt
    if ((index == CNT_BUSY2) && (NUM_CORES < 3)) begin : g_absent
      assign cnt_q[index] = '0;
    end else begin : g_count
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cnt_q[index] <= '0;
        end else if (we_cnt[index]) begin
          cnt_q[index] <= '0;
        end else if (cnt_inc[index]) begin
          cnt_q[index] <= cnt_q[index] + 32'd1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read channel
  // --------------------------------------------------------------------------

  logic                        ar_have_q;
  logic       [REG_ADDR_W-1:0] araddr_q;
  logic                        rvalid_q;
  logic       [           1:0] rresp_q;
  logic       [          31:0] rdata_q;
  logic       [          31:0] rdata;
  decode_t                     read_dec;
  logic                        idle;
  tag_state_t                  read_tag;

  assign s_axil_arready_o = active_q && !ar_have_q && !rvalid_q;
  assign read_dec         = decode(araddr_q);
  assign idle             = (pool_count_i == '0) && !(|core_busy_i) && result_idle_i;
  assign read_tag         = tag_state_i[read_dec.unit];

  always_comb begin
    rdata = '0;
    unique case (read_dec.sel)
      SEL_ID:           rdata = GW_ID_VALUE;
      SEL_BUILD: begin
        rdata[3:0]   = 4'(gw_cfg_pkg::BUILD_ID);
        rdata[7:4]   = 4'($clog2(gw_cfg_pkg::NMAX_DEC));
        rdata[11:8]  = 4'($clog2(gw_cfg_pkg::NMAX_ENC));
        rdata[15:12] = 4'(NUM_CORES);
        rdata[19:16] = 4'(gw_cfg_pkg::LMAX % 16);
        rdata[27:20] = 8'(gw_cfg_pkg::LANES);
        rdata[31:28] = GW_RELEASE;
      end
      SEL_CTRL: begin
        rdata[CTRL_ENABLE]             = ctrl_q.enable;
        rdata[CTRL_SC_RATE0]           = ctrl_q.sc_rate0;
        rdata[CTRL_SC_RATE1]           = ctrl_q.sc_rate1;
        rdata[CTRL_SC_REP]             = ctrl_q.sc_rep;
        rdata[CTRL_SC_SPC]             = ctrl_q.sc_spc;
        rdata[CTRL_CLK_ON]             = ctrl_q.clk_on;
        rdata[CTRL_RING_EN+:NUM_RINGS] = ctrl_q.ring_en;
      end
      SEL_STATUS: begin
        rdata[3:0]  = ring_halted_i;
        rdata[4]    = idle;
        rdata[12:8] = pool_count_i;
      end
      SEL_IRQ_STATUS:   rdata = 32'(irq_status_i);
      SEL_IRQ_MASK:     rdata = 32'(irq_mask_q);
      SEL_IRQ_COALESCE: rdata = 32'(irq_coalesce_q);
      SEL_ERR_STATUS:   rdata = 32'(err_status_q);
      SEL_ERR_DESC:     rdata = err_desc_q;
      SEL_ERR_RESULT:   rdata = err_result_q;
      SEL_ERR_TAG:      rdata = 32'(err_tag_q);
      SEL_POOL:         rdata = 32'(pool_count_i);
      SEL_CNT:          rdata = cnt_q[read_dec.unit];
      SEL_RING: begin
        unique case (read_dec.field)
          2'd0:    rdata = ring_addr_q[2'(read_dec.unit)];
          2'd1:    rdata = 32'(ring_size_q[2'(read_dec.unit)]);
          2'd2:    rdata = 32'(ring_prod_q[2'(read_dec.unit)]);
          default: rdata = 32'(ring_cons_i[2'(read_dec.unit)]);
        endcase
      end
      SEL_CPL: begin
        unique case (read_dec.field)
          2'd0:    rdata = cpl_addr_q;
          2'd1:    rdata = 32'(cpl_size_q);
          2'd2:    rdata = 32'(cpl_prod_i);
          default: rdata = 32'(cpl_cons_q);
        endcase
      end
      SEL_TAG: begin
        unique case (read_dec.field)
          2'd0: rdata = tag_addr_q[read_dec.unit];
          2'd1: rdata = 32'(tag_len_q[read_dec.unit]);
          2'd2: rdata = 32'(tag_acc_q[read_dec.unit]);
          default: begin
            rdata[7:0]   = read_tag.gen;
            rdata[8]     = read_tag.armed;
            rdata[9]     = read_tag.writing;
            rdata[10]    = read_tag.error;
            rdata[20:16] = tag_readers_i[read_dec.unit];
          end
        endcase
      end
      default:          rdata = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_have_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rresp_q   <= RESP_OKAY;
      rdata_q   <= '0;
      araddr_q  <= '0;
    end else begin
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_have_q <= 1'b1;
        araddr_q  <= s_axil_araddr_i;
      end else if (ar_have_q) begin
        ar_have_q <= 1'b0;
        rvalid_q  <= 1'b1;
        rresp_q   <= (read_dec.sel == SEL_NONE) ? RESP_SLVERR : RESP_OKAY;
        rdata_q   <= rdata;
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rresp_o  = rresp_q;
  assign s_axil_rdata_o  = rdata_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_HANDSHAKE(a_axil_b, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(a_axil_r, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rresp_o, s_axil_rdata_o
                       }, clk_i, rst_ni)
  `GW_ASSERT(a_slverr_data,
             (s_axil_rvalid_o && (s_axil_rresp_o == RESP_SLVERR)) |-> (s_axil_rdata_o == '0),
             clk_i, rst_ni)

endmodule
