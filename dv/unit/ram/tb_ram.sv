// ============================================================================
// tb_ram.sv : gw_ram_1p column-group testbench
// ============================================================================

package tb_ram_pkg;

  // macro enables seen at the last clock edge, counted by tb_ram_probe
  int macro_active;

endpackage

// ----------------------------------------------------------------------------
// One array against its behavioural reference
// ----------------------------------------------------------------------------

module tb_ram_bench #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned GROUPS = 1,
    parameter int unsigned INDEX  = 0
) (
    input  logic clk,
    input  int   turn,
    output bit   done,
    output int   errors,
    output int   checks
);

  localparam int unsigned AW             = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned GROUP_W        = WIDTH / GROUPS;
  localparam int unsigned COL_W          = gw_pkg::RAM_COL_W;
  localparam int unsigned RandomRequests = 6000;
  localparam int unsigned ShownErrors    = 20;

`ifdef GW_MACROS
  localparam bit Macro = (DEPTH * WIDTH > gw_cfg_pkg::MACRO_MIN_BITS);
`else
  localparam bit Macro = 1'b0;
`endif

  // macro columns per group, and an upper bound on the macros one request
  // may enable when the array is tiled in depth
  localparam int unsigned ColumnsPerGroup = (GROUP_W + COL_W - 1) / COL_W;
  localparam int unsigned DeepBound       = (DEPTH + 63) / 64;

  logic              req;
  logic              we;
  logic [GROUPS-1:0] group_en;
  logic [    AW-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  gw_ram_1p #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .GROUPS(GROUPS)
  ) dut (
      .clk_i     (clk),
      .req_i     (req),
      .we_i      (we),
      .group_en_i(group_en),
      .addr_i    (addr),
      .wdata_i   (wdata),
      .rdata_o   (rdata)
  );

  initial begin
    if ((WIDTH % GROUPS) != 0) $fatal(1, "WIDTH %0d is not a multiple of GROUPS %0d", WIDTH, GROUPS);
  end

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] memory        [DEPTH];
  bit               memory_known  [DEPTH] [GROUPS];
  logic [WIDTH-1:0] read_word;
  bit               read_known    [GROUPS];
  int               read_address  [GROUPS];
  int               expect_low;
  int               expect_high;
  int               macro_total;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word[bit_index+:32] = $urandom;
    end
    return word;
  endfunction

  function automatic int enabled_count(input logic [GROUPS-1:0] enables);
    return $countones(enables);
  endfunction

  // the effect of a request at the next edge
  task automatic apply(input logic request, input logic write, input logic [GROUPS-1:0] enables,
                       input int address, input logic [WIDTH-1:0] data);
    expect_low  = 0;
    expect_high = 0;
    if (!request) return;
    for (int g = 0; g < GROUPS; g++) begin
      if (!enables[g]) continue;
      if (write) begin
        memory[address][g*GROUP_W+:GROUP_W] = data[g*GROUP_W+:GROUP_W];
        memory_known[address][g]            = 1'b1;
      end else begin
        read_word[g*GROUP_W+:GROUP_W] = memory[address][g*GROUP_W+:GROUP_W];
        read_known[g]                 = memory_known[address][g];
        read_address[g]               = address;
      end
    end
    if (Macro) begin
      expect_low  = enabled_count(enables) * ColumnsPerGroup;
      expect_high = expect_low * DeepBound;
    end
  endtask

  // --------------------------------------------------------------------------
  // Checks at the negedge after each edge
  // --------------------------------------------------------------------------

  // the first errors of an array are shown, the rest only counted
  function automatic void report(input string text);
    if (errors < int'(ShownErrors)) begin
      $display("%%Error: array %0d (%0d x %0d, %0d groups) %s", INDEX, DEPTH, WIDTH, GROUPS, text);
    end
    errors++;
  endfunction

  task automatic check(input string phase);
    int active;
    active                   = tb_ram_pkg::macro_active;
    tb_ram_pkg::macro_active = 0;
    macro_total += active;
    if (active < expect_low || active > expect_high) begin
      report($sformatf("%s: %0d macros enabled, expected %0d to %0d", phase, active, expect_low,
                       expect_high));
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (!read_known[g]) continue;
      checks++;
      if (rdata[g*GROUP_W+:GROUP_W] !== read_word[g*GROUP_W+:GROUP_W]) begin
        report($sformatf("%s: group %0d of address %0d read %h, expected %h", phase, g,
                         read_address[g], rdata[g*GROUP_W+:GROUP_W], read_word[g*GROUP_W+:GROUP_W]));
      end
    end
  endtask

  // one request per cycle, driven at the negedge and checked at the next one
  task automatic request(input string phase, input logic request_valid, input logic write,
                         input logic [GROUPS-1:0] enables, input int address,
                         input logic [WIDTH-1:0] data);
    req      = request_valid;
    we       = write;
    group_en = enables;
    addr     = AW'(address);
    wdata    = data;
    apply(request_valid, write, enables, address, data);
    @(negedge clk);
    check(phase);
  endtask

  task automatic idle_request(input string phase);
    request(phase, 1'b0, 1'($urandom), GROUPS'($urandom), $urandom_range(0, DEPTH - 1), random_word());
  endtask

  task automatic sweep(input string phase, input logic write, input logic [GROUPS-1:0] enables);
    for (int a = 0; a < DEPTH; a++) request(phase, 1'b1, write, enables, a, random_word());
  endtask

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------

  task automatic run();
    logic [GROUPS-1:0] all_groups;
    logic [GROUPS-1:0] enables;
    all_groups = '1;

    // fill and read back
    sweep("fill", 1'b1, all_groups);
    sweep("full read", 1'b0, all_groups);

    // one group written at a time, then read whole
    for (int g = 0; g < GROUPS; g++) begin
      enables = '0;
      enables[g] = 1'b1;
      sweep("group write", 1'b1, enables);
      if ($urandom_range(0, 1) == 0) sweep("group read", 1'b0, enables);
      sweep("read after group write", 1'b0, all_groups);
    end

    // partial reads, the other groups hold
    for (int n = 0; n < 8 * DEPTH + 64; n++) begin
      case (n % 4)
        0:       enables = GROUPS'(1) << (n / 4 % GROUPS);
        1:       enables = ~(GROUPS'(1) << (n / 4 % GROUPS));
        2:       enables = GROUPS'({(GROUPS + 1) / 2{2'b01}});
        default: enables = GROUPS'($urandom);
      endcase
      request("partial read", 1'b1, 1'b0, enables, $urandom_range(0, DEPTH - 1), random_word());
    end

    // writes, idle cycles and empty requests leave the read word alone
    request("read before holds", 1'b1, 1'b0, all_groups, $urandom_range(0, DEPTH - 1), random_word());
    for (int n = 0; n < 64; n++) begin
      case (n % 3)
        0:       request("write hold", 1'b1, 1'b1, GROUPS'($urandom), $urandom_range(0, DEPTH - 1),
                         random_word());
        1:       idle_request("idle hold");
        default: request("empty request", 1'b1, 1'($urandom), '0, $urandom_range(0, DEPTH - 1),
                         random_word());
      endcase
    end
    sweep("read after holds", 1'b0, all_groups);

    // random traffic
    for (int n = 0; n < RandomRequests; n++) begin
      if ($urandom_range(0, 3) == 0) begin
        idle_request("random idle");
      end else begin
        request("random", 1'b1, 1'($urandom), GROUPS'($urandom), $urandom_range(0, DEPTH - 1),
                random_word());
      end
    end
    sweep("final read", 1'b0, all_groups);

    if (Macro && macro_total == 0) report("enabled no macro");
    $display("array %0d: %0d x %0d bits, %0d groups, %s, %0d group reads, %0d macro enables, %0d errors",
             INDEX, DEPTH, WIDTH, GROUPS, Macro ? "macros" : "flops", checks, macro_total, errors);
  endtask

  initial begin
    done        = 1'b0;
    errors      = 0;
    checks      = 0;
    macro_total = 0;
    expect_low  = 0;
    expect_high = 0;
    req         = 1'b0;
    we          = 1'b0;
    group_en    = '0;
    addr        = '0;
    wdata       = '0;
    foreach (read_known[g]) read_known[g] = 1'b0;
    foreach (memory_known[a, g]) memory_known[a][g] = 1'b0;
    wait (turn == int'(INDEX));
    @(negedge clk);
    run();
    req  = 1'b0;
    done = 1'b1;
  end

endmodule

// ----------------------------------------------------------------------------
// Arrays run one after another
// ----------------------------------------------------------------------------

module tb_ram;

  localparam int unsigned Watchdog = 2000000;

  logic clk;
  int   cycles;
  int   turn;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycles);
      $finish;
    end
  end

`ifdef TB_RAM_DEEP
  // macro mapping tiled in depth as well
  localparam int unsigned Arrays = 4;
  localparam int unsigned Depths[Arrays] = '{512, 512, 320, 1024};
  localparam int unsigned Widths[Arrays] = '{256, 512, 768,  256};
  localparam int unsigned Groups[Arrays] = '{  1,   2,   3,    1};
