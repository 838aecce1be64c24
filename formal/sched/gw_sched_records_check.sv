// ============================================================================
// gw_sched_records_check.sv : result record slot and credit checker
// ============================================================================

module gw_sched_records_check
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES   = gw_cfg_pkg::NUM_CORES,
    parameter  int unsigned REJ_CREDITS = 4,
    localparam int unsigned NUM_HALF    = NUM_CORES * HALVES,
    localparam int unsigned NUM_SLOT    = NUM_CORES * JOB_SLOTS + 1,
    localparam int unsigned RES_PTR_W   = $clog2(RES_DEPTH) + 1,
    localparam int unsigned CREDIT_W    = $clog2(REJ_CREDITS + 1)
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic     [           1:0]               push_i,
    input res_job_t [           1:0]               push_data_i,
    input logic     [ RES_PTR_W-1:0]               room_i,
    input logic                                    res_valid_i,
    input logic                                    res_ready_i,
    input res_job_t                                res_job_i,
    input logic     [  CREDIT_W-1:0]               credit_i,
    input logic                                    rej_free_i,
    input logic                                    rej_pop_i,
    input logic     [POOL_IDX_W-1:0]               rej_idx_i,
    input logic                                    commit_valid_i,
    input logic                                    commit_reject_i,
    input logic     [POOL_IDX_W-1:0]               adm_idx_i,
    input logic     [ POOL_SIZE-1:0]               is_enc_i,
    input logic     [ POOL_SIZE-1:0][NUM_SEGS-1:0] bound_i,
    input binding_t [ POOL_SIZE-1:0][NUM_SEGS-1:0] bind_i,
    input logic     [  NUM_SLOT-1:0]               slot_release_i,
    input logic     [  NUM_HALF-1:0][         1:0] half_leave_i
);

  localparam int unsigned ENC_SLOT = NUM_CORES * JOB_SLOTS;

  // The reference holds four times the depth, so that an overfilled queue
  // shows up as a count mismatch instead of wrapping the reference.
  localparam int unsigned REF_W = RES_PTR_W + 2;
  localparam int unsigned REF = 1 << REF_W;

  // --------------------------------------------------------------------------
  // Reference queue
  // --------------------------------------------------------------------------

  res_job_t [  REF-1:0] record_q;
  logic     [REF_W-1:0] wr_q;
  logic     [REF_W-1:0] rd_q;
  logic     [REF_W-1:0] held;
  logic                 pop;

  assign held = wr_q - rd_q;
  assign pop  = res_valid_i && res_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
    end else begin
      wr_q <= wr_q + REF_W'(push_i[0]) + REF_W'(push_i[1]);
      if (pop) rd_q <= rd_q + REF_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i[0]) record_q[wr_q] <= push_data_i[0];
    if (push_i[1]) record_q[wr_q+REF_W'(push_i[0])] <= push_data_i[1];
  end

  // give-back of a rejected or late job
  logic                  give_back;
  logic [POOL_IDX_W-1:0] back_idx;
  logic                  back_ok;
  logic                  core_ok;

  assign give_back = rej_pop_i || commit_reject_i;
  assign back_idx  = rej_pop_i ? rej_idx_i : adm_idx_i;

  always_comb begin
    core_ok = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if (push_i[k] && (push_data_i[k].kind == RES_ADMIT_CORE))
        core_ok = core_ok && (32'(push_data_i[k].core) < NUM_CORES);
    end

    back_ok = !slot_release_i[ENC_SLOT];
    for (int s = 0; s < NUM_SEGS; s++) begin
      if (bound_i[back_idx][s]) begin
        back_ok = back_ok && slot_release_i[{bind_i[back_idx][s].core, bind_i[back_idx][s].slot}] &&
                  (half_leave_i[{bind_i[back_idx][s].core, bind_i[back_idx][s].half}] != '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  records_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (held <= REF_W'(RES_DEPTH)) && (REF_W'(room_i) == REF_W'(RES_DEPTH) - held) && (res_valid_i == (held != '0)))
  else $error("%m: %0d records held, room %0d", held, room_i);
  records_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> (res_job_i == record_q[rd_q]))
  else $error("%m: record leaves out of order, twice or changed");
  records_lanes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i[1] |-> push_i[0])
  else $error("%m: second record lane without the first");
  records_commit_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_i |-> (room_i >= RES_PTR_W'(2)))
  else $error("%m: admission committed without its two reserved records");
  records_reject_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rej_pop_i |-> (!commit_valid_i && (room_i >= RES_PTR_W'(3))))
  else $error("%m: rejection pushed into the room reserved for an admission");
  records_core_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_ok)
  else $error("%m: admission record for a core at or above NUM_CORES");
  records_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (credit_i <= CREDIT_W'(REJ_CREDITS)) && (!give_back || (credit_i != '0)) &&
    (!rej_free_i || (credit_i < CREDIT_W'(REJ_CREDITS))))
  else $error("%m: reject credit taken at zero or returned above %0d", REJ_CREDITS);
  records_give_back_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (give_back && !is_enc_i[back_idx]) |-> back_ok)
  else $error("%m: given-back job keeps a slot or half");

endmodule
