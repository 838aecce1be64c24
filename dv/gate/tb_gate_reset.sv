// ============================================================================
// tb_gate_reset.sv : control outputs of the gw_core netlist after reset
// ============================================================================

module tb_gate_reset;

  import gw_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 200;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------

  logic                        clk;
  logic                        rst_n;
  logic                        slot_wr_valid;
  slot_wr_t                    slot_wr;
  logic                        llr_wr_valid;
  llr_wr_t                     llr_wr;
  logic                        start;
  core_job_t                   job;
  logic                        res_ready;
  logic                        pay_ready;
  wire                         done;
  wire                         busy;
  wire                         slot_free;
  wire                         slot_free_idx;
  wire                         res_valid;
  wire [$bits(core_res_t)-1:0] res;
  wire                         pay_valid;
  wire [MEM_DATA_W-1:0]        pay_data;
  wire                         pay_last;

  gw_core dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clk_on_i       (1'b0),
      .slot_wr_valid_i(slot_wr_valid),
      .slot_wr_i      (slot_wr),
      .llr_wr_valid_i (llr_wr_valid),
      .llr_wr_i       (llr_wr),
      .start_i        (start),
      .job_i          (job),
      .done_o         (done),
      .busy_o         (busy),
      .slot_free_o    (slot_free),
      .slot_free_idx_o(slot_free_idx),
      .res_valid_o    (res_valid),
      .res_ready_i    (res_ready),
      .res_o          (res),
      .pay_valid_o    (pay_valid),
      .pay_ready_i    (pay_ready),
      .pay_data_o     (pay_data),
      .pay_last_o     (pay_last)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  // Every flop and macro starts at X. Data inputs stay X throughout, so only
  // the reset and the qualifying valid and ready inputs are known.
  wire [4:0] status = {done, busy, slot_free, res_valid, pay_valid};

  int errors;
  int unqualified;

  initial begin
    errors        = 0;
    unqualified   = 0;
    rst_n         = 1'bx;
    slot_wr_valid = 1'b0;
    slot_wr       = 'x;
    llr_wr_valid  = 1'b0;
    llr_wr        = 'x;
    start         = 1'b0;
    job           = 'x;
    res_ready     = 1'b1;
    pay_ready     = 1'b1;

    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    // Valid and status outputs must be known. The slot index and the last
    // flag are checked only while the valid that qualifies them is high.
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      if ((^status) === 1'bx || (slot_free === 1'b1 && slot_free_idx === 1'bx) ||
          (pay_valid === 1'b1 && pay_last === 1'bx)) begin
        if (errors < 10) begin
          $display("%%Error: cycle %0d after reset, done %b busy %b slot_free %b idx %b", cycle, done,
                   busy, slot_free, slot_free_idx);
          $display("%%Error:   res_valid %b pay_valid %b pay_last %b", res_valid, pay_valid, pay_last);
        end
        errors++;
      end
      if (slot_free_idx === 1'bx || pay_last === 1'bx) unqualified++;
    end

    if ((done | res_valid | pay_valid | busy) !== 1'b0) begin
      $display("%%Error: idle core shows done %b busy %b res_valid %b pay_valid %b", done, busy, res_valid,
               pay_valid);
      errors++;
    end

    if (unqualified != 0) begin
      $display("note: slot_free_idx %b and pay_last %b are unknown in %0d of %0d cycles while not qualified",
               slot_free_idx, pay_last, unqualified, CheckCycles);
    end
    if (errors != 0) $display("TEST FAILED: %0d cycles with unknown control outputs", errors);
    else $display("TEST PASSED: control outputs known for %0d cycles after reset", CheckCycles);
    $finish;
  end

endmodule
