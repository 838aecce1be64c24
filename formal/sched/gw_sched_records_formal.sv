// ============================================================================
// gw_sched_records_formal.sv : proof harness of the result record slots
// ============================================================================

module gw_sched_records_formal
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES   = gw_cfg_pkg::NUM_CORES,
    parameter  int unsigned REJ_CREDITS = 4,
    localparam int unsigned NUM_HALF    = NUM_CORES * HALVES,
    localparam int unsigned NUM_SLOT    = NUM_CORES * JOB_SLOTS + 1,
    localparam int unsigned RES_PTR_W   = $clog2(RES_DEPTH) + 1
) (
    input logic                                        clk,
    input entry_state_e [ POOL_SIZE-1:0]               state,
    input job_t         [ POOL_SIZE-1:0]               job,
    input derived_t     [ POOL_SIZE-1:0]               derived,
    input logic         [ POOL_SIZE-1:0][NUM_SEGS-1:0] bound,
    input binding_t     [ POOL_SIZE-1:0][NUM_SEGS-1:0] binding,
    input status_e      [ POOL_SIZE-1:0]               status,
    input logic         [ POOL_SIZE-1:0]               is_enc,
    input logic         [ POOL_SIZE-1:0]               is_seg,
    input slot_state_e  [  NUM_SLOT-1:0]               slot_state,
    input logic         [  NUM_SLOT-1:0][CYCLES_W-1:0] slot_cycles,
    input logic                                        want_pick,
    input logic         [POOL_IDX_W-1:0]               pick_idx,
    input logic                                        late,
    input logic                                        fixed,
    input logic         [           1:0][ CYCLE_W-1:0] finish,
    input logic                                        want_rej_free,
    input logic                                        res_ready,
    input logic                                        choose,
    input logic                                        choose_lane
);

  localparam int unsigned ENC_SLOT = NUM_CORES * JOB_SLOTS;
  localparam int unsigned IDX_W = RES_PTR_W - 1;
  localparam int unsigned CREDIT_W = $clog2(REJ_CREDITS + 1);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // --------------------------------------------------------------------------
  // Admission as the scheduler makes it
  // --------------------------------------------------------------------------

  // A pick needs two free record slots and a reject credit, and its commit
  // follows two cycles later. No pick is made while one is in flight.
  logic     [ RES_PTR_W-1:0] res_room;
  logic                      rej_room;
  logic                      pick;
  logic                      pick_q;
  logic                      commit_q;
  logic     [POOL_IDX_W-1:0] adm_idx_q;
  logic                      commit_admit;
  logic                      commit_reject;
  logic                      rej_free;
  logic                      rej_pop;
  logic                      res_valid;
  res_job_t                  res_job;

  assign pick = rst_n && want_pick && !pick_q && !commit_q && (res_room >= RES_PTR_W'(2)) && rej_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_q   <= 1'b0;
      commit_q <= 1'b0;
    end else begin
      pick_q   <= pick;
      commit_q <= pick_q;
    end
    if (pick) adm_idx_q <= pick_idx;
  end

  assign commit_admit = commit_q && !late;
  assign commit_reject = commit_q && late;

  // The writer returns a credit only for a reject it holds, and bindings
  // name existing cores, as the binding proof shows.
  assign rej_free = rst_n && want_rej_free && (u_retire.credit_q < CREDIT_W'(REJ_CREDITS));

  always_comb begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      assume (!(is_enc[i] && is_seg[i]));
      for (int s = 0; s < NUM_SEGS; s++) assume (32'(binding[i][s].core) < NUM_CORES);
    end
  end

  gw_sched_retire #(
      .NUM_CORES  (NUM_CORES),
      .REJ_CREDITS(REJ_CREDITS)
  ) u_retire (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .state_i        (state),
      .job_i          (job),
      .derived_i      (derived),
      .bound_i        (bound),
      .bind_i         (binding),
      .status_i       (status),
      .is_enc_i       (is_enc),
      .commit_valid_i (commit_q),
      .commit_late_i  (late),
      .commit_fixed_i (fixed),
      .commit_admit_i (commit_admit),
      .commit_reject_i(commit_reject),
      .commit_enc_i   (is_enc[adm_idx_q]),
      .commit_two_i   (is_seg[adm_idx_q]),
      .adm_idx_i      (adm_idx_q),
      .commit_finish_i(finish),
      .slot_state_i   (slot_state),
      .slot_cycles_i  (slot_cycles),
      .rej_pop_o      (rej_pop),
      .rej_idx_o      (),
      .half_leave_o   (),
      .slot_release_o (),
      .slot_admit_o   (),
      .enc_release_o  (),
      .pool_release_o (),
      .res_room_o     (res_room),
      .rej_room_o     (rej_room),
      .rej_free_i     (rej_free),
      .res_job_valid_o(res_valid),
      .res_job_ready_i(res_ready),
      .res_job_o      (res_job)
  );

  // --------------------------------------------------------------------------
  // Watched record
  // --------------------------------------------------------------------------

  // One pushed record, picked freely, is followed to the head of the queue.
  logic     [          1:0] push;
  res_job_t [          1:0] push_data;
  logic                     pop;
  logic     [RES_PTR_W-1:0] wr;
  logic     [RES_PTR_W-1:0] rd;
  logic     [RES_PTR_W-1:0] count;
  logic                     watch_q;
  logic     [RES_PTR_W-1:0] watch_ptr_q;
  res_job_t                 watch_data_q;
  logic                     watch_take;
  logic                     watch_leave;

  assign push        = u_retire.res_push;
  assign push_data   = u_retire.res_push_data;
  assign pop         = res_valid && res_ready;
  assign wr          = u_retire.u_records.wr_q;
  assign rd          = u_retire.u_records.rd_q;
  assign count       = wr - rd;
  assign watch_take  = rst_n && !watch_q && choose && push[choose_lane];
  assign watch_leave = watch_q && pop && (rd == watch_ptr_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= 1'b0;
    end else begin
      if (watch_take) begin
        watch_q      <= 1'b1;
        watch_ptr_q  <= wr + RES_PTR_W'(choose_lane);
        watch_data_q <= push_data[choose_lane];
      end
      if (watch_leave) watch_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic [RES_PTR_W-1:0] watch_age;

  assign watch_age = watch_ptr_q - rd;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // the records never exceed RES_DEPTH and the room follows the count
      assert (count <= RES_PTR_W'(RES_DEPTH));
      assert (res_room == RES_PTR_W'(RES_DEPTH) - count);
      assert (32'(count) + 32'(push[0]) + 32'(push[1]) <= RES_DEPTH + 32'(pop));
      assert (!push[1] || push[0]);
      assert (res_valid == (count != '0));

      // an admission in flight keeps the two record slots it reserved
      if (pick_q || commit_q) assert (res_room >= RES_PTR_W'(2));
      assert (!(pick_q && commit_q));

      // reject credits are held and returned once each
      assert (u_retire.credit_q <= CREDIT_W'(REJ_CREDITS));
      if (rej_pop || commit_reject) assert (u_retire.credit_q != '0);
      if (rej_pop) assert (!commit_q && (res_room >= RES_PTR_W'(3)));

      // a record names an existing core
      for (int k = 0; k < 2; k++) begin
        if (push[k] && (push_data[k].kind == RES_ADMIT_CORE))
          assert (32'(push_data[k].core) < NUM_CORES);
      end

      // the watched record stays in the queue until it leaves at its turn, once
      if (watch_q) begin
        assert (watch_age < count);
        assert (u_retire.u_records.fifo_q[watch_ptr_q[IDX_W-1:0]] == watch_data_q);
        if (pop && (rd == watch_ptr_q)) assert (res_job == watch_data_q);
      end
    end
  end

  // every given-back segment frees its own slot and half, and nothing else
  always_ff @(posedge clk) begin
    if (rst_n && (rej_pop || commit_reject) && !is_enc[rej_pop?u_retire.rej_idx : adm_idx_q]) begin
      for (int s = 0; s < NUM_SEGS; s++) begin
        logic [POOL_IDX_W-1:0] idx;
        idx = rej_pop ? u_retire.rej_idx : adm_idx_q;
        if (bound[idx][s]) begin
          assert (u_retire.slot_release_o[{binding[idx][s].core, binding[idx][s].slot}]);
          assert (u_retire.half_leave_o[{binding[idx][s].core, binding[idx][s].half}] != '0);
        end
      end
      assert (!u_retire.slot_release_o[ENC_SLOT]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (count == RES_PTR_W'(RES_DEPTH));
      cover (watch_leave && (watch_data_q.kind == RES_ADMIT_CORE) && (32'(watch_data_q.core) == NUM_CORES - 1));
    end
  end

endmodule
