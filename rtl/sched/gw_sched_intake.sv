// ============================================================================
// gw_sched_intake.sv : code parameters and bounds of new descriptors
// ============================================================================

module gw_sched_intake
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter int unsigned LANES = gw_cfg_pkg::LANES
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [   CYCLE_W-1:0] cycle_i,
    input logic                  accept_i,
    input logic [POOL_IDX_W-1:0] accept_idx_i,
    input job_t                  accept_job_i,

    // order insertion, one cycle after entry
    output logic                  insert_o,
    output logic [POOL_IDX_W-1:0] insert_idx_o,
    output job_t                  insert_job_o,

    // entry write, three cycles after entry
    output logic                      write_o,
    output logic     [POOL_IDX_W-1:0] write_idx_o,
    output logic                      write_ok_o,
    output derived_t                  write_derived_o
);

  `include "gw_assert.svh"

  logic                          p1_valid_q;
  logic         [POOL_IDX_W-1:0] p1_idx_q;
  job_t                          p1_job_q;
  logic                          p2_valid_q;
  logic         [POOL_IDX_W-1:0] p2_idx_q;
  job_t                          p2_job_q;
  code_params_t                  p2_params_q;
  logic                          p3_valid_q;
  logic         [POOL_IDX_W-1:0] p3_idx_q;
  code_params_t                  p3_params_q;
  logic                          p3_ok_q;
  logic         [  CYCLES_W-1:0] p3_cost_q;
  logic         [ ATTEMPT_W-1:0] p3_attempts_q;
  logic         [   CYCLE_W-1:0] p3_deadline_q;
  logic         [   CYCLE_W-1:0] p3_dl_m8_q;
  logic         [    ADDR_W-1:0] p3_seg2_addr_q;
  logic         [  CYCLES_W-1:0] cost;
  logic         [   CYCLE_W-1:0] ahead;
  logic         [ ATTEMPT_W-1:0] attempts;

  // --------------------------------------------------------------------------
  // Stages
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= accept_i;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
    end
  end

  always_comb begin
    if (is_encode(p2_job_q.job_type)) cost = enc_cycles(p2_params_q);
    else cost = min_decode_cycles(p2_params_q.n_log2, LANES);
  end

  // Encode jobs ignore the first list size. An INVALID one is rejected
  // before admission, so its count is never used.
  always_comb begin
    if (is_encode(p2_job_q.job_type)) attempts = ATTEMPT_W'(1);
    else attempts = attempt_count(LIST_W'(p2_job_q.first_list), list_size_of(p2_job_q.list_size));
  end

  // stage 1 code parameters, stage 2 field checks and cost
  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      p1_idx_q <= accept_idx_i;
      p1_job_q <= accept_job_i;
    end
    if (p1_valid_q) begin
      p2_idx_q    <= p1_idx_q;
      p2_job_q    <= p1_job_q;
      p2_params_q <= code_params(p1_job_q.job_type, p1_job_q.a_len, p1_job_q.e_len);
    end
    if (p2_valid_q) begin
      p3_idx_q       <= p2_idx_q;
      p3_params_q    <= p2_params_q;
      p3_ok_q        <= desc_fields_ok(desc_from_job(p2_job_q), p2_params_q);
      p3_cost_q      <= cost;
      p3_attempts_q  <= attempts;
      p3_deadline_q  <= p2_job_q.deadline;
      p3_dl_m8_q     <= p2_job_q.deadline - CYCLE_W'(ADMIT_LATENCY);
      p3_seg2_addr_q <= p2_job_q.in_addr + ADDR_W'(p2_params_q.e_seg);
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign insert_o     = p1_valid_q;
  assign insert_idx_o = p1_idx_q;
  assign insert_job_o = p1_job_q;

  // A deadline 2^30 to 2^31 - 1 cycles ahead is out of range. One in the
  // past is not, it expires through the deadline check instead.
  assign ahead        = p3_deadline_q - cycle_i;
  assign write_o      = p3_valid_q;
  assign write_idx_o  = p3_idx_q;
  assign write_ok_o   = p3_ok_q && (ahead[CYCLE_W-1:CYCLE_W-2] != 2'b01);

  // Storing the deadline less the admission latency and the shortest run
  // turns the per-cycle check into one compare against the count.
  always_comb begin
    write_derived_o.params    = p3_params_q;
    write_derived_o.attempts  = p3_attempts_q;
    write_derived_o.cost      = p3_cost_q;
    write_derived_o.limit     = p3_dl_m8_q - CYCLE_W'(p3_cost_q);
    write_derived_o.seg2_addr = p3_seg2_addr_q;
  end

  `GW_ASSERT_KNOWN(intake_write_known, write_o, clk_i, rst_ni)

  // Descriptors are not checked against NMAX_DEC, so it must hold the largest
  // code of every enabled decode type.
  localparam int unsigned DecNeed = gw_cfg_pkg::DEC_TYPES[2] ? 1024 :
                                    (gw_cfg_pkg::DEC_TYPES[1:0] != '0) ? 512 : 32;
  if (gw_cfg_pkg::NMAX_DEC < DecNeed) begin : g_param_check
    $error("gw_sched_intake: NMAX_DEC must hold every enabled decode type");
  end

endmodule
