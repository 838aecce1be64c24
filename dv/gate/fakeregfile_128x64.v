// ============================================================================
// fakeregfile_128x64.v : testbench model of the ASAP7 fake register file
// ============================================================================

module fakeregfile_128x64 (
  input              rclk,
  input              wclk,
  input              ren_in,
  input      [6:0]   raddr_in,
  input              wen_in,
  input      [6:0]   waddr_in,
  input      [63:0]  wdata_in,
  input      [63:0]  wmask_in,
  output reg [63:0]  rdata_out
);

  reg [63:0] mem [0:127];

  integer row;

  // Masked write
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && (^waddr_in) !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < 128; row = row + 1) mem[row] <= {64{1'bx}};
    end
  end

  // The output is undefined after a clock without a read, so it goes to X
  // (random in Verilator) to show any use of it.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && (^raddr_in) !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
