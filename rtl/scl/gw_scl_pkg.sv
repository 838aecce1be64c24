// ============================================================================
// gw_scl_pkg.sv : SCL datapath operation types
// ============================================================================

package gw_scl_pkg;

  localparam int unsigned NODE_W = $clog2(gw_pkg::NMAX) + 1;

  // ---------------------------------------------------------------------------
  // Walker operations
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    OP_F     = 3'd0,
    OP_G     = 3'd1,
    OP_LEAF  = 3'd2,
    OP_RATE0 = 3'd3,
    OP_REP   = 3'd4,
    OP_RATE1 = 3'd5,
    OP_END   = 3'd6,
    OP_SPC   = 3'd7
  } op_kind_e;

  // F and G carry the stage they read, node operations the stage of the node
  typedef struct packed {
    op_kind_e                  kind;
    gw_pkg::leaf_e             leaf_type;
    logic                      leaf_value;
    logic [gw_pkg::NLOG_W-1:0] stage;
    logic [NODE_W-1:0]         node;
    logic [gw_pkg::LEAF_W-1:0] leaf;
  } op_t;

endpackage
