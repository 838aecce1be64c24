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

  logic             fork_event;
  logic             fork1_q;
  logic             fork2_q;
  logic             fork3_q;
  logic  [     3:0] list_q;
  logic  [LMAX-1:0] live1_q;
  logic  [LMAX-1:0] live2_q;
  logic  [LMAX-1:0] live3_q;
  logic  [     3:0] list1_q;
  logic  [     3:0] list2_q;
  logic  [     3:0] list3_q;
  surv_t [LMAX-1:0] surv3_q;

  assign fork_event = evt_valid_i && (evt_i.kind == DEC_FORK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fork1_q <= 1'b0;
      fork2_q <= 1'b0;
      fork3_q <= 1'b0;
      list_q  <= 4'd1;
    end else begin
      fork1_q <= fork_event;
      fork2_q <= fork1_q;
      fork3_q <= fork2_q;
      if (start_i) list_q <= job_i.list_size;
    end
  end

  // candidate metrics as the path manager forms them
  logic [2*LMAX-1:0][PM_W-1:0] cand_pm;
  logic [2*LMAX-1:0][PM_W-1:0] cand1_q;
  logic [2*LMAX-1:0][PM_W-1:0] cand2_q;
  logic [2*LMAX-1:0][PM_W-1:0] cand3_q;

  always_comb begin
    for (int unsigned p = 0; p < LMAX; p++) begin
      cand_pm[2*p]   = saturated_sum(pm_o[p], pen0_i[p]);
      cand_pm[2*p+1] = saturated_sum(pm_o[p], pen1_i[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fork_event) begin
      live1_q <= ~inf_o;
      list1_q <= list_q;
      cand1_q <= cand_pm;
    end
    if (fork1_q) begin
      live2_q <= live1_q;
      list2_q <= list1_q;
      cand2_q <= cand1_q;
    end
    if (fork2_q) begin
      live3_q <= live2_q;
      list3_q <= list2_q;
      cand3_q <= cand2_q;
      surv3_q <= surv_o;
    end
  end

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
    finite_expected = count_finite(~live3_q) << 1;
    if (finite_expected > CountW'(list3_q)) finite_expected = CountW'(list3_q);

    map_once_ok = 1'b1;
    for (int unsigned r = 0; r < LMAX; r++) begin
      if (4'(r) < list2_q) begin
        if (4'(surv_o[r].parent) >= list2_q) map_once_ok = 1'b0;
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
      if (!inf_o[r] && !live3_q[surv3_q[r].parent]) parent_live_ok = 1'b0;
      // a packed survivor entry {parent, bit} is its candidate index
      if (!inf_o[r] && (pm_o[r] != cand3_q[surv3_q[r]] - cand3_q[surv3_q[0]])) metric_ok = 1'b0;
      if ((r + 1 < LMAX) && !inf_o[(r+1)%LMAX] && (pm_o[r] > pm_o[(r+1)%LMAX])) sorted_ok = 1'b0;
    end

    finite_count_ok = (finite_after == finite_expected);
    norm_ok         = (pm_o[0] == '0) && !inf_o[0];

    inf_order_ok    = !inf_o[0];
    inf_list_ok     = 1'b1;
    for (int unsigned r = 0; r < LMAX; r++) begin
      if ((r + 1 < LMAX) && inf_o[r] && !inf_o[(r+1)%LMAX]) inf_order_ok = 1'b0;
      if ((4'(r) >= list_q) && !inf_o[r]) inf_list_ok = 1'b0;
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
      path_fork_latency : assert (surv_valid_o == fork2_q);
      if (SLOTS) begin
        path_map_once : assert (!surv_valid_o || map_once_ok);
        path_parent_live : assert (!fork3_q || parent_live_ok);
        path_finite_count : assert (!fork3_q || finite_count_ok);
        path_inf_order : assert (inf_order_ok);
        path_inf_list : assert (inf_list_ok);
      end
      if (METRIC) begin
        path_norm_zero : assert (!fork3_q || norm_ok);
        path_sorted : assert (!fork3_q || sorted_ok);
        path_metric : assert (!fork3_q || metric_ok);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (fork3_q && (list3_q > 4'd1) && (finite_after == CountW'(list3_q)));
      cover (fork3_q && (surv3_q[0].parent != '0));
    end
  end
`else
  path_fork_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fork_event |-> ##2 surv_valid_o)
  else $error("%m: survivor map not two cycles after its fork");
  path_fork_spurious_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) surv_valid_o |-> fork2_q)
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
