// ============================================================================
// asap7_flops.v : flop models of ASAP7 cells for Verilator
// ============================================================================

// The library flops are UDP tables, which are slow in Verilator, and with
// them a DFFASRHQNx1 takes the value that the flop feeding it gets on the
// same edge. The netlist model in Verilator uses these models instead. They
// give the function of the Liberty cells without X handling, so Icarus keeps
// the library models.

module DFFHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(posedge CLK) QN <= !D;

endmodule

module DFFHQNx2_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(posedge CLK) QN <= !D;

endmodule

module DFFHQNx3_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(posedge CLK) QN <= !D;

endmodule

module DFFHQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule

module DFFLQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(negedge CLK) QN <= !D;

endmodule

module DFFLQNx2_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(negedge CLK) QN <= !D;

endmodule

module DFFLQNx3_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);

  always @(negedge CLK) QN <= !D;

endmodule

module DFFLQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);

  always @(negedge CLK) Q <= D;

endmodule

// SETN wins when both are low
module DFFASRHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      RESETN,
  input      SETN,
  input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= !D;
  end

endmodule
