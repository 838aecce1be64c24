// ============================================================================
// gw_host_fetch.sv : descriptor ring fetch engine
// ============================================================================

`include "gw_assert.svh"

module gw_host_fetch
  import gw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ring registers
    input  ctrl_t                                 ctrl_i,
    input  logic  [NUM_RINGS-1:0][    ADDR_W-1:0] ring_addr_i,
    input  logic  [NUM_RINGS-1:0][RING_IDX_W-1:0] ring_size_i,
    input  logic  [NUM_RINGS-1:0][RING_IDX_W-1:0] ring_prod_i,
    output logic  [NUM_RINGS-1:0][RING_IDX_W-1:0] ring_cons_o,
    output logic  [NUM_RINGS-1:0]                 ring_halted_o,

    // descriptor hand-off
    output logic                        desc_valid_o,
    input  logic                        desc_ready_i,
    output desc_entry_t                 desc_o,
    input  logic        [NUM_RINGS-1:0] pool_credit_i,

    // memory reads
    output logic       mem_ar_valid_o,
    input  logic       mem_ar_ready_i,
    output mem_cmd_t   mem_ar_o,
    input  logic       mem_r_valid_i,
    output logic       mem_r_ready_o,
    input  mem_rdata_t mem_r_i,

    // fetch errors
    output logic              err_o,
    output logic [ADDR_W-1:0] err_addr_o
);

  localparam int unsigned RING_W = $clog2(NUM_RINGS);
  localparam int unsigned SLOTS = 2;
  localparam int unsigned TARGET_W = RING_W + 1;
  localparam int unsigned DESC_BEATS = DESC_BYTES / (MEM_DATA_W / 8);
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned DESC_SHIFT = $clog2(DESC_BYTES);

  typedef enum logic [1:0] {
    SLOT_IDLE  = 2'd0,
    SLOT_FETCH = 2'd1,
    SLOT_FULL  = 2'd2,
    SLOT_SEND  = 2'd3
  } slot_state_e;

  typedef logic [RING_W-1:0] ring_idx_t;

  function automatic ring_idx_t lowest(input logic [NUM_RINGS-1:0] request);
    ring_idx_t pick;
    pick = '0;
    for (int ring = NUM_RINGS - 1; ring >= 0; ring--) begin
      if (request[ring]) begin
        pick = ring_idx_t'(ring);
      end
    end
    return pick;
  endfunction

  // Each ring owns two descriptor slots used in turn, so its next fetch can
  // run while the previous descriptor waits for the pool.
  slot_state_e [NUM_RINGS-1:0][     SLOTS-1:0]                                 state_q;
  logic        [NUM_RINGS-1:0][     SLOTS-1:0]                                 drop_q;
  logic        [NUM_RINGS-1:0][     SLOTS-1:0][RING_IDX_W-1:0]                 index_q;
  logic        [NUM_RINGS-1:0][     SLOTS-1:0][DESC_BEATS-1:0][MEM_DATA_W-1:0] buffer_q;
  logic        [NUM_RINGS-1:0]                                                 fill_q;
  logic        [NUM_RINGS-1:0]                                                 drain_q;
  logic        [NUM_RINGS-1:0]                                                 halted_q;
  logic        [NUM_RINGS-1:0][RING_IDX_W-1:0]                                 cons_q;
  logic        [NUM_RINGS-1:0][RING_IDX_W-1:0]                                 fetch_index_q;
  logic        [NUM_RINGS-1:0][RING_IDX_W-1:0]                                 mask;
  logic        [NUM_RINGS-1:0][    ADDR_W-1:0]                                 fetch_addr;
  logic        [NUM_RINGS-1:0]                                                 ring_on;

  function automatic logic [ADDR_W-1:0] entry_addr(input logic [ADDR_W-1:0] base,
                                                   input logic [RING_IDX_W-1:0] index);
    return {base[ADDR_W-1:DESC_SHIFT], {DESC_SHIFT{1'b0}}} + (ADDR_W'(index) << DESC_SHIFT);
  endfunction

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_addr
    assign ring_on[ring]    = ctrl_i.ring_en[ring];
    assign mask[ring]       = ring_size_i[ring] - RING_IDX_W'(1);
    assign fetch_addr[ring] = entry_addr(ring_addr_i[ring], fetch_index_q[ring]);
  end

  // --------------------------------------------------------------------------
  // Fetch decision
  // --------------------------------------------------------------------------

  logic                      ar_valid_q;
  mem_cmd_t                  ar_q;
  logic      [NUM_RINGS-1:0] fetch_ok;
  logic                      fetch_load;
  ring_idx_t                 fetch_ring;

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_fetch_ok
    assign fetch_ok[ring] = ctrl_i.enable && ring_on[ring] && !halted_q[ring]
                         && (state_q[ring][fill_q[ring]] == SLOT_IDLE)
                         && (fetch_index_q[ring] != ring_prod_i[ring]) && pool_credit_i[ring];
  end

  assign fetch_ring = lowest(fetch_ok);
  assign fetch_load = (|fetch_ok) && (!ar_valid_q || mem_ar_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (!ar_valid_q || mem_ar_ready_i) begin
      ar_valid_q <= |fetch_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_load) begin
      ar_q.addr <= fetch_addr[fetch_ring];
      ar_q.len  <= MEM_LEN_W'(DESC_BEATS - 1);
    end
  end

  assign mem_ar_valid_o = ar_valid_q;
  assign mem_ar_o       = ar_q;

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  // Two fetches per ring at most, so eight entries never fill.
  logic                     order_empty;
  logic      [TARGET_W-1:0] beat_target;
  ring_idx_t                beat_ring;
  logic                     beat_slot;
  logic      [  BEAT_W-1:0] beat_q;
  logic                     beat_err_q;
  logic                     burst_end;
  logic                     burst_err;
  logic                     burst_keep;

  gw_host_fifo #(
      .WIDTH(TARGET_W),
      .DEPTH(NUM_RINGS * SLOTS)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fetch_load),
      .data_i ({fetch_ring, fill_q[fetch_ring]}),
      .pop_i  (burst_end),
      .data_o (beat_target),
      .empty_o(order_empty),
      .full_o (),
      .count_o()
  );

  assign {beat_ring, beat_slot} = beat_target;
  assign mem_r_ready_o          = 1'b1;
  assign burst_end              = mem_r_valid_i && mem_r_i.last;
  assign burst_err              = beat_err_q || mem_r_i.resp[1];
  assign burst_keep             = !drop_q[beat_ring][beat_slot] && ring_on[beat_ring];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q     <= '0;
      beat_err_q <= 1'b0;
    end else if (mem_r_valid_i) begin
      beat_q     <= burst_end ? '0 : beat_q + BEAT_W'(1);
      beat_err_q <= burst_end ? 1'b0 : burst_err;
    end
  end

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_buffer
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      always_ff @(posedge clk_i) begin
        if (mem_r_valid_i && (beat_target == TARGET_W'({ring_idx_t'(ring), 1'(slot)}))) begin
          buffer_q[ring][slot][beat_q] <= mem_r_i.data;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Hand-off
  // --------------------------------------------------------------------------

  logic                      out_valid_q;
  ring_idx_t                 out_ring_q;
  logic      [NUM_RINGS-1:0] send_ok;
  logic                      send_load;
  ring_idx_t                 send_ring;
  logic                      send_done;

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_send_ok
    assign send_ok[ring] = ctrl_i.enable && ring_on[ring]
                        && (state_q[ring][drain_q[ring]] == SLOT_FULL) && pool_credit_i[ring];
  end

  // Pool credit lags an accepted hand-off by a cycle, so a new choice is
  // made only from an empty output.
  assign send_ring = lowest(send_ok);
  assign send_load = !out_valid_q && (|send_ok);
  assign send_done = out_valid_q && desc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_ring_q  <= '0;
    end else if (send_load) begin
      out_valid_q <= 1'b1;
      out_ring_q  <= send_ring;
    end else if (send_done) begin
      out_valid_q <= 1'b0;
    end
  end

  assign desc_valid_o = out_valid_q;
  assign desc_o.ring  = 2'(out_ring_q);
  assign desc_o.index = cons_q[out_ring_q];
  assign desc_o.desc  = desc_t'(buffer_q[out_ring_q][drain_q[out_ring_q]]);

  // --------------------------------------------------------------------------
  // Ring state
  // --------------------------------------------------------------------------

  for (genvar ring = 0; ring < NUM_RINGS; ring++) begin : g_ring
    logic                  fetch_start;
    logic                  fetch_end;
    logic                  fetch_fail;
    logic                  sent;
    logic [RING_IDX_W-1:0] cons_next;
    logic                  drain_next;

    assign fetch_start = fetch_load && (fetch_ring == ring_idx_t'(ring));
    assign fetch_end   = burst_end && (beat_ring == ring_idx_t'(ring));
    assign fetch_fail  = fetch_end && burst_err && burst_keep;
    assign sent        = send_done && (out_ring_q == ring_idx_t'(ring));
    assign cons_next   = sent ? (cons_q[ring] + RING_IDX_W'(1)) & mask[ring] : cons_q[ring];
    assign drain_next  = sent ? !drain_q[ring] : drain_q[ring];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q[ring]        <= 1'b0;
        drain_q[ring]       <= 1'b0;
        halted_q[ring]      <= 1'b0;
        cons_q[ring]        <= '0;
        fetch_index_q[ring] <= '0;
      end else begin
        cons_q[ring]  <= cons_next;
        drain_q[ring] <= drain_next;

        // A disabled ring forgets what it prefetched and restarts at CONS.
        // A failed fetch restarts the ring at the failed entry.
        if (!ring_on[ring]) begin
          halted_q[ring]      <= 1'b0;
          fill_q[ring]        <= drain_next;
          fetch_index_q[ring] <= cons_next;
        end else if (fetch_fail) begin
          halted_q[ring]      <= 1'b1;
          fill_q[ring]        <= beat_slot;
          fetch_index_q[ring] <= index_q[ring][beat_slot];
        end else if (fetch_start) begin
          fill_q[ring]        <= !fill_q[ring];
          fetch_index_q[ring] <= (fetch_index_q[ring] + RING_IDX_W'(1)) & mask[ring];
        end
      end
    end

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_state
      logic start_here;
      logic end_here;

      assign start_here = fetch_start && (fill_q[ring] == 1'(slot));
      assign end_here   = fetch_end && (beat_slot == 1'(slot));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          state_q[ring][slot] <= SLOT_IDLE;
          drop_q[ring][slot]  <= 1'b0;
          index_q[ring][slot] <= '0;
        end else begin
          unique case (state_q[ring][slot])
            SLOT_IDLE: begin
              if (start_here) begin
                state_q[ring][slot] <= SLOT_FETCH;
                drop_q[ring][slot]  <= 1'b0;
                index_q[ring][slot] <= fetch_index_q[ring];
              end
            end
            SLOT_FETCH: begin
              if (end_here) begin
                state_q[ring][slot] <= (burst_keep && !burst_err && !fetch_fail) ? SLOT_FULL : SLOT_IDLE;
              end else if (!ring_on[ring] || fetch_fail) begin
                drop_q[ring][slot] <= 1'b1;
              end
            end
            // A full slot always holds an earlier entry than a failed one,
            // so it survives the failure and is still handed over.
            SLOT_FULL: begin
              if (!ring_on[ring]) begin
                state_q[ring][slot] <= SLOT_IDLE;
              end else if (send_load && (send_ring == ring_idx_t'(ring)) && (drain_q[ring] == 1'(slot))) begin
                state_q[ring][slot] <= SLOT_SEND;
              end
            end
            SLOT_SEND: begin
              if (sent) begin
                state_q[ring][slot] <= SLOT_IDLE;
              end
            end
            default: state_q[ring][slot] <= SLOT_IDLE;
          endcase
        end
      end
    end
  end

  // fetch error report
  logic              err_q;
  logic [ADDR_W-1:0] err_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= 1'b0;
      err_addr_q <= '0;
    end else begin
      err_q <= burst_end && burst_err && burst_keep;
      if (burst_end) begin
        err_addr_q <= entry_addr(ring_addr_i[beat_ring], index_q[beat_ring][beat_slot]);
      end
    end
  end

  assign err_o         = err_q;
  assign err_addr_o    = err_addr_q;
  assign ring_cons_o   = cons_q;
  assign ring_halted_o = halted_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_HANDSHAKE(a_desc_out, desc_valid_o, desc_ready_i, desc_o, clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(a_ar_out, mem_ar_valid_o, mem_ar_ready_i, mem_ar_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_beat_unexpected, mem_r_valid_i && order_empty, clk_i, rst_ni)
  `GW_ASSERT(a_burst_length, burst_end |-> (beat_q == BEAT_W'(DESC_BEATS - 1)), clk_i, rst_ni)
  `GW_ASSERT(a_beat_state, mem_r_valid_i |-> (state_q[beat_ring][beat_slot] == SLOT_FETCH), clk_i,
             rst_ni)
  `GW_ASSERT(a_send_order,
             send_done |-> (index_q[out_ring_q][drain_q[out_ring_q]] == cons_q[out_ring_q]), clk_i,
             rst_ni)

endmodule
