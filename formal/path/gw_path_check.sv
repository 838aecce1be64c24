// ============================================================================
// gw_path_check.sv : survivor map and slot invariant checker
// ============================================================================

module gw_path_check
  import gw_pkg::*;
#(
    parameter int unsigned LMAX   = gw_cfg_pkg::LMAX,
    parameter bit          SLOTS  = 1'b1,
    parameter bit          METRIC = 1'b1
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           start_i,
    input core_job_t                      job_i,
    input logic                           evt_valid_i,
    input dec_evt_t                       evt_i,
    input logic      [LMAX-1:0][PM_W-1:0] pen0_i,
    input logic      [LMAX-1:0][PM_W-1:0] pen1_i,
    input logic                           surv_valid_o,
    input surv_t     [LMAX-1:0]           surv_o,
    input logic      [LMAX-1:0][PM_W-1:0] pm_o,
    input logic      [LMAX-1:0]           inf_o
);

  localparam int unsigned SlotW = $clog2(LMAX);
  localparam int unsigned CountW = SlotW + 2;
  localparam int unsigned Depth = COST_FORK;
  localparam int unsigned MapAge = COST_FORK - 2;
  localparam int unsigned After = COST_FORK - 1;

  function automatic logic [CountW-1:0] count_finite(input logic [LMAX-1:0] infinite);
    logic [CountW-1:0] count;
    count = '0;
    for (int unsigned p = 0; p < LMAX; p++) begin
      count = count + CountW'(!infinite[p]);
    end
    return count;
  endfunction

  function automatic logic [PM_W-1:0] saturated_sum(input logic [PM_W-1:0] a,
                                                    input logic [PM_W-1:0] b);
    logic [PM_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[PM_W] ? PM_W'(PM_MAX) : sum[PM_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Fork history
  // --------------------------------------------------------------------------

  // Entry k describes the fork of k + 1 cycles before. The survivor map of a
  // fork comes with entry MapAge, and the slot state after it with entry After.
  logic                                     fork_event;
  logic  [ Depth-1:0]                       fork_q;
  logic  [LIST_W-1:0]                       list_q;
  logic  [ Depth-1:0][  LMAX-1:0]           live_q;
  logic  [ Depth-1:0][LIST_W-1:0]           list_hist_q;
  logic  [ Depth-1:0][2*LMAX-1:0][PM_W-1:0] cand_q;
  surv_t [  LMAX-1:0]                       surv_after_q;

  assign fork_event = evt_valid_i && (evt_i.kind == DEC_FORK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fork_q <= '0;
      list_q <= LIST_W'(1);
    end else begin
      fork_q <= {fork_q[Depth-2:0], fork_event};
      if (start_i) list_q <= job_i.list_size;
    end
  end

  // candidate metrics as the path manager forms them
  logic [2*LMAX-1:0][PM_W-1:0] cand_pm;

  always_comb begin
    for (int unsigned p = 0; p < LMAX; p++) begin
      cand_pm[2*p]   = saturated_sum(pm_o[p], pen0_i[p]);
      cand_pm[2*p+1] = saturated_sum(pm_o[p], pen1_i[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fork_event) begin
      live_q[0]      <= ~inf_o;
      list_hist_q[0] <= list_q;
      cand_q[0]      <= cand_pm;
    end
    for (int unsigned k = 1; k < Depth; k++) begin
      if (fork_q[k-1]) begin
        live_q[k]      <= live_q[k-1];
        list_hist_q[k] <= list_hist_q[k-1];
        cand_q[k]      <= cand_q[k-1];
      end
    end
    if (fork_q[MapAge]) surv_after_q <= surv_o;
  end

  // fork whose survivor map is out now, and fork whose slot state is out now
  logic                        map_fork;
  logic [LIST_W-1:0]           map_list;
  logic                        after_fork;
  logic [LIST_W-1:0]           after_list;
  logic [  LMAX-1:0]           after_live;
  logic [2*LMAX-1:0][PM_W-1:0] after_cand;

  assign map_fork   = fork_q[MapAge];
  assign map_list   = list_hist_q[MapAge];
  assign after_fork = fork_q[After];
  assign after_list = list_hist_q[After];
  assign after_live = live_q[After];
  assign after_cand = cand_q[After];

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  logic [CountW-1:0] finite_after;
  logic [CountW-1:0] finite_expected;
  logic              map_once_ok;
  logic              parent_live_ok;
  logic              finite_count_ok;
  logic              sorted_ok;
  logic              metric_ok;
  logic              norm_ok;
  logic              inf_order_ok;
  logic              inf_list_ok;

  always_comb begin
    finite_after    = count_finite(inf_o);
    finite_expected = count_finite(~after_live) << 1;
    if (finite_expected > CountW'(after_list)) finite_expected = CountW'(after_list);

    map_once_ok = 1'b1;
    for (int unsigned r = 0; r < LMAX; r++) begin
      if (LIST_W'(r) < map_list) begin
        if (LIST_W'(surv_o[r].parent) >= map_list) map_once_ok = 1'b0;
      end else if ((32'(surv_o[r].parent) != r) || surv_o[r].bit_value) begin
        map_once_ok = 1'b0;
      end
      for (int unsigned s = r + 1; s < LMAX; s++) begin
        if (surv_o[r] == surv_o[s]) map_once_ok = 1'b0;
      end
    end

    parent_live_ok = 1'b1;
    sorted_ok      = 1'b1;
    metric_ok      = 1'b1;
    for (int unsigned r = 0; r < LMAX; r++) begin
      if (!inf_o[r] && !after_live[surv_after_q[r].parent]) parent_live_ok = 1'b0;
      // a packed survivor entry {parent, bit} is its candidate index
      if (!inf_o[r] && (pm_o[r] != after_cand[surv_after_q[r]] - after_cand[surv_after_q[0]])) begin
        metric_ok = 1'b0;
      end
      if ((r + 1 < LMAX) && !inf_o[(r+1)%LMAX] && (pm_o[r] > pm_o[(r+1)%LMAX])) sorted_ok = 1'b0;
    end

    finite_count_ok = (finite_after == finite_expected);
    norm_ok         = (pm_o[0] == '0) && !inf_o[0];

    inf_order_ok    = !inf_o[0];
    inf_list_ok     = 1'b1;
    for (int unsigned r = 0; r < LMAX; r++) begin
      if ((r + 1 < LMAX) && inf_o[r] && !inf_o[(r+1)%LMAX]) inf_order_ok = 1'b0;
      if ((LIST_W'(r) >= list_q) && !inf_o[r]) inf_list_ok = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

`ifdef FORMAL
  // SLOTS and METRIC select the slot and metric properties, so that a proof
  // can leave the metric datapath out of its cone.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      path_fork_latency : assert (surv_valid_o == map_fork);
      if (SLOTS) begin
        path_map_once : assert (!surv_valid_o || map_once_ok);
        path_parent_live : assert (!after_fork || parent_live_ok);
        path_finite_count : assert (!after_fork || finite_count_ok);
        path_inf_order : assert (inf_order_ok);
        path_inf_list : assert (inf_list_ok);
      end
      if (METRIC) begin
        path_norm_zero : assert (!after_fork || norm_ok);
        path_sorted : assert (!after_fork || sorted_ok);
        path_metric : assert (!after_fork || metric_ok);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (after_fork && (after_list > LIST_W'(1)) && (finite_after == CountW'(after_list)));
      cover (after_fork && (surv_after_q[0].parent != '0));
    end
  end
`else
  path_fork_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fork_event |-> ##(COST_FORK-1) surv_valid_o)
  else $error("%m: survivor map not COST_FORK - 1 cycles after its fork");
  path_fork_spurious_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) surv_valid_o |-> map_fork)
  else $error("%m: survivor map without a fork");
  path_map_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) surv_valid_o |-> map_once_ok)
  else $error("%m: survivor map repeats a candidate or moves an idle slot");
  path_parent_live_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) surv_valid_o |=> parent_live_ok)
  else $error("%m: finite slot descends from an infinite parent");
  path_finite_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) surv_valid_o |=> finite_count_ok)
  else $error("%m: wrong number of finite slots after a fork");
  path_norm_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) surv_valid_o |=> norm_ok)
  else $error("%m: slot 0 not finite with metric 0 after a fork");
  path_metric_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) surv_valid_o |=> metric_ok)
  else $error("%m: metric after a fork is not its candidate metric less the best");
  path_sorted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) surv_valid_o |=> sorted_ok)
  else $error("%m: finite metrics out of slot order after a fork");
  path_inf_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inf_order_ok)
  else $error("%m: infinite slot below a finite one");
  path_inf_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inf_list_ok)
  else $error("%m: slot beyond the list size is finite");
`endif

endmodule
