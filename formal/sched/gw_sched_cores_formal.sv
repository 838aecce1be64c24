// ============================================================================
// gw_sched_cores_formal.sv : proof harness of the per-core start queues
// ============================================================================

module gw_sched_cores_formal
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    localparam int unsigned NUM_HALF  = NUM_CORES * HALVES
) (
    input logic                                  clk,
    input logic        [            CYCLE_W-1:0] cycle_count,
    input ctrl_t                                 ctrl,
    input logic                                  desc_valid,
    input desc_entry_t                           desc,
    input tag_state_t  [           NUM_TAGS-1:0] tag_state,
    input logic                                  rec_req_ready,
    input logic                                  rec_done_valid,
    input rec_done_t                             rec_done,
    input logic                                  con_req_ready,
    input logic                                  con_done_valid,
    input con_done_t                             con_done,
    input logic        [          NUM_CORES-1:0] core_done,
    input logic        [          NUM_CORES-1:0] core_slot_free,
    input logic        [          NUM_CORES-1:0] core_slot_free_idx,
    input logic                                  enc_job_ready,
    input logic                                  enc_loaded,
    input logic                                  enc_done,
    input logic                                  enc_idle,
    input logic                                  res_job_ready,
    input logic                                  res_rej_free,
    input logic        [NUM_CORES*JOB_SLOTS-1:0] res_ctx_free,
    input logic                                  res_enc_free
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  gw_sched #(
      .NUM_CORES(NUM_CORES)
  ) u_sched (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cycle_count_i       (cycle_count),
      .ctrl_i              (ctrl),
      .desc_valid_i        (desc_valid),
      .desc_ready_o        (),
      .desc_i              (desc),
      .pool_credit_o       (),
      .pool_count_o        (),
      .tag_state_i         (tag_state),
      .tag_readers_o       (),
      .rec_req_valid_o     (),
      .rec_req_ready_i     (rec_req_ready),
      .rec_req_o           (),
      .rec_done_valid_i    (rec_done_valid),
      .rec_done_i          (rec_done),
      .con_req_valid_o     (),
      .con_req_ready_i     (con_req_ready),
      .con_req_o           (),
      .con_done_valid_i    (con_done_valid),
      .con_done_i          (con_done),
      .core_start_o        (),
      .core_job_o          (),
      .core_done_i         (core_done),
      .core_slot_free_i    (core_slot_free),
      .core_slot_free_idx_i(core_slot_free_idx),
      .enc_job_valid_o     (),
      .enc_job_ready_i     (enc_job_ready),
      .enc_job_o           (),
      .enc_loaded_i        (enc_loaded),
      .enc_start_o         (),
      .enc_drop_o          (),
      .enc_done_i          (enc_done),
      .enc_idle_i          (enc_idle),
      .res_job_valid_o     (),
      .res_job_ready_i     (res_job_ready),
      .res_job_o           (),
      .res_rej_free_i      (res_rej_free),
      .res_ctx_free_i      (res_ctx_free),
      .res_enc_free_i      (res_enc_free)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic                           admit;
  logic                           two;
  logic     [POOL_IDX_W-1:0]      idx;
  binding_t [  NUM_SEGS-1:0]      seg;
  logic     [ NUM_CORES-1:0][1:0] push;

  assign admit = u_sched.commit_admit && !u_sched.commit_enc;
  assign two   = u_sched.commit_two;
  assign idx   = u_sched.adm_idx_q;
  assign seg   = u_sched.bind_q[idx];
  assign push  = u_sched.queue_push;

  // Bindings are written only from the dispatch binding of a grant, which
  // the binding proof keeps below NUM_CORES, so every held binding is
  // assumed to name an existing core.
  always_comb begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      for (int s = 0; s < NUM_SEGS; s++) assume (32'(u_sched.bind_q[i][s].core) < NUM_CORES);
    end
  end

  always_comb begin
    if (rst_n) begin
      // an admission pushes each segment once, into the queue of its own core
      if (!admit) begin
        assert (push == '0);
      end else if (!two || (seg[0].core != seg[1].core)) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          assert (push[c] == {1'b0, (seg[0].core == CORE_W'(c)) || (two && (seg[1].core == CORE_W'(c)))});
        end
      end else begin
        for (int c = 0; c < NUM_CORES; c++)
        assert (push[c] == ((seg[0].core == CORE_W'(c)) ? 2'b11 : 2'b00));
      end

      // the pushed entry carries its segment's start, half and slot
      for (int s = 0; s < NUM_SEGS; s++) begin
        logic lane;
        lane = (s == 1) && two && (seg[0].core == seg[1].core);
        if (admit && ((s == 0) || two) && (32'(seg[s].core) < NUM_CORES)) begin
          assert (u_sched.queue_push_start[seg[s].core][lane] == u_sched.commit_start[s]);
          assert (u_sched.queue_push_data[seg[s].core][lane][0] == seg[s].half);
          assert (u_sched.queue_push_data[seg[s].core][lane][$bits(core_job_t)] == seg[s].slot);
        end
      end

      // a pick holds two records and the result context of every segment
      for (int i = 0; i < POOL_SIZE; i++) begin
        if (u_sched.grant_adm[i]) begin
          assert (32'(u_sched.res_room) >= 2);
          if (u_sched.is_enc[i]) begin
            assert (res_enc_free);
          end else begin
            for (int s = 0; s < NUM_SEGS; s++) begin
              if ((s == 0) || u_sched.is_seg[i]) begin
                assert (32'({u_sched.bind_q[i][s].core, u_sched.bind_q[i][s].slot}) <
                        NUM_CORES * JOB_SLOTS);
                assert (res_ctx_free[{u_sched.bind_q[i][s].core, u_sched.bind_q[i][s].slot}]);
              end
            end
          end
        end
      end

      // a finished job gives back exactly one half of its own core
      for (int c = 0; c < NUM_CORES; c++) begin
        assert (u_sched.half_leave_core[c*HALVES+:HALVES] ==
                (core_done[c] ? HALVES'(1) << u_sched.queue_done_data[c][0] : '0));
      end
    end
  end

endmodule
