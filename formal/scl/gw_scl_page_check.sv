// ============================================================================
// gw_scl_page_check.sv : LLR page pointer lineage checker
// ============================================================================

module gw_scl_page_check
  import gw_pkg::*;
#(
    parameter int unsigned LMAX       = gw_cfg_pkg::LMAX,
    parameter int unsigned STAGES     = 9,
    parameter int unsigned PAGE_W     = 3,
    parameter bit          READS      = 1'b1,
    parameter bit          PTR_ASSUME = 1'b0
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       start_i,
    input logic  [  LMAX-1:0]                         live_i,
    input logic                                       surv_valid_i,
    input surv_t [  LMAX-1:0]                         surv_i,
    input logic  [  LMAX-1:0][STAGES-1:0][PAGE_W-1:0] ptr_i,
    input logic                                       own_valid_i,
    input logic  [NLOG_W-1:0]                         own_stage_i,
    input logic                                       wr_valid_i,
    input logic  [NLOG_W-1:0]                         wr_stage_i,
    input logic                                       ram_rd_valid_i,
    input logic  [NLOG_W-1:0]                         ram_rd_stage_i,
    input logic                                       reg_rd_valid_i,
    input logic  [NLOG_W-1:0]                         reg_rd_stage_i,
    input logic                                       node_rd_valid_i,
    input logic  [NLOG_W-1:0]                         node_rd_stage_i
);

  // --------------------------------------------------------------------------
  // Lineage of every page
  // --------------------------------------------------------------------------

  // held_q[s][p][t] is set while the path in slot s descends from the path
  // that wrote page p of stage t in this job. A stage write gives every page
  // to its own slot, and a fork hands each slot the lineage of its parent.
  logic [LMAX-1:0][LMAX-1:0][STAGES-1:0] held_q;
  logic [LMAX-1:0][LMAX-1:0][STAGES-1:0] written;
  logic [LMAX-1:0][LMAX-1:0][STAGES-1:0] held_d;

  always_comb begin
    written = held_q;
    if (wr_valid_i && (32'(wr_stage_i) < STAGES)) begin
      for (int unsigned s = 0; s < LMAX; s++) begin
        for (int unsigned p = 0; p < LMAX; p++) begin
          written[s][p][wr_stage_i] = (s == p);
        end
      end
    end

    held_d = written;
    if (surv_valid_i) begin
      for (int unsigned s = 0; s < LMAX; s++) begin
        held_d[s] = written[surv_i[s].parent];
      end
    end
    if (start_i) held_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  // A stage is complete once written in the job, and pending from the reset
  // of its pointers to its first write when the two fall in separate cycles.
  logic [STAGES-1:0] done_q;
  logic [STAGES-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q    <= '0;
      pending_q <= '0;
    end else begin
      for (int unsigned t = 0; t < STAGES; t++) begin
        if (wr_valid_i && (wr_stage_i == NLOG_W'(t))) begin
          done_q[t]    <= !start_i;
          pending_q[t] <= 1'b0;
        end else if (own_valid_i && (own_stage_i == NLOG_W'(t))) begin
          pending_q[t] <= 1'b1;
          if (start_i) done_q[t] <= 1'b0;
        end else if (start_i) begin
          done_q[t]    <= 1'b0;
          pending_q[t] <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------

  logic ram_ok;
  logic reg_ok;
  logic node_ok;

  function automatic logic live(input logic [NLOG_W-1:0] stage);
    logic ok;
    ok = 32'(stage) < STAGES;
    for (int unsigned s = 0; s < LMAX; s++) begin
      if (ok && live_i[s] && !held_q[s][ptr_i[s][stage]][stage]) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic own(input logic [NLOG_W-1:0] stage);
    logic ok;
    ok = 32'(stage) < STAGES;
    for (int unsigned s = 0; s < LMAX; s++) begin
      if (ok && live_i[s] && !held_q[s][s][stage]) ok = 1'b0;
    end
    return ok;
  endfunction

  // Every complete stage that is not pending names a page of the lineage.
  // Slots at or above the list size keep their pointers and are not checked.
  logic ptr_ok;

  always_comb begin
    ptr_ok = 1'b1;
    for (int unsigned t = 0; t < STAGES; t++) begin
      for (int unsigned s = 0; s < LMAX; s++) begin
        if (live_i[s] && done_q[t] && !pending_q[t] && !held_q[s][ptr_i[s][t]][t]) ptr_ok = 1'b0;
      end
    end
  end

  assign ram_ok  = !ram_rd_valid_i || live(ram_rd_stage_i);
  assign reg_ok  = !reg_rd_valid_i || live(reg_rd_stage_i);
  assign node_ok = !node_rd_valid_i || own(node_rd_stage_i);

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

`ifdef FORMAL
  // PTR_ASSUME takes the pointer property as proven, for the walk proofs.
  if (PTR_ASSUME) begin : g_ptr_assumed
    always_comb begin
      if (rst_ni) assume (ptr_ok);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (!PTR_ASSUME) page_ptr_live : assert (ptr_ok);
      if (READS) begin
        page_ram_live : assert (ram_ok);
        page_reg_live : assert (reg_ok);
        page_node_own : assert (node_ok);
      end
    end
  end
`else
  page_ptr_live_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ptr_ok)
  else $error("%m: pointer of a complete stage names a page outside the slot's lineage");
  page_ram_live_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_ok)
  else $error("%m: memory stage read through a page outside the slot's lineage");
  page_reg_live_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_ok)
  else $error("%m: register stage read through a page outside the slot's lineage");
  page_node_own_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) node_ok)
  else $error("%m: node read of a page not written along the slot's lineage");
`endif

endmodule
