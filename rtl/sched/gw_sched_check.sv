// ============================================================================
// gw_sched_check.sv : tag, deadline and half checks per entry
// ============================================================================

module gw_sched_check
  import gw_pkg::*;
  import gw_sched_pkg::*;
#(
    parameter  int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    localparam int unsigned NUM_HALF  = NUM_CORES * HALVES,
    localparam int unsigned HALF_W    = $clog2(NUM_HALF)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [CYCLE_W-1:0] cycle_i,

    // pool entries
    input entry_state_e [POOL_SIZE-1:0]               state_i,
    input job_t         [POOL_SIZE-1:0]               job_i,
    input derived_t     [POOL_SIZE-1:0]               derived_i,
    input logic         [POOL_SIZE-1:0][NUM_SEGS-1:0] bound_i,
    input binding_t     [POOL_SIZE-1:0][NUM_SEGS-1:0] bind_i,

    // tags and halves
    input  tag_state_t  [NUM_TAGS-1:0]      tag_state_i,
    input  half_state_e [NUM_HALF-1:0]      half_state_i,
    output logic        [NUM_TAGS-1:0][4:0] tag_readers_o,

    // new descriptor
    input logic        accept_i,
    input desc_entry_t desc_i,

    // results
    output logic    [POOL_SIZE-1:0] is_enc_o,
    output logic    [POOL_SIZE-1:0] is_seg_o,
    output logic    [POOL_SIZE-1:0] tag_ready_o,
    output logic    [POOL_SIZE-1:0] tag_reject_o,
    output logic    [POOL_SIZE-1:0] reject_now_o,
    output status_e [POOL_SIZE-1:0] reject_status_o
);

  `include "gw_assert.svh"

  typedef logic [POOL_SIZE-1:0] pool_vec_t;

  pool_vec_t                                 is_enc;
  pool_vec_t                                 is_seg;
  pool_vec_t                                 tag_ready;
  pool_vec_t                                 tag_reject;
  pool_vec_t                                 expired;
  pool_vec_t                                 gen_same;
  pool_vec_t                                 half_error;
  pool_vec_t                                 recovered;
  pool_vec_t                                 reject_now;
  status_e    [POOL_SIZE-1:0]                reject_status;
  logic       [POOL_SIZE-1:0][TAG_GEN_W-1:0] gen_diff;
  logic       [  POOL_SIZE:0]                reader;
  logic       [  POOL_SIZE:0][          3:0] reader_tag;
  logic       [ NUM_TAGS-1:0][          4:0] readers_q;
  logic       [ NUM_TAGS-1:0][          4:0] readers_d;
  tag_state_t [ NUM_TAGS-1:0]                tag_state_q;

  // The intake's tag state is taken into flops first, so every check below
  // works from the state of the previous cycle. The intake's settle time
  // after a segment covers this cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_state_q <= '0;
    end else begin
      tag_state_q <= tag_state_i;
    end
  end

  // ==========================================================================
  // Tag, deadline and half checks
  // ==========================================================================

  always_comb begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      tag_state_t tag;
      logic       bound_all;
      logic       tag_wait;

      tag = tag_state_q[job_i[i].tag];
      is_enc[i] = is_encode(job_i[i].job_type);
      is_seg[i] = derived_i[i].params.segmented && !is_enc[i];
      gen_diff[i] = job_i[i].tag_gen - tag.gen;
      gen_same[i] = (job_i[i].tag_gen == tag.gen);
      tag_wait = job_i[i].tag_en && !is_enc[i];

      // signed distance to the tag's generation
      tag_reject[i] = tag_wait && (tag.error || gen_diff[i][TAG_GEN_W-1] ||
                                   ((gen_diff[i] == '0) && tag.writing));
      tag_ready[i] = !tag_wait || (gen_same[i] && tag.armed && !tag.writing && !tag.error);

      expired[i] = !cycle_after(derived_i[i].limit, cycle_i);

      // An encode job sets bound[0] without writing a binding, so the entry
      // still names the half of an earlier job, or half 0 of core 0 after
      // reset. The half check skips encode jobs because their bound bit
      // carries no binding.
      half_error[i] = 1'b0;
      recovered[i] = 1'b1;
      for (int s = 0; s < NUM_SEGS; s++) begin
        half_state_e state;
        state = half_state_i[HALF_W'({bind_i[i][s].core, bind_i[i][s].half})];
        if (bound_i[i][s] && !is_enc[i] && (state == HALF_ERROR)) half_error[i] = 1'b1;
        if ((s == 0 || is_seg[i]) && !(bound_i[i][s] && (state == HALF_FULL || state == HALF_ERROR))) begin
          recovered[i] = 1'b0;
        end
      end

      // A bound job is a reader until its halves are loaded, so its tag
      // cannot move on under it and is no longer checked.
      bound_all        = (state_i[i] == ENT_BOUND);
      reject_now[i]    = 1'b0;
      reject_status[i] = ST_DEADLINE;
      if ((state_i[i] == ENT_WAIT) || bound_all) begin
        if (half_error[i]) begin
          reject_now[i]    = 1'b1;
          reject_status[i] = ST_LLR_FETCH;
        end else if (!bound_all && tag_reject[i]) begin
          reject_now[i]    = 1'b1;
          reject_status[i] = ST_LLR_TAG;
        end else if (expired[i]) begin
          reject_now[i]    = 1'b1;
          reject_status[i] = ST_DEADLINE;
        end
      end
    end
  end

  assign is_enc_o        = is_enc;
  assign is_seg_o        = is_seg;
  assign tag_ready_o     = tag_ready;
  assign tag_reject_o    = tag_reject;
  assign reject_now_o    = reject_now;
  assign reject_status_o = reject_status;

  // ==========================================================================
  // Tag readers
  // ==========================================================================

  // Counting the descriptor in its cycle of entry makes the register show
  // it by the time the entry can be selected.
  always_comb begin
    for (int i = 0; i < POOL_SIZE; i++) begin
      reader[i] = (state_i[i] inside {ENT_NEW, ENT_WAIT, ENT_BOUND}) && job_i[i].tag_en && !is_enc[i] &&
          gen_same[i] && !recovered[i];
      reader_tag[i] = job_i[i].tag;
    end
    reader[POOL_SIZE] = accept_i && desc_i.desc.tag_en && !is_encode(desc_i.desc.job_type) &&
        (desc_i.desc.tag_gen == tag_state_q[desc_i.desc.tag].gen);
    reader_tag[POOL_SIZE] = desc_i.desc.tag;
  end

  // The counts are adder trees rather than one running sum, which would
  // chain seventeen increments per tag.
  function automatic logic [4:0] count_ones(input logic [POOL_SIZE:0] bits);
    logic [4:0] level[POOL_SIZE+1];
    for (int i = 0; i <= POOL_SIZE; i++) level[i] = 5'(bits[i]);
    for (int step = 1; step <= POOL_SIZE; step = step * 2) begin
      for (int i = 0; i + step <= POOL_SIZE; i = i + 2 * step) level[i] = level[i] + level[i+step];
    end
    return level[0];
  endfunction

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic [POOL_SIZE:0] hit;
      for (int i = 0; i <= POOL_SIZE; i++) hit[i] = reader[i] && (reader_tag[i] == 4'(t));
      readers_d[t] = count_ones(hit);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readers_q <= '0;
    end else begin
      readers_q <= readers_d;
    end
  end

  assign tag_readers_o = readers_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `GW_ASSERT(check_enc_not_seg, (is_enc & is_seg) == '0, clk_i, rst_ni)
  `GW_ASSERT(check_ready_not_reject, (tag_ready & tag_reject) == '0, clk_i, rst_ni)

  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag_assert
    `GW_ASSERT(check_readers_bound, readers_q[t] <= 5'(POOL_SIZE), clk_i, rst_ni)
  end

  // The intake lets a segment open over a descriptor that entered the pool
  // in the cycle before. It relies on the entry's three cycles in ENT_NEW
  // for the writing flag to reach these checks before the job is selected.
  for (genvar i = 0; i < POOL_SIZE; i++) begin : g_entry_assert
    `GW_ASSERT(check_new_two_back, (state_i[i] == ENT_WAIT) |-> ($past(state_i[i], 2) != ENT_FREE),
               clk_i, rst_ni)
    `GW_ASSERT(check_new_three_back,
               (state_i[i] == ENT_WAIT) |-> ($past(state_i[i], 3) != ENT_FREE), clk_i, rst_ni)
  end

endmodule
