// ============================================================================
// gw_sched_pkg.sv : scheduler types and selection helpers
// ============================================================================

package gw_sched_pkg;

  import gw_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned POOL_IDX_W = $clog2(POOL_SIZE);
  localparam int unsigned SHARER_W = POOL_IDX_W + 2;
  localparam int unsigned NUM_SEGS = 2;
  localparam int unsigned RES_DEPTH = RES_SLOTS;

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------

  typedef enum logic [2:0] {
    ENT_FREE   = 3'd0,
    ENT_NEW    = 3'd1,
    ENT_WAIT   = 3'd2,
    ENT_BOUND  = 3'd3,
    ENT_ADMIT  = 3'd4,
    ENT_REJECT = 3'd5
  } entry_state_e;

  typedef enum logic [1:0] {
    HALF_FREE    = 2'd0,
    HALF_LOADING = 2'd1,
    HALF_FULL    = 2'd2,
    HALF_ERROR   = 2'd3
  } half_state_e;

  typedef enum logic [2:0] {
    SLOT_FREE     = 3'd0,
    SLOT_ALLOC    = 3'd1,
    SLOT_BUILDING = 3'd2,
    SLOT_BUILT    = 3'd3,
    SLOT_ADMITTED = 3'd4,
    SLOT_ORPHAN   = 3'd5
  } slot_state_e;

  // --------------------------------------------------------------------------
  // Pool entry contents
  // --------------------------------------------------------------------------

  // descriptor fields kept while a job waits
  typedef struct packed {
    logic [1:0]                      ring;
    logic [RING_IDX_W-1:0]           index;
    job_type_e                       job_type;
    logic [3:0]                      list_size;
    logic [3:0]                      first_list;
    logic                            tag_en;
    logic [3:0]                      tag;
    logic [TAG_GEN_W-1:0]            tag_gen;
    logic [2:0]                      llr_shift;
    logic [A_W-1:0]                  a_len;
    logic [E_W-1:0]                  e_len;
    logic [JOB_ID_W-1:0]             job_id;
    logic [2:0]                      rnti_count;
    logic [NUM_RNTI-1:0][RNTI_W-1:0] rnti;
    logic [CYCLE_W-1:0]              deadline;
    logic [ADDR_W-1:0]               in_addr;
    logic [ADDR_W-1:0]               result_addr;
    logic [ADDR_W-1:0]               out_addr;
    logic [KNOWN_W-1:0]              known_mask;
    logic [KNOWN_W-1:0]              known_value;
  } job_t;

  // values derived by the entry pipeline
  typedef struct packed {
    code_params_t         params;
    logic [ATTEMPT_W-1:0] attempts;
    logic [CYCLES_W-1:0]  cost;
    logic [CYCLE_W-1:0]   limit;
    logic [ADDR_W-1:0]    seg2_addr;
  } derived_t;

  // recovery key of one segment
  typedef struct packed {
    logic [ADDR_W-1:0]    llr_addr;
    logic                 tag_en;
    logic [3:0]           tag;
    logic [TAG_GEN_W-1:0] tag_gen;
    logic [E_W-1:0]       e_len;
    logic [NLOG_W-1:0]    n_log2;
    rm_mode_e             rm_mode;
    logic                 ibil;
    logic [2:0]           llr_shift;
  } rec_key_t;

  // binding of one decode segment
  typedef struct packed {
    logic [CORE_W-1:0] core;
    logic              half;
    logic              slot;
  } binding_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function automatic job_t job_from_desc(input desc_entry_t entry);
    job_t job;
    job.ring        = entry.ring;
    job.index       = entry.index;
    job.job_type    = entry.desc.job_type;
    job.list_size   = entry.desc.list_size;
    job.first_list  = entry.desc.first_list;
    job.tag_en      = entry.desc.tag_en;
    job.tag         = entry.desc.tag;
    job.tag_gen     = entry.desc.tag_gen;
    job.llr_shift   = entry.desc.llr_shift;
    job.a_len       = entry.desc.a_len;
    job.e_len       = entry.desc.e_len;
    job.job_id      = entry.desc.job_id;
    job.rnti_count  = entry.desc.rnti_count;
    job.rnti[0]     = entry.desc.rnti0;
    job.rnti[1]     = entry.desc.rnti1;
    job.rnti[2]     = entry.desc.rnti2;
    job.rnti[3]     = entry.desc.rnti3;
    job.deadline    = entry.desc.deadline;
    job.in_addr     = entry.desc.in_addr;
    job.result_addr = entry.desc.result_addr;
    job.out_addr    = entry.desc.out_addr;
    job.known_mask  = entry.desc.known_mask;
    job.known_value = entry.desc.known_value;
    return job;
  endfunction

  // Rebuilds a desc_t so that the shared field checks see the same inputs
  // as on entry. Reserved fields read as zero.
  function automatic desc_t desc_from_job(input job_t job);
    desc_t desc;
    desc             = '0;
    desc.job_type    = job.job_type;
    desc.list_size   = job.list_size;
    desc.first_list  = job.first_list;
    desc.tag_en      = job.tag_en;
    desc.tag         = job.tag;
    desc.tag_gen     = job.tag_gen;
    desc.llr_shift   = job.llr_shift;
    desc.a_len       = job.a_len;
    desc.e_len       = job.e_len;
    desc.job_id      = job.job_id;
    desc.rnti_count  = job.rnti_count;
    desc.rnti0       = job.rnti[0];
    desc.rnti1       = job.rnti[1];
    desc.rnti2       = job.rnti[2];
    desc.rnti3       = job.rnti[3];
    desc.deadline    = job.deadline;
    desc.in_addr     = job.in_addr;
    desc.result_addr = job.result_addr;
    desc.out_addr    = job.out_addr;
    desc.known_mask  = job.known_mask;
    desc.known_value = job.known_value;
    return desc;
  endfunction

  function automatic rec_key_t make_key(input job_t job, input derived_t derived, input logic seg2);
    rec_key_t key;
    key.llr_addr  = seg2 ? derived.seg2_addr : job.in_addr;
    key.tag_en    = job.tag_en;
    key.tag       = job.tag_en ? job.tag : '0;
    key.tag_gen   = job.tag_en ? job.tag_gen : '0;
    key.e_len     = derived.params.e_seg;
    key.n_log2    = derived.params.n_log2;
    key.rm_mode   = derived.params.rm_mode;
    key.ibil      = derived.params.uplink;
    key.llr_shift = job.llr_shift;
    return key;
  endfunction

  // One-hot winner among candidates: precedes[i][j] is set when entry i
  // goes ahead of entry j. Entries that are not candidates never block.
  function automatic logic [POOL_SIZE-1:0] pick_first(
      input logic [POOL_SIZE-1:0] candidates, input logic [POOL_SIZE-1:0][POOL_SIZE-1:0] precedes);
    logic [POOL_SIZE-1:0] grant;
    for (int i = 0; i < POOL_SIZE; i++) begin
      grant[i] = candidates[i];
      for (int j = 0; j < POOL_SIZE; j++) begin
        if ((j != i) && candidates[j] && !precedes[i][j]) grant[i] = 1'b0;
      end
    end
    return grant;
  endfunction

  function automatic logic [POOL_IDX_W-1:0] onehot_index(input logic [POOL_SIZE-1:0] onehot);
    logic [POOL_IDX_W-1:0] index;
    index = '0;
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (onehot[i]) index = index | POOL_IDX_W'(i);
    end
    return index;
  endfunction

  // lowest set bit as a one-hot vector
  function automatic logic [POOL_SIZE-1:0] lowest_set(input logic [POOL_SIZE-1:0] request);
    return request & (~request + POOL_SIZE'(1));
  endfunction

endpackage
