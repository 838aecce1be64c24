// ============================================================================
// gw_host_skid.sv : two-entry register slice
// ============================================================================

`include "gw_assert.svh"

module gw_host_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic             main_valid_q;
  logic             spare_valid_q;
  logic [WIDTH-1:0] main_q;
  logic [WIDTH-1:0] spare_q;
  logic             active_q;
  logic             main_free;

  // Ready is held low until the first cycle after reset.
  assign in_ready_o  = active_q && !spare_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_q;
  assign main_free   = !main_valid_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (main_free) begin
        main_valid_q  <= spare_valid_q || (in_valid_i && in_ready_o);
        spare_valid_q <= 1'b0;
      end else if (in_valid_i && in_ready_o) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_free) begin
      main_q <= spare_valid_q ? spare_q : in_data_i;
    end else if (in_valid_i && in_ready_o) begin
      spare_q <= in_data_i;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT_HANDSHAKE(a_skid_out, out_valid_o, out_ready_i, out_data_o, clk_i, rst_ni)

endmodule
