// ============================================================================
// tb_axi_mem.sv : AXI4 memory model with latency and error injection
// ============================================================================

module tb_axi_mem (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [31:0] cycle_i,

    input  logic [  3:0] awid_i,
    input  logic [ 31:0] awaddr_i,
    input  logic [  7:0] awlen_i,
    input  logic [  2:0] awsize_i,
    input  logic [  1:0] awburst_i,
    input  logic         awvalid_i,
    output logic         awready_o,
    input  logic [127:0] wdata_i,
    input  logic [ 15:0] wstrb_i,
    input  logic         wlast_i,
    input  logic         wvalid_i,
    output logic         wready_o,
    output logic [  3:0] bid_o,
    output logic [  1:0] bresp_o,
    output logic         bvalid_o,
    input  logic         bready_i,
    input  logic [  3:0] arid_i,
    input  logic [ 31:0] araddr_i,
    input  logic [  7:0] arlen_i,
    input  logic [  2:0] arsize_i,
    input  logic [  1:0] arburst_i,
    input  logic         arvalid_i,
    output logic         arready_o,
    output logic [  3:0] rid_o,
    output logic [127:0] rdata_o,
    output logic [  1:0] rresp_o,
    output logic         rlast_o,
    output logic         rvalid_o,
    input  logic         rready_i
);

  // --------------------------------------------------------------------------
  // Types and knobs
  // --------------------------------------------------------------------------

  localparam int unsigned NUM_IDS = 16;
  localparam int unsigned MAX_PENDING = 32;
  localparam int unsigned NUM_WATCHES = 4;
  localparam logic [1:0] RESP_OKAY = 2'd0;

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    int unsigned len;
    logic [1:0]  resp;
    int unsigned beat;
    longint      ready_at;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
    longint     ready_at;
  } bresp_t;

  typedef struct {
    bit          write;
    int          id;
    int unsigned nth;
    int unsigned seen;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [1:0]  resp;
  } inject_t;

  typedef struct {
    bit          write;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [1:0]  resp;
  } range_t;

  typedef struct {
    longint first;
    longint last;
    bit     hold_b;
  } hold_t;

  byte unsigned        mem               [logic         [31:0]];
  int unsigned         line_written      [logic         [27:0]];

  int unsigned         pct_aw = 0;
  int unsigned         pct_w = 0;
  int unsigned         pct_ar = 0;
  int unsigned         pct_r = 0;
  int unsigned         pct_b = 0;
  int unsigned         lat_min           [    NUM_IDS];
  int unsigned         lat_max           [    NUM_IDS];
  bit                  interleave = 1'b1;

  inject_t             injects           [          $];
  range_t              ranges            [          $];

  // write channels held off over windows of cycles
  hold_t               holds             [          $];
  bit                  write_held = 1'b0;
  bit                  b_held = 1'b0;
  longint              held_cycles = 0;

  int                  errors = 0;
  longint              now = 0;

  // handshake counts, read by the reset trigger
  longint              count_aw = 0;
  longint              count_w = 0;
  longint              count_ar = 0;
  longint              count_r = 0;
  longint              count_b = 0;
  longint              count_r_inner = 0;
  longint              count_w_inner = 0;
  int unsigned         error_bursts = 0;

  // read beats of one ID into one address range, first and last cycle
  bit                  watch_on          [NUM_WATCHES];
  int                  watch_id          [NUM_WATCHES];
  logic         [31:0] watch_lo          [NUM_WATCHES];
  logic         [31:0] watch_hi          [NUM_WATCHES];
  longint              watch_beats       [NUM_WATCHES];
  logic         [31:0] watch_first       [NUM_WATCHES];
  logic         [31:0] watch_last        [NUM_WATCHES];

  burst_t              aw_queue          [          $];
  wbeat_t              w_queue           [          $];
  bresp_t              b_pending         [    NUM_IDS]          [$];
  burst_t              r_pending         [    NUM_IDS]          [$];
  int                  r_current = -1;

  // handshake outputs start low, before the first clock edge
  initial begin
    awready_o = 1'b0;
    wready_o  = 1'b0;
    arready_o = 1'b0;
    bvalid_o  = 1'b0;
    rvalid_o  = 1'b0;
    for (int id = 0; id < NUM_IDS; id++) begin
      lat_min[id] = 2;
      lat_max[id] = 24;
    end
    for (int slot = 0; slot < NUM_WATCHES; slot++) begin
      watch_on[slot]    = 1'b0;
      watch_id[slot]    = 0;
      watch_lo[slot]    = '0;
      watch_hi[slot]    = '0;
      watch_beats[slot] = 0;
      watch_first[slot] = '0;
      watch_last[slot]  = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Backdoor access
  // --------------------------------------------------------------------------

  function automatic void write_word(logic [31:0] addr, logic [31:0] data);
    for (int i = 0; i < 4; i++) mem[addr+i] = data[8*i+:8];
  endfunction

  function automatic logic [31:0] read_word(logic [31:0] addr);
    logic [31:0] data;
    for (int i = 0; i < 4; i++) data[8*i+:8] = mem.exists(addr + i) ? mem[addr+i] : 8'hE5;
    return data;
  endfunction

  function automatic int unsigned write_cycle(logic [31:0] addr);
    return line_written.exists(addr[31:4]) ? line_written[addr[31:4]] : 0;
  endfunction

  function automatic bit line_was_written(logic [31:0] addr);
    return line_written.exists(addr[31:4]);
  endfunction

  function automatic void forget_line(logic [31:0] addr);
    if (line_written.exists(addr[31:4])) line_written.delete(addr[31:4]);
  endfunction

  function automatic void set_backpressure(int unsigned aw, int unsigned w, int unsigned ar,
                                           int unsigned r, int unsigned b);
    pct_aw = aw;
    pct_w  = w;
    pct_ar = ar;
    pct_r  = r;
    pct_b  = b;
  endfunction

  function automatic void set_latency(int id, int unsigned low, int unsigned high);
    for (int i = 0; i < NUM_IDS; i++) begin
      if (id < 0 || id == i) begin
        lat_min[i] = low;
        lat_max[i] = (high < low) ? low : high;
      end
    end
  endfunction

  function automatic void add_inject(bit write, int id, int unsigned nth, logic [31:0] lo,
                                     logic [31:0] hi, logic [1:0] resp);
    inject_t entry;
    entry.write = write;
    entry.id    = id;
    entry.nth   = nth;
    entry.seen  = 0;
    entry.lo    = lo;
    entry.hi    = hi;
    entry.resp  = resp;
    injects.push_back(entry);
  endfunction

  function automatic void add_range(bit write, logic [31:0] lo, logic [31:0] hi, logic [1:0] resp);
    range_t entry;
    if (resp == RESP_OKAY) begin
      ranges.delete();
      return;
    end
    entry.write = write;
    entry.lo    = lo;
    entry.hi    = hi;
    entry.resp  = resp;
    ranges.push_back(entry);
  endfunction

  function automatic void set_watch(int slot, int id, logic [31:0] lo, logic [31:0] hi);
    watch_on[slot]    = 1'b1;
    watch_id[slot]    = id;
    watch_lo[slot]    = lo;
    watch_hi[slot]    = hi;
    watch_beats[slot] = 0;
    watch_first[slot] = '0;
    watch_last[slot]  = '0;
  endfunction

  // AW and W ready low, and optionally no new B, from now + delay for length
  // cycles, count times, windows gap cycles apart
  function automatic void add_write_holds(longint delay, longint length, int unsigned count,
                                          longint gap, bit hold_b);
    hold_t window;
    for (int unsigned i = 0; i < count; i++) begin
      window.first  = now + delay + longint'(i) * (length + gap);
      window.last   = window.first + length - 1;
      window.hold_b = hold_b;
      holds.push_back(window);
    end
  endfunction

  function automatic bit pending_injects();
    return injects.size() != 0;
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic longint latency(logic [3:0] id);
    int unsigned span;
    span = lat_max[id] - lat_min[id] + 1;
    return longint'(lat_min[id] + ($urandom % span));
  endfunction

  function automatic logic [31:0] beat_addr(logic [31:0] addr, int unsigned beat);
    return {addr[31:4], 4'd0} + 32'(beat * 16);
  endfunction

  // error response of a new burst, one-shot injections first
  function automatic logic [1:0] burst_resp(bit write, logic [3:0] id, logic [31:0] addr,
                                            int unsigned len);
    logic [31:0] first;
    logic [31:0] last;
    logic [ 1:0] resp;
    first = {addr[31:4], 4'd0};
    last  = first + 32'((len + 1) * 16) - 32'd1;
    resp  = RESP_OKAY;
    foreach (ranges[i]) begin
      if (ranges[i].write == write && first <= ranges[i].hi - 1 && last >= ranges[i].lo)
        resp = ranges[i].resp;
    end
    for (int i = 0; i < injects.size(); i++) begin
      if (injects[i].write == write && (injects[i].id < 0 || injects[i].id == int'(id)) &&
          first <= injects[i].hi - 1 && last >= injects[i].lo) begin
        injects[i].seen++;
        if (injects[i].seen == injects[i].nth) begin
          resp = injects[i].resp;
          $display("[%0t] mem: injected resp %0d on %s burst %0d of id %0d at %08h", $time, resp,
                   write ? "write" : "read", injects[i].nth, id, addr);
          injects.delete(i);
          break;
        end
      end
    end
    if (resp != RESP_OKAY) error_bursts++;
    return resp;
  endfunction

  function automatic void check_burst(string kind, logic [3:0] id, logic [31:0] addr,
                                      logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    if (size != 3'd4) begin
      $display("ERROR: [%0t] mem: %s id %0d size %0d, expected 4", $time, kind, id, size);
      errors++;
    end
    if (burst != 2'd1) begin
      $display("ERROR: [%0t] mem: %s id %0d burst type %0d, expected INCR", $time, kind, id, burst);
      errors++;
    end
    if ({20'd0, addr[11:4], 4'd0} + (32'(len) + 32'd1) * 32'd16 > 32'd4096) begin
      $display("ERROR: [%0t] mem: %s id %0d at %08h len %0d crosses 4 KB", $time, kind, id, addr,
               len);
      errors++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Channel engine
  // --------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_queue.delete();
      w_queue.delete();
      for (int id = 0; id < NUM_IDS; id++) begin
        b_pending[id].delete();
        r_pending[id].delete();
      end
      r_current = -1;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= '0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= '0;
      rlast_o   <= 1'b0;
    end else begin
      automatic int candidates  [$];
      automatic int pick;
      automatic int outstanding;
      automatic bit r_busy;
      automatic bit b_busy;
      now++;

      // write hold windows
      while (holds.size() != 0 && holds[0].last <= now) void'(holds.pop_front());
      write_held = holds.size() != 0 && holds[0].first <= now + 1;
      b_held     = write_held && holds[0].hold_b;
      if (write_held) held_cycles++;

      // write address
      if (awvalid_i && awready_o) begin
        automatic burst_t burst;
        check_burst("write", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i);
        burst.id       = awid_i;
        burst.addr     = awaddr_i;
        burst.len      = int'(awlen_i);
        burst.beat     = 0;
        burst.resp     = burst_resp(1'b1, awid_i, awaddr_i, int'(awlen_i));
        burst.ready_at = 0;
        aw_queue.push_back(burst);
        count_aw++;
      end

      // write data
      if (wvalid_i && wready_o) begin
        automatic wbeat_t beat;
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.last = wlast_i;
        w_queue.push_back(beat);
        count_w++;
        if (!wlast_i) count_w_inner++;
      end

      // pair data with addresses in order
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        automatic wbeat_t beat = w_queue.pop_front();
        automatic logic [31:0] addr = beat_addr(aw_queue[0].addr, aw_queue[0].beat);
        automatic bit last_expected = (aw_queue[0].beat == aw_queue[0].len);
        if (aw_queue[0].resp == RESP_OKAY) begin
          for (int i = 0; i < 16; i++) begin
            if (beat.strb[i]) mem[addr+i] = beat.data[8*i+:8];
          end
          line_written[addr[31:4]] = cycle_i;
        end
        if (beat.last != last_expected) begin
          $display("ERROR: [%0t] mem: WLAST %0d on beat %0d of a %0d-beat burst of id %0d", $time,
                   beat.last, aw_queue[0].beat, aw_queue[0].len + 1, aw_queue[0].id);
          errors++;
        end
        if (last_expected) begin
          automatic bresp_t resp;
          resp.id       = aw_queue[0].id;
          resp.resp     = aw_queue[0].resp;
          resp.ready_at = now + latency(aw_queue[0].id);
          b_pending[aw_queue[0].id].push_back(resp);
          void'(aw_queue.pop_front());
        end else begin
          aw_queue[0].beat++;
        end
      end

      // write response, random order across IDs
      b_busy = bvalid_o && !bready_i;
      if (bvalid_o && bready_i) count_b++;
      if (!b_busy) begin
        bvalid_o <= 1'b0;
        candidates.delete();
        for (int id = 0; id < NUM_IDS; id++) begin
          if (b_pending[id].size() != 0 && b_pending[id][0].ready_at <= now)
            candidates.push_back(id);
        end
        if (candidates.size() != 0 && !b_held && !chance(pct_b)) begin
          automatic bresp_t resp;
          pick = candidates[$urandom%candidates.size()];
          resp = b_pending[pick].pop_front();
          bvalid_o <= 1'b1;
          bid_o    <= resp.id;
          bresp_o  <= resp.resp;
        end
      end

      // read address
      if (arvalid_i && arready_o) begin
        automatic burst_t burst;
        check_burst("read", arid_i, araddr_i, arlen_i, arsize_i, arburst_i);
        burst.id       = arid_i;
        burst.addr     = araddr_i;
        burst.len      = int'(arlen_i);
        burst.beat     = 0;
        burst.resp     = burst_resp(1'b0, arid_i, araddr_i, int'(arlen_i));
        burst.ready_at = now + latency(arid_i);
        r_pending[arid_i].push_back(burst);
        count_ar++;
      end

      // read data, interleaved across IDs at beat level when enabled
      r_busy = rvalid_o && !rready_i;
      if (rvalid_o && rready_i) begin
        automatic logic [31:0] seen_addr;
        seen_addr = beat_addr(r_pending[r_current][0].addr, r_pending[r_current][0].beat);
        count_r++;
        if (!rlast_o) count_r_inner++;
        for (int slot = 0; slot < NUM_WATCHES; slot++) begin
          if (watch_on[slot] && watch_id[slot] == int'(rid_o) && seen_addr < watch_hi[slot] &&
              seen_addr + 32'd16 > watch_lo[slot]) begin
            if (watch_beats[slot] == 0) watch_first[slot] = cycle_i;
            watch_last[slot] = cycle_i;
            watch_beats[slot]++;
          end
        end
        if (r_pending[r_current][0].beat == r_pending[r_current][0].len) begin
          void'(r_pending[r_current].pop_front());
          r_current = -1;
        end else begin
          r_pending[r_current][0].beat++;
          if (interleave) r_current = -1;
        end
      end
      if (!r_busy) begin
        rvalid_o <= 1'b0;
        if (r_current < 0) begin
          candidates.delete();
          for (int id = 0; id < NUM_IDS; id++) begin
            if (r_pending[id].size() != 0 && r_pending[id][0].ready_at <= now)
              candidates.push_back(id);
          end
          if (candidates.size() != 0) r_current = candidates[$urandom%candidates.size()];
        end
        if (r_current >= 0 && !chance(pct_r)) begin
          automatic burst_t         burst = r_pending[r_current][0];
          automatic logic   [ 31:0] addr = beat_addr(burst.addr, burst.beat);
          automatic logic   [127:0] data;
          for (int i = 0; i < 16; i++) data[8*i+:8] = mem.exists(addr + i) ? mem[addr+i] : 8'hE5;
          rvalid_o <= 1'b1;
          rid_o    <= burst.id;
          rdata_o  <= (burst.resp == RESP_OKAY) ? data : '0;
          rresp_o  <= burst.resp;
          rlast_o  <= (burst.beat == burst.len);
        end
      end

      // ready outputs for the next cycle
      outstanding = 0;
      for (int id = 0; id < NUM_IDS; id++)
      outstanding += r_pending[id].size() + b_pending[id].size();
      awready_o <= !write_held && !chance(pct_aw) && aw_queue.size() < 8 &&
          outstanding < MAX_PENDING;
      wready_o <= !write_held && !chance(pct_w) && w_queue.size() < 64;
      arready_o <= !chance(pct_ar) && outstanding < MAX_PENDING;
    end
  end

endmodule
