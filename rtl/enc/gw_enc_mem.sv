// ============================================================================
// gw_enc_mem.sv : encoder payload reads and output bursts
// ============================================================================

module gw_enc_mem (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // job and progress
  input  logic                     fetch_i,
  input  logic                     write_i,
  input  logic                     resp_i,
  input  logic [gw_pkg::ADDR_W-1:0] in_addr_i,
  input  logic [gw_pkg::ADDR_W-1:0] out_addr_i,
  input  logic [6:0]               pay_beats_i,
  input  logic [6:0]               out_beats_i,
  input  logic [3:0]               ar_beats_i,
  input  logic [6:0]               wr_beats_i,
  input  logic                     aw_done_i,
  input  logic                     w_pending_i,
  input  logic [4:0]               burst_left_i,

  // output buffer
  output logic                     out_re_o,
  output logic [$clog2(gw_pkg::EMAX / gw_pkg::MEM_DATA_W)-1:0] out_raddr_o,
  input  logic [gw_pkg::MEM_DATA_W-1:0] out_rdata_i,

  // memory
  output logic                     mem_ar_valid_o,
  input  logic                     mem_ar_ready_i,
  output gw_pkg::mem_cmd_t         mem_ar_o,
  output logic                     mem_r_ready_o,
  output logic                     mem_aw_valid_o,
  input  logic                     mem_aw_ready_i,
  output gw_pkg::mem_cmd_t         mem_aw_o,
  output logic                     mem_w_valid_o,
  input  logic                     mem_w_ready_i,
  output gw_pkg::mem_wdata_t       mem_w_o,
  output logic                     mem_b_ready_o
);

  import gw_pkg::*;

  `include "gw_assert.svh"

  localparam int unsigned MAX_BURST = 16;
  localparam int unsigned OUT_WORDS = EMAX / MEM_DATA_W;

  logic [ADDR_W-1:0] fetch_addr;
  logic [7:0]        fetch_left;
  logic [8:0]        fetch_room;
  logic [ADDR_W-1:0] write_addr;
  logic [7:0]        write_left;
  logic [8:0]        write_room;

  assign fetch_addr = in_addr_i + ADDR_W'({ar_beats_i, 4'd0});
  assign fetch_left = 8'(pay_beats_i) - 8'(ar_beats_i);
  assign fetch_room = 9'd256 - 9'(fetch_addr[11:4]);

  assign mem_ar_valid_o = fetch_i && (7'(ar_beats_i) < pay_beats_i);
  always_comb begin
    logic [8:0] beats;
    beats = 9'(fetch_left);
    if (beats > 9'(MAX_BURST)) beats = 9'(MAX_BURST);
    if (beats > fetch_room) beats = fetch_room;
    mem_ar_o.addr = fetch_addr;
    mem_ar_o.len  = 8'(beats - 9'd1);
  end
  assign mem_r_ready_o = fetch_i;

  assign write_addr = out_addr_i + ADDR_W'({wr_beats_i, 4'd0});
  assign write_left = 8'(out_beats_i) - 8'(wr_beats_i);
  assign write_room = 9'd256 - 9'(write_addr[11:4]);

  assign mem_aw_valid_o = write_i && !aw_done_i && (wr_beats_i < out_beats_i);
  always_comb begin
    logic [8:0] beats;
    beats = 9'(write_left);
    if (beats > 9'(MAX_BURST)) beats = 9'(MAX_BURST);
    if (beats > write_room) beats = write_room;
    mem_aw_o.addr = write_addr;
    mem_aw_o.len  = 8'(beats - 9'd1);
  end

  // one beat every other cycle: read the buffer, then offer the beat
  assign out_re_o    = write_i && aw_done_i && !w_pending_i && (burst_left_i != '0);
  assign out_raddr_o = wr_beats_i[$clog2(OUT_WORDS)-1:0];

  assign mem_w_valid_o = write_i && w_pending_i;
  assign mem_w_o.data  = out_rdata_i;
  assign mem_w_o.strb  = '1;
  assign mem_w_o.last  = (burst_left_i == 5'd1);
  assign mem_b_ready_o = write_i || resp_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT(no_burst_4k, mem_ar_valid_o |-> ((12'(mem_ar_o.addr[11:4]) + 12'(mem_ar_o.len)) < 12'd256),
             clk_i, rst_ni)
  `GW_ASSERT(no_wburst_4k, mem_aw_valid_o |-> ((12'(mem_aw_o.addr[11:4]) + 12'(mem_aw_o.len)) < 12'd256),
             clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(ar_hold, mem_ar_valid_o, mem_ar_ready_i, mem_ar_o, clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(aw_hold, mem_aw_valid_o, mem_aw_ready_i, mem_aw_o, clk_i, rst_ni)
  `GW_ASSERT_HANDSHAKE(w_hold, mem_w_valid_o, mem_w_ready_i, mem_w_o, clk_i, rst_ni)

endmodule
