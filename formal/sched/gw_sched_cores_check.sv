// ============================================================================
// gw_sched_cores_check.sv : per-core queue push and half return checker
// ============================================================================

module gw_sched_cores_check
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    localparam int unsigned NUM_HALF  = NUM_CORES * HALVES,
    localparam int unsigned QUEUE_W   = $bits(core_job_t) + 1
) (
    input logic                                                              clk_i,
    input logic                                                              rst_ni,
    input entry_state_e [          POOL_SIZE-1:0]                            state_i,
    input logic         [          POOL_SIZE-1:0][NUM_SEGS-1:0]              bound_i,
    input binding_t     [          POOL_SIZE-1:0][NUM_SEGS-1:0]              bind_i,
    input logic         [          POOL_SIZE-1:0]                            is_enc_i,
    input logic                                                              commit_admit_i,
    input logic                                                              commit_enc_i,
    input logic                                                              commit_two_i,
    input logic         [         POOL_IDX_W-1:0]                            adm_idx_i,
    input logic         [                    1:0][ CYCLE_W-1:0]              commit_start_i,
    input logic         [          NUM_CORES-1:0][         1:0]              push_i,
    input logic         [          NUM_CORES-1:0][         1:0][CYCLE_W-1:0] push_start_i,
    input logic         [          NUM_CORES-1:0][         1:0][QUEUE_W-1:0] push_data_i,
    input logic         [          NUM_CORES-1:0]                            core_done_i,
    input logic         [          NUM_CORES-1:0][ QUEUE_W-1:0]              done_data_i,
    input logic         [           NUM_HALF-1:0]                            leave_core_i,
    input logic         [          POOL_SIZE-1:0]                            grant_adm_i,
    input logic         [          POOL_SIZE-1:0]                            is_seg_i,
    input logic         [                    3:0]                            res_room_i,
    input logic         [NUM_CORES*JOB_SLOTS-1:0]                            res_ctx_free_i,
    input logic                                                              res_enc_free_i
);

  logic                          admit;
  binding_t [ NUM_SEGS-1:0]      seg;
  logic     [NUM_CORES-1:0][1:0] expect_push;
  logic                          bound_ok;
  logic                          data_ok;
  logic                          leave_ok;
  logic                          pick_ok;

  assign admit = commit_admit_i && !commit_enc_i;
  assign seg   = bind_i[adm_idx_i];

  always_comb begin
    bound_ok = 1'b1;
    for (int i = 0; i < POOL_SIZE; i++) begin
      for (int s = 0; s < NUM_SEGS; s++) begin
        if ((state_i[i] != ENT_FREE) && bound_i[i][s] && !is_enc_i[i]) begin
          bound_ok = bound_ok && (32'(bind_i[i][s].core) < NUM_CORES);
        end
      end
    end

    // the second segment takes lane 1 only behind the first on the same core
    for (int c = 0; c < NUM_CORES; c++) begin
      expect_push[c] = '0;
      if (admit) begin
        if (commit_two_i && (seg[0].core == seg[1].core)) begin
          expect_push[c] = (seg[0].core == CORE_W'(c)) ? 2'b11 : 2'b00;
        end else begin
          expect_push[c][0] = (seg[0].core == CORE_W'(c)) || (commit_two_i && (seg[1].core == CORE_W'(c)));
        end
      end
    end

    data_ok = 1'b1;
    for (int s = 0; s < NUM_SEGS; s++) begin
      logic lane;
      lane = (s == 1) && commit_two_i && (seg[0].core == seg[1].core);
      if (admit && ((s == 0) || commit_two_i) && (32'(seg[s].core) < NUM_CORES)) begin
        data_ok = data_ok && (push_start_i[seg[s].core][lane] == commit_start_i[s]) &&
                  (push_data_i[seg[s].core][lane][0] == seg[s].half) &&
                  (push_data_i[seg[s].core][lane][QUEUE_W-1] == seg[s].slot);
      end
    end

    pick_ok = 1'b1;
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (grant_adm_i[i]) begin
        pick_ok = pick_ok && (res_room_i >= 4'(2)) && (!is_enc_i[i] || res_enc_free_i);
        for (int s = 0; s < NUM_SEGS; s++) begin
          if (!is_enc_i[i] && ((s == 0) || is_seg_i[i])) begin
            pick_ok = pick_ok && (32'({bind_i[i][s].core, bind_i[i][s].slot}) < NUM_CORES * JOB_SLOTS) &&
                      res_ctx_free_i[{bind_i[i][s].core, bind_i[i][s].slot}];
          end
        end
      end
    end

    leave_ok = 1'b1;
    for (int c = 0; c < NUM_CORES; c++) begin
      leave_ok = leave_ok && (leave_core_i[c*HALVES+:HALVES] ==
                              (core_done_i[c] ? HALVES'(1) << done_data_i[c][0] : HALVES'(0)));
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  cores_bound_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bound_ok)
  else $error("%m: bound decode segment names a core at or above NUM_CORES");
  cores_push_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i == expect_push)
  else $error("%m: admission pushed to the wrong core queues");
  cores_push_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_ok)
  else $error("%m: queue entry differs from its segment's start, half or slot");
  cores_pick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_ok)
  else $error("%m: admission picked without two records or a free result context");
  cores_leave_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_ok)
  else $error("%m: finished job gives back a half other than its own");

endmodule
