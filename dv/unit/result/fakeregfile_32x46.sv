// ============================================================================
// fakeregfile_32x46.sv : simulation model of the ASAP7 register-file macro
// ============================================================================

// Both ports sample on the rising edge, so a read of the row written in the
// same cycle returns the old word. The output is unknown after a cycle
// without a read.
module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);

  logic [45:0] mem_q[32];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    rdata_out <= ren_in ? mem_q[raddr_in] : 'x;
  end

endmodule
