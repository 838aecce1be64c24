// ============================================================================
// fakeregfile_32x46.v : testbench model of the ASAP7 fake register file
// ============================================================================

module fakeregfile_32x46 (
  input              rclk,
  input              wclk,
  input              ren_in,
  input      [4:0]   raddr_in,
  input              wen_in,
  input      [4:0]   waddr_in,
  input      [45:0]  wdata_in,
  input      [45:0]  wmask_in,
  output reg [45:0]  rdata_out
);

  reg [45:0] mem [0:31];

  integer row;

  // Masked write
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && (^waddr_in) !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < 32; row = row + 1) mem[row] <= {46{1'bx}};
    end
  end

  // The output is undefined after a clock without a read, so it goes to X
  // (random in Verilator) to show any use of it.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && (^raddr_in) !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {46{1'bx}};
    end
  end

endmodule
