// ============================================================================
// gw_result_pkg.sv : result writer task format
// ============================================================================

package gw_result_pkg;

  import gw_pkg::*;

  // results in flight between task start and completion entry
  localparam int unsigned RES_LIVE = RES_SLOTS;

  // one record, its payload plan and its completion entry
  typedef struct packed {
    record_t        record;
    cpl_t           cpl;
    logic           has_payload;
    logic           segmented;
    logic           filler;
    logic [A_W-1:0] a_seg;
    logic [A_W-1:0] a_len;
    logic [CORE_W-1:0] src1_core;
    logic           src1_slot;
    logic [CORE_W-1:0] src2_core;
    logic           src2_slot;
  } res_task_t;

endpackage
