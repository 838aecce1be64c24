// ============================================================================
// tb_core_gates.sv : clock gate activity and idle slot checks for tb_core
// ============================================================================

package tb_core_gates_pkg;

  int     gates;
  longint bits;
  longint gated_bit_cycles;
  longint clocked_bit_cycles;
  longint idle_enabled_bit_cycles;
  int     force_misses;
  int     clk_on_run;
  int     idle_run;

  // idle slots of the running attempt, written by tb_core_slot_check
  logic   [gw_cfg_pkg::LMAX-1:0] idle_slots;
  int unsigned                   check_cycle;
  logic                          columns_checked;
  logic                          columns_held;
  int                            column_memories;
  longint                        column_enables;
  int                            column_errors;

endpackage

// ----------------------------------------------------------------------------
// One probe per gw_clk_gate
// ----------------------------------------------------------------------------

module tb_core_gate_probe #(
    parameter int unsigned BITS = 1
) (
    input logic clk_i,
    input logic en_i,
    input logic force_i
);

  import tb_core_gates_pkg::*;

  initial begin
    gates++;
    bits += BITS;
  end

  // clk_on_i passes one boundary register, so three cycles of margin suffice
  always @(posedge clk_i) begin
    if (en_i || force_i) begin
      clocked_bit_cycles += BITS;
    end else begin
      gated_bit_cycles += BITS;
    end
    if (idle_run >= 8 && en_i) idle_enabled_bit_cycles += BITS;
    if (clk_on_run >= 3 && force_i !== 1'b1) begin
      if (force_misses < 5) $display("%%Error: %m has force_i low with clk_on_i high at %0t", $time);
      force_misses++;
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Idle slot check
// ----------------------------------------------------------------------------

module tb_core_slot_check
  import gw_cfg_pkg::*;
  import gw_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clk_on,
    input logic                 start,
    input core_job_t            job,
    input logic                 done,
    input int                   attempt_cycles,
    input logic                 attempt_start,
    input logic      [LMAX-1:0] path_slot_en,
    input logic      [LMAX-1:0] path_ustage_en,
    input logic      [LMAX-1:0] select_syn_en
);

  import tb_core_gates_pkg::*;

  // The attempts of a job are planned from the job word driven by tb_core and
  // the attempt length D of the model, one start every D + 4 cycles until
  // done. The core's attempt starts are only compared with the plan, so a
  // plan that drifts fails instead of passing.
  int unsigned job_list;
  int unsigned attempt_list;
  bit          adaptive;
  bit          starting;
  int          until_restart;
  logic  [1:0] hold_q;
  int unsigned cycle;
  longint      idle_slot_cycles;
  longint      live_enables;
  int          slot_errors;
  int          plan_errors;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_list      <= 0;
      attempt_list  <= 0;
      adaptive      <= 1'b0;
      starting      <= 1'b0;
      until_restart <= 0;
      hold_q        <= '0;
    end else begin
      hold_q   <= {hold_q[0], clk_on};
      starting <= 1'b0;
      if (start) begin
        starting      <= 1'b1;
        job_list      <= 32'(job.list_size);
        adaptive      <= (job.first_list != '0);
        attempt_list  <= (job.first_list != '0) ? 32'(job.first_list) : 32'(job.list_size);
        until_restart <= 0;
      end else if (starting) begin
        if (adaptive && (attempt_list < job_list)) begin
          until_restart <= attempt_cycles + int'(COST_TURNAROUND) - 1;
        end
      end else if (done) begin
        until_restart <= 0;
      end else if (until_restart == 1) begin
        starting      <= 1'b1;
        attempt_list  <= (2 * attempt_list < job_list) ? 2 * attempt_list : job_list;
        until_restart <= 0;
      end else if (until_restart > 1) begin
        until_restart <= until_restart - 1;
      end
    end
  end

  // Every attempt start writes all slots, so its cycle is not checked.
  // CTRL bit 5 enters the gates as force_i and never as en_i, so it allows
  // no enable here. The column enables take it through two registers.
  always_comb begin
    for (int unsigned slot = 0; slot < LMAX; slot++) begin
      idle_slots[slot] = (slot >= attempt_list);
    end
    columns_checked = rst_n && !starting;
    columns_held    = hold_q[1];
    check_cycle     = cycle;
  end

  always @(posedge clk) begin
    logic [LMAX-1:0] path_idle;
    logic [LMAX-1:0] ustage_idle;
    logic [LMAX-1:0] select_idle;
    cycle <= cycle + 1;
    if (rst_n) begin
      live_enables += $countones((path_slot_en | path_ustage_en | select_syn_en) &
                                 ~idle_slots);
    end
    if (rst_n && (attempt_start !== starting)) begin
      if (plan_errors < 10) begin
        $display("%%Error: cycle %0d: core attempt start %b, planned %b", cycle, attempt_start,
                 starting);
      end
      plan_errors++;
    end
    if (rst_n && !starting) begin
      idle_slot_cycles += $countones(idle_slots);
      path_idle   = path_slot_en & idle_slots;
      ustage_idle = path_ustage_en & idle_slots;
      select_idle = select_syn_en & idle_slots;
      if ((path_idle | ustage_idle | select_idle) != '0) begin
        if (slot_errors < 10) begin
          $display("%%Error: cycle %0d list %0d: idle slot enables, gw_path %b %b, gw_select %b",
                   cycle, attempt_list, path_idle, ustage_idle, select_idle);
        end
        slot_errors++;
      end
    end
  end

  final begin
    $display("idle slots: %0d slot cycles checked in gw_path and gw_select", idle_slot_cycles);
    if (LMAX * LANES * LLR_W > RAM_COL_W) begin
      $display("idle slots: %0d stage memories with %0d column enables checked", column_memories,
               column_enables);
      if (column_memories == 0) begin
        $display("%%Error: no stage memory with column groups, so the column check did not run");
      end
    end else begin
      $display("idle slots: one stage memory column holds every slot, so no column is checked");
    end
    if (live_enables == 0) begin
      $display("%%Error: no enable of gw_path or gw_select seen, so the slot check did not run");
    end
    if (plan_errors != 0) begin
      $display("%%Error: %0d cycles with the core's attempt start off the plan", plan_errors);
    end
    if (slot_errors != 0) begin
      $display("%%Error: %0d cycles with a gate enable of an idle slot in gw_path or gw_select",
               slot_errors);
    end
    if (column_errors != 0) begin
      $display("%%Error: %0d column enables of idle slots in the stage memories", column_errors);
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Stage memory columns
// ----------------------------------------------------------------------------

// Only the stage memories of gw_scl_sram split their word into column
// groups, so a gw_ram_1p with one group is not checked.
module tb_core_column_probe #(
    parameter int unsigned GROUPS = 1
) (
    input logic              clk_i,
    input logic              req_i,
    input logic [GROUPS-1:0] group_en_i
);

  import tb_core_gates_pkg::*;

  localparam int unsigned ColumnSlots = gw_cfg_pkg::LMAX / GROUPS;

  if (GROUPS > 1) begin : g_columns
    initial column_memories++;

    always @(posedge clk_i) begin
      if (columns_checked && req_i) begin
        for (int unsigned column = 0; column < GROUPS; column++) begin
          if (group_en_i[column]) begin
            column_enables++;
            if ((&idle_slots[column*ColumnSlots+:ColumnSlots]) && !columns_held) begin
              if (column_errors < 10) begin
                $display("%%Error: cycle %0d: %m enables column %0d of idle slots", check_cycle,
                         column);
              end
              column_errors++;
            end
          end
        end
      end
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Summary
// ----------------------------------------------------------------------------

module tb_core_gate_report (
    input logic clk,
    input logic rst_n,
    input logic clk_on,
    input logic start,
    input logic busy
);

  import tb_core_gates_pkg::*;

  always @(posedge clk) begin
    clk_on_run <= (clk_on && rst_n) ? clk_on_run + 1 : 0;
    idle_run   <= (!busy && !start) ? idle_run + 1 : 0;
  end

  final begin
    real share;
    share = 0.0;
    if (gated_bit_cycles + clocked_bit_cycles > 0) begin
      share = 100.0 * real'(gated_bit_cycles) / real'(gated_bit_cycles + clocked_bit_cycles);
    end
    $display("clock gates: %0d gates over %0d register bits, %.1f %% of bit cycles gated", gates, bits,
             share);
    $display("clock gates: %0d bit cycles enabled with the core idle for 8 cycles or more",
             idle_enabled_bit_cycles);
    if (force_misses != 0) begin
      $display("%%Error: %0d gate cycles with force_i low while clk_on_i was high", force_misses);
    end
  end

endmodule

bind gw_clk_gate tb_core_gate_probe #(.BITS(BITS)) gate_probe (
    .clk_i  (clk_i),
    .en_i   (en_i),
    .force_i(force_i)
);

bind tb_core tb_core_gate_report gate_report (
    .clk   (clk),
    .rst_n (rst_n),
    .clk_on(clk_on),
    .start (start),
    .busy  (busy)
);

bind gw_ram_1p tb_core_column_probe #(.GROUPS(GROUPS)) column_probe (
    .clk_i     (clk_i),
    .req_i     (req_i),
    .group_en_i(group_en_i)
);

bind tb_core tb_core_slot_check slot_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .clk_on        (clk_on),
    .start         (start),
    .job           (job),
    .done          (done),
    .attempt_cycles(attempt_cycles),
    .attempt_start (dut.attempt_start),
    .path_slot_en  (dut.u_path.slot_gate_en),
    .path_ustage_en(dut.u_path.ustage_gate_en),
    .select_syn_en (dut.u_select.syn_gate_en)
);
