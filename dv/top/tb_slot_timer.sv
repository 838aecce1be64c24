// ============================================================================
// tb_slot_timer.sv : free-running cycle count and slot strobe
// ============================================================================

module tb_slot_timer (
    input  logic        clk_i,
    output logic [31:0] cycle_count_o,
    output logic        slot_strobe_o
);

  int unsigned        period = 48000;
  int unsigned        phase = 0;
  longint             strobes = 0;

  // changes from the scenario are applied at the next edge
  bit                 load = 1'b0;
  logic        [31:0] load_value = '0;
  logic        [31:0] skip = '0;

  initial begin
    cycle_count_o = $urandom;
    slot_strobe_o = 1'b0;
  end

  function automatic void start(logic [31:0] value, int unsigned slot_period);
    load       = 1'b1;
    load_value = value;
    period     = slot_period;
    phase      = 0;
  endfunction

  // Jumping the count stands in for a very long idle stretch. Use it only
  // while the block is idle, because a skipped start cycle would be lost.
  function automatic void jump(logic [31:0] delta);
    skip = skip + delta;
  endfunction

  always @(posedge clk_i) begin
    if (load) begin
      cycle_count_o <= load_value;
      load = 1'b0;
    end else begin
      cycle_count_o <= cycle_count_o + 32'd1 + skip;
    end
    skip = '0;

    if (phase + 1 >= period) begin
      phase = 0;
      slot_strobe_o <= 1'b1;
      strobes++;
    end else begin
      phase++;
      slot_strobe_o <= 1'b0;
    end
  end

endmodule
