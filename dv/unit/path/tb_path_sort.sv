// ============================================================================
// tb_path_sort.sv : sorter testbench against the model's candidate order
// ============================================================================

module tb_path_sort;

  import gw_cfg_pkg::*;
  import gw_pkg::*;
  import gw_path_pkg::*;

  localparam int unsigned NumCand = 2 * LMAX;
  localparam int unsigned Vectors = 20000;
  localparam int unsigned Watchdog = 200000;

  logic                           clk;
  logic                           rst_n;
  logic                           valid;
  logic [ LIST_W-1:0]             list_size;
  logic [NumCand-1:0]             cand_inf;
  logic [NumCand-1:0][  PM_W-1:0] cand_pm;
  logic                           out_valid;
  logic [   LMAX-1:0][CAND_W-1:0] sel;
  logic [   LMAX-1:0]             sel_inf;
  logic [   LMAX-1:0][  PM_W-1:0] sel_pm;

  gw_path_sort #(
      .LMAX(LMAX)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (valid),
      .list_size_i(list_size),
      .cand_inf_i (cand_inf),
      .cand_pm_i  (cand_pm),
      .valid_o    (out_valid),
      .sel_o      (sel),
      .sel_inf_o  (sel_inf),
      .sel_pm_o   (sel_pm)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------

  typedef struct {
    logic [CAND_W-1:0]    sel[LMAX];
    logic infinite[LMAX];
    logic [PM_W-1:0]      pm[LMAX];
  } expect_t;

  // key (infinite flag, metric, index)
  function automatic logic sorts_ahead(input int a, input int b, input logic [NumCand-1:0] infinite,
                                       input logic [NumCand-1:0][PM_W-1:0] pm);
    if (infinite[a] != infinite[b]) return !infinite[a];
    if (pm[a] != pm[b]) return pm[a] < pm[b];
    return a < b;
  endfunction

  function automatic expect_t reference(input logic [LIST_W-1:0] list,
                                        input logic [NumCand-1:0] infinite,
                                        input logic [NumCand-1:0][PM_W-1:0] pm);
    expect_t result;
    int      order  [NumCand];
    for (int i = 0; i < NumCand; i++) order[i] = i;
    for (int i = 1; i < NumCand; i++) begin
      for (int j = i; j > 0 && sorts_ahead(order[j], order[j-1], infinite, pm); j--) begin
        int held;
        held = order[j];
        order[j] = order[j-1];
        order[j-1] = held;
      end
    end
    for (int r = 0; r < LMAX; r++) begin
      if (r < int'(list)) begin
        result.sel[r] = CAND_W'(order[r]);
        result.infinite[r] = infinite[order[r]];
        result.pm[r] = pm[order[r]];
      end else begin
        result.sel[r] = CAND_W'(2 * r);
        result.infinite[r] = 1'b1;
        result.pm[r] = pm[2*r];
      end
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  expect_t queue      [$];
  int      sent;
  int      checked;
  int      errors;
  int      cycles;
  int      seed;

  int      list_fixed;
  bit      beyond;
  int      cases_fd;
  int      cases_left;

  function automatic logic [PM_W-1:0] draw_metric(input int mode, input logic [PM_W-1:0] common);
    case (mode)
      0:       return PM_W'($urandom_range(0, 3));
      1:       return PM_W'($urandom_range(PM_MAX - 2, PM_MAX));
      2:       return common;
      default: return PM_W'($urandom);
    endcase
  endfunction

  task automatic drive();
    int              mode;
    int              live;
    logic [PM_W-1:0] common;
    mode      = $urandom_range(0, 3);
    common    = PM_W'($urandom);
    list_size = LIST_W'((list_fixed != 0) ? list_fixed : $urandom_range(1, LMAX));
    live      = $urandom_range(1, int'(list_size));
    for (int p = 0; p < LMAX; p++) begin
      logic slot_inf;
      slot_inf = (p >= live);
      if ($urandom_range(0, 9) == 0) slot_inf = (p != 0);
      // slots past the list are finite now and then, the sorter must still
      // report them infinite
      if (beyond && (p >= int'(list_size)) && ($urandom_range(0, 1) == 0)) slot_inf = 1'b0;
      for (int b = 0; b < 2; b++) begin
        cand_inf[2*p+b] = slot_inf;
        cand_pm[2*p+b]  = draw_metric(mode, common);
      end
    end
    queue.push_back(reference(list_size, cand_inf, cand_pm));
  endtask

  // One model case: list size, slot flags, candidate metrics and the
  // candidate order of the model. Slots past the list are driven as the path
  // manager drives them.
  task automatic drive_case();
    int      list;
    int      value;
    int      order [2*LMAX];
    expect_t want;
    expect_t own;
    if ($fscanf(cases_fd, "%d", list) != 1 || list < 1 || list > int'(LMAX)) begin
      $display("TEST FAILED: bad case file entry");
      $finish;
    end
    list_size = LIST_W'(list);
    cand_inf  = '1;
    cand_pm   = '1;
    for (int p = 0; p < list; p++) begin
      void'($fscanf(cases_fd, "%d", value));
      cand_inf[2*p]   = 1'(value);
      cand_inf[2*p+1] = 1'(value);
    end
    for (int c = 0; c < 2 * list; c++) begin
      void'($fscanf(cases_fd, "%d", value));
      cand_pm[c] = PM_W'(value);
    end
    for (int r = 0; r < list; r++) begin
      if ($fscanf(cases_fd, "%d", order[r]) != 1) begin
        $display("TEST FAILED: short case file entry");
        $finish;
      end
    end
    for (int r = 0; r < LMAX; r++) begin
      if (r < list) begin
        want.sel[r]      = CAND_W'(order[r]);
        want.infinite[r] = cand_inf[order[r]];
        want.pm[r]       = cand_pm[order[r]];
      end else begin
        want.sel[r]      = CAND_W'(2 * r);
        want.infinite[r] = 1'b1;
        want.pm[r]       = PM_W'(PM_MAX);
      end
    end
    // the testbench reference must agree with the model
    own = reference(list_size, cand_inf, cand_pm);
    for (int r = 0; r < list; r++) begin
      if (own.sel[r] != want.sel[r]) begin
        $display("%%Error: case %0d slot %0d, testbench reference %0d, model %0d", sent, r,
                 own.sel[r], want.sel[r]);
        errors++;
      end
    end
    queue.push_back(want);
  endtask

  initial begin
    string cases_name;
    int    vectors;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("list=%d", list_fixed)) list_fixed = 0;
    beyond = $test$plusargs("beyond");
    void'($urandom(seed));
    vectors = Vectors;
    if ($value$plusargs("cases=%s", cases_name)) begin
      cases_fd = $fopen(cases_name, "r");
      if (cases_fd == 0 || $fscanf(cases_fd, "%d", vectors) != 1) begin
        $display("TEST FAILED: cannot read %s", cases_name);
        $finish;
      end
    end
    if (list_fixed < 0 || list_fixed > int'(LMAX)) begin
      $display("TEST FAILED: list size %0d is not legal at LMAX %0d", list_fixed, LMAX);
      $finish;
    end
    rst_n     = 1'b0;
    valid     = 1'b0;
    list_size = LIST_W'(1);
    cand_inf  = '0;
    cand_pm   = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (sent < vectors) begin
      @(negedge clk);
      valid = ($urandom_range(0, 3) != 0);
      if (valid) begin
        if (cases_fd != 0) drive_case();
        else drive();
        sent++;
      end
    end
    @(negedge clk);
    valid = 1'b0;
    repeat (4) @(negedge clk);
    if (queue.size() != 0) begin
      $display("TEST FAILED: %0d results missing", queue.size());
    end else if (errors != 0 || checked != vectors || checked == 0) begin
      $display("TEST FAILED: %0d errors, %0d of %0d checked", errors, checked, vectors);
    end else begin
      $display("TEST PASSED: %0d sorts checked", checked);
    end
    $finish;
  end

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      expect_t want;
      if (queue.size() == 0) begin
        $display("%%Error: output without input");
        errors++;
      end else begin
        want = queue.pop_front();
        for (int r = 0; r < LMAX; r++) begin
          if (sel[r] !== want.sel[r] || sel_inf[r] !== want.infinite[r] ||
              sel_pm[r] !== want.pm[r]) begin
            if (errors < 10) begin
              $display(
                  "%%Error: slot %0d got cand %0d infinite %0b pm %0d, expected cand %0d infinite %0b pm %0d",
                  r, sel[r], sel_inf[r], sel_pm[r], want.sel[r], want.infinite[r], want.pm[r]);
            end
            errors++;
          end
        end
        checked++;
      end
    end
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > Watchdog) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

endmodule