`elsif GW_MACROS
  // macro mapping above MACRO_MIN_BITS, flops at and below it
  localparam int unsigned Arrays = 6;
  localparam int unsigned Depths[Arrays] = '{ 16,   64,  128, 256,  40,  8};
  localparam int unsigned Widths[Arrays] = '{512, 1024, 1024, 768, 200, 64};
  localparam int unsigned Groups[Arrays] = '{  2,    2,    4,   3,   1,  4};
`else
  localparam int unsigned Arrays = 5;
  localparam int unsigned Depths[Arrays] = '{16,  64,  5, 32,  256};
  localparam int unsigned Widths[Arrays] = '{48, 512, 30, 20, 1024};
  localparam int unsigned Groups[Arrays] = '{ 4,   8,  3,  1,    4};
`endif

  bit done  [Arrays];
  int errors[Arrays];
  int checks[Arrays];

  for (genvar n = 0; n < Arrays; n++) begin : g_array
    tb_ram_bench #(
        .DEPTH (Depths[n]),
        .WIDTH (Widths[n]),
        .GROUPS(Groups[n]),
        .INDEX (n)
    ) bench (
        .clk   (clk),
        .turn  (turn),
        .done  (done[n]),
        .errors(errors[n]),
        .checks(checks[n])
    );
  end

  initial begin
    int seed;
    int total_errors;
    int total_checks;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    turn = -1;
    repeat (4) @(negedge clk);
    for (int n = 0; n < int'(Arrays); n++) begin
      turn = n;
      @(negedge clk);
      while (!done[n]) @(negedge clk);
    end
    total_errors = 0;
    total_checks = 0;
    for (int n = 0; n < int'(Arrays); n++) begin
      total_errors += errors[n];
      total_checks += checks[n];
    end
    if (total_errors != 0 || total_checks == 0) begin
      $display("TEST FAILED: %0d errors in %0d group reads", total_errors, total_checks);
    end else begin
      $display("TEST PASSED: %0d arrays, %0d group reads", Arrays, total_checks);
    end
    $finish;
  end

endmodule
