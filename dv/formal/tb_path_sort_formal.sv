// ============================================================================
// tb_path_sort_formal.sv : sorter random test with the proof assertions
// ============================================================================

module tb_path_sort_formal;

  localparam int unsigned Vectors = 20000;
  localparam int unsigned Watchdog = 400000;

  logic       clk;
  logic       rst_n;
  int         seed;
  logic [2:0] done;
  int         errors [3];
  int         checked[3];

  initial clk = 1'b0;
  always #1 clk = !clk;

  // --------------------------------------------------------------------------
  // Lanes at the build size and at the proof sizes
  // --------------------------------------------------------------------------

  tb_path_sort_lane #(
      .LMAX   (gw_cfg_pkg::LMAX),
      .VECTORS(Vectors)
  ) u_lane_build (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .seed_i   (seed),
      .done_o   (done[0]),
      .errors_o (errors[0]),
      .checked_o(checked[0])
  );

  tb_path_sort_lane #(
      .LMAX   (4),
      .VECTORS(Vectors)
  ) u_lane_4 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .seed_i   (seed),
      .done_o   (done[1]),
      .errors_o (errors[1]),
      .checked_o(checked[1])
  );

  tb_path_sort_lane #(
      .LMAX   (2),
      .VECTORS(Vectors)
  ) u_lane_2 (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .seed_i   (seed),
      .done_o   (done[2]),
      .errors_o (errors[2]),
      .checked_o(checked[2])
  );

  // --------------------------------------------------------------------------
  // Control and verdict
  // --------------------------------------------------------------------------

  initial begin
    int failures;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    failures = 0;
    for (int lane = 0; lane < 3; lane++) begin
      if (errors[lane] != 0 || checked[lane] != int'(Vectors)) failures++;
      $display("lane %0d: %0d sorts checked, %0d errors", lane, checked[lane], errors[lane]);
    end
    if (failures != 0) $display("TEST FAILED");
    else $display("TEST PASSED");
    $finish;
  end

  int cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > int'(Watchdog)) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

endmodule
