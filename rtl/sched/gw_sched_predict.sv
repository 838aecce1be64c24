// ============================================================================
// gw_sched_predict.sv : predicted start and finish of admitted jobs
// ============================================================================

module gw_sched_predict
  import gw_pkg::*;
#(
    parameter  int unsigned NUM_UNITS = gw_cfg_pkg::NUM_CORES + 1,
    localparam int unsigned UNIT_W    = $clog2(NUM_UNITS)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [CYCLE_W-1:0] cycle_i,

    // candidate picked for admission
    input  logic                             pick_valid_i,
    input  logic                             pick_two_i,
    input  logic [        1:0][  UNIT_W-1:0] pick_unit_i,
    input  logic [        1:0][CYCLES_W-1:0] pick_cycles_i,
    input  logic [        1:0][CYCLES_W-1:0] pick_single_i,
    input  logic [CYCLE_W-1:0]               pick_deadline_i,
    output logic                             busy_o,

    // decision
    output logic                    commit_valid_o,
    output logic                    commit_late_o,
    output logic                    commit_fixed_o,
    output logic [1:0][CYCLE_W-1:0] commit_start_o,
    output logic [1:0][CYCLE_W-1:0] commit_finish_o,

    // unit timing
    input  logic [NUM_UNITS-1:0]              done_i,
    output logic [NUM_UNITS-1:0]              free_valid_o,
    output logic [NUM_UNITS-1:0][CYCLE_W-1:0] free_time_o,
    output logic [NUM_UNITS-1:0]              hold_o
);

  `include "gw_assert.svh"

  localparam int unsigned OUT_W = 2;
  localparam int unsigned SUM_W = CYCLES_W + 2;
  localparam int unsigned WORST = 0;
  localparam int unsigned SINGLE = 1;
  localparam int unsigned HOLD_LEAD = 8;

  // unit timing
  logic [  CYCLE_W-1:0]               now8_q;
  logic [NUM_UNITS-1:0][ CYCLE_W-1:0] free_time_q;
  logic [NUM_UNITS-1:0][   OUT_W-1:0] outstanding_q;
  logic [NUM_UNITS-1:0]               free_valid;
  logic [NUM_UNITS-1:0]               adaptive_q;
  logic [NUM_UNITS-1:0]               hold_q;
  logic [  CYCLE_W-1:0]               release_q;

  // first stage: picked job
  logic                               pick_q;
  logic                               two_q;
  logic [          1:0][  UNIT_W-1:0] unit_q;
  logic [          1:0][CYCLES_W-1:0] cycles_q;
  logic [          1:0][CYCLES_W-1:0] single_q;
  logic [  CYCLE_W-1:0]               deadline_q;

  // second stage: earliest starts
  logic                               base_valid_q;
  logic                               base_two_q;
  logic                               same_q;
  logic [          1:0][  UNIT_W-1:0] base_unit_q;
  logic [          1:0][ CYCLE_W-1:0] base_q;
  logic                               late_q;
  logic                               fixed_q;
  logic [          1:0]               multi_q;
  logic [    SUM_W-1:0]               first_p4_q;
  logic [    SUM_W-1:0]               second_end_q;
  logic [    SUM_W-1:0]               second_p4_q;
  logic [    SUM_W-1:0]               chain_end_q;
  logic [    SUM_W-1:0]               chain_p4_q;
  logic [ CYCLES_W-1:0]               first_cycles_q;

  logic [          1:0][ CYCLE_W-1:0] base_d;
  logic [          1:0]               use_free;
  logic                               same_d;
  logic [          1:0][CYCLES_W-1:0] first_span_d;
  logic [          1:0][CYCLES_W-1:0] second_span_d;
  logic [          1:0]               late_d;
  logic [          1:0][   SUM_W-1:0] first_p4_d;
  logic [          1:0][   SUM_W-1:0] second_p4_d;
  logic [          1:0][   SUM_W-1:0] chain_end_d;
  logic [          1:0][   SUM_W-1:0] chain_p4_d;
  logic                               fixed_d;
  logic                               choice;
  logic [          1:0][ CYCLE_W-1:0] free_next;
  logic [NUM_UNITS-1:0][   OUT_W-1:0] added;
  logic [NUM_UNITS-1:0]               free_update;
  logic [NUM_UNITS-1:0][ CYCLE_W-1:0] free_time_d;
  logic [NUM_UNITS-1:0]               adaptive_d;
  logic [NUM_UNITS-1:0]               hold_d;

  // --------------------------------------------------------------------------
  // Unit timing
  // --------------------------------------------------------------------------

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      free_valid[u] = (outstanding_q[u] != '0);
    end
  end

  assign free_valid_o = free_valid;
  assign free_time_o  = free_time_q;

  // --------------------------------------------------------------------------
  // Pick register
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= 1'b0;
    end else begin
      pick_q <= pick_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_valid_i) begin
      two_q      <= pick_two_i;
      unit_q     <= pick_unit_i;
      cycles_q   <= pick_cycles_i;
      single_q   <= pick_single_i;
      deadline_q <= pick_deadline_i;
    end
  end

  // --------------------------------------------------------------------------
  // Earliest start
  // --------------------------------------------------------------------------

  // The count is taken as one more than the current cycle plus the latency,
  // so the register holds exactly the current cycle plus ADMIT_LATENCY.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now8_q <= '0;
    end else begin
      now8_q <= cycle_i + CYCLE_W'(ADMIT_LATENCY + 1);
    end
  end

  assign same_d = two_q && (unit_q[0] == unit_q[1]);

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      use_free[k] = free_valid[unit_q[k]] && cycle_after(free_time_q[unit_q[k]], now8_q);
      base_d[k]   = use_free[k] ? free_time_q[unit_q[k]] : now8_q;
    end
  end

  // --------------------------------------------------------------------------
  // Deadline check
  // --------------------------------------------------------------------------

  // Finish less deadline less one, formed from both possible starts at once
  // so the sum does not wait for the start choice. Its sign differs from
  // cycle_after only at a distance of exactly 2^31, which deadlines never
  // reach.
  function automatic logic past(input logic [CYCLE_W-1:0] start, input logic [CYCLE_W-1:0] deadline,
                                input logic chained, input logic [CYCLES_W-1:0] first,
                                input logic [CYCLES_W-1:0] cycles);
    logic [CYCLE_W-1:0] over;
    over = start + (chained ? CYCLE_W'(first) + CYCLE_W'(COST_TURNAROUND) : '0) + CYCLE_W'(cycles) +
           ~deadline;
    return !over[CYCLE_W-1];
  endfunction

  // A decode whose worst case misses the deadline while one attempt at L
  // meets it runs at the fixed list size. Both segments of a pair take the
  // same choice.
  always_comb begin
    for (int v = 0; v < 2; v++) begin
      logic [1:0][CYCLES_W-1:0] span;
      logic [1:0]               late;
      span = (v == WORST) ? cycles_q : single_q;
      for (int k = 0; k < 2; k++) begin
        late[k] = use_free[k] ?
            past(free_time_q[unit_q[k]], deadline_q, (k == 1) && same_d, span[0], span[k]) :
            past(now8_q, deadline_q, (k == 1) && same_d, span[0], span[k]);
      end
      late_d[v]        = late[0] || (two_q && late[1]);
      first_span_d[v]  = span[0];
      second_span_d[v] = span[1];
      first_p4_d[v]    = SUM_W'(span[0]) + SUM_W'(COST_TURNAROUND);
      second_p4_d[v]   = SUM_W'(span[1]) + SUM_W'(COST_TURNAROUND);
      chain_end_d[v]   = SUM_W'(span[0]) + SUM_W'(COST_TURNAROUND) + SUM_W'(span[1]);
      chain_p4_d[v]    = SUM_W'(span[0]) + SUM_W'(2 * COST_TURNAROUND) + SUM_W'(span[1]);
    end
  end

  assign fixed_d = late_d[WORST] && !late_d[SINGLE];
  assign choice  = fixed_d ? 1'(SINGLE) : 1'(WORST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_valid_q <= 1'b0;
    end else begin
      base_valid_q <= pick_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_q) begin
      base_two_q     <= two_q;
      same_q         <= same_d;
      base_unit_q    <= unit_q;
      base_q         <= base_d;
      late_q         <= late_d[SINGLE];
      fixed_q        <= fixed_d;
      multi_q[0]     <= (cycles_q[0] != single_q[0]);
      multi_q[1]     <= (cycles_q[1] != single_q[1]);
      first_cycles_q <= first_span_d[choice];
      first_p4_q     <= first_p4_d[choice];
      second_end_q   <= SUM_W'(second_span_d[choice]);
      second_p4_q    <= second_p4_d[choice];
      chain_end_q    <= chain_end_d[choice];
      chain_p4_q     <= chain_p4_d[choice];
    end
  end

  // --------------------------------------------------------------------------
  // Start and finish
  // --------------------------------------------------------------------------

  // Every add below starts from a registered base, so the stage holds one
  // 32-bit adder level.
  always_comb begin
    commit_start_o[0]  = base_q[0];
    commit_finish_o[0] = base_q[0] + CYCLE_W'(first_cycles_q);
    free_next[0]       = base_q[0] + CYCLE_W'(first_p4_q);
    if (same_q) begin
      commit_start_o[1]  = base_q[0] + CYCLE_W'(first_p4_q);
      commit_finish_o[1] = base_q[0] + CYCLE_W'(chain_end_q);
      free_next[1]       = base_q[0] + CYCLE_W'(chain_p4_q);
    end else begin
      commit_start_o[1]  = base_q[1];
      commit_finish_o[1] = base_q[1] + CYCLE_W'(second_end_q);
      free_next[1]       = base_q[1] + CYCLE_W'(second_p4_q);
    end
  end

  assign commit_valid_o = base_valid_q;
  assign commit_late_o  = late_q;
  assign commit_fixed_o = fixed_q;
  assign busy_o         = pick_q || base_valid_q;

  // --------------------------------------------------------------------------
  // Unit state update
  // --------------------------------------------------------------------------

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      added[u]       = '0;
      free_update[u] = 1'b0;
      free_time_d[u] = free_time_q[u];
      adaptive_d[u]  = adaptive_q[u];
      if (base_valid_q && !commit_late_o) begin
        if (base_unit_q[0] == UNIT_W'(u)) begin
          added[u]       = added[u] + OUT_W'(1);
          free_update[u] = 1'b1;
          free_time_d[u] = free_next[0];
          adaptive_d[u]  = multi_q[0] && !fixed_q;
        end
        if (base_two_q && (base_unit_q[1] == UNIT_W'(u))) begin
          added[u]       = added[u] + OUT_W'(1);
          free_update[u] = 1'b1;
          free_time_d[u] = free_next[1];
          adaptive_d[u]  = multi_q[1] && !fixed_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      free_time_q   <= '0;
      adaptive_q    <= '0;
    end else begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        outstanding_q[u] <= outstanding_q[u] + added[u] - OUT_W'(done_i[u]);
        if (free_update[u]) free_time_q[u] <= free_time_d[u];
      end
      adaptive_q <= adaptive_d;
    end
  end

  // --------------------------------------------------------------------------
  // Admission hold
  // --------------------------------------------------------------------------

  // While the last job admitted on a unit runs several attempts, the next
  // job for that unit waits for its done, which may come well before the
  // worst case. It is let go HOLD_LEAD cycles before a pick would first see
  // the worst-case start, so the wait does not delay its start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= cycle_i + CYCLE_W'(ADMIT_LATENCY + 3 + HOLD_LEAD);
    end
  end

  // A job just admitted ends far beyond the release point, so its hold is
  // set without the compare.
  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (free_update[u]) begin
        hold_d[u] = adaptive_d[u];
      end else begin
        hold_d[u] = adaptive_q[u] && ((outstanding_q[u] - OUT_W'(done_i[u])) != '0) &&
            cycle_after(free_time_q[u], release_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_d;
    end
  end

  assign hold_o = hold_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `GW_ASSERT(predict_one_at_a_time, pick_valid_i |-> !busy_o, clk_i, rst_ni)
  `GW_ASSERT(predict_pick_not_held,
             pick_q |-> (!hold_q[unit_q[0]] && !(two_q && hold_q[unit_q[1]])), clk_i, rst_ni)
  `GW_ASSERT(predict_start_ahead, commit_valid_o |-> cycle_after(commit_start_o[0],
                                                                 cycle_i + CYCLE_W'(2)), clk_i,
             rst_ni)

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit_assert
    `GW_ASSERT(predict_done_outstanding, done_i[u] |-> (outstanding_q[u] != '0), clk_i, rst_ni)
  end

endmodule
