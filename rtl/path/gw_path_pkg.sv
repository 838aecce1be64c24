// ============================================================================
// gw_path_pkg.sv : path memory and selection types
// ============================================================================

package gw_path_pkg;

  import gw_cfg_pkg::*;
  import gw_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned SLOT_W = LIST_SLOT_W;
  localparam int unsigned PATH_W = (LMAX > 1) ? $clog2(LMAX) : 1;
  localparam int unsigned CAND_N = 2 * LMAX;
  localparam int unsigned CAND_W = $clog2(CAND_N);
  localparam int unsigned NODE_LEAVES = 64;
  localparam int unsigned NODE_IDX_W = $clog2(NODE_LEAVES);
  localparam int unsigned PC_W = 5;
  localparam int unsigned CRC_W = DEC_CRC_W;

  // one path-memory row per decision node, at most one per decided bit
  localparam int unsigned ROWS = NMAX_DEC;
  localparam int unsigned ROW_AW = $clog2(ROWS);

  // Rate-1 u bits, eight per slot per word, at most one word per four leaves
  localparam int unsigned UWORD_BITS = 8;
  localparam int unsigned UWORDS = NMAX_DEC / 4;
  localparam int unsigned UWORD_AW = $clog2(UWORDS);

  // information table as stored, four entries per word
  localparam int unsigned INFO_WORDS = NMAX_DEC / INFO_PER_WR;
  localparam int unsigned INFO_AW = $clog2(INFO_WORDS);
  localparam int unsigned DEC_BITS_W = $clog2(NMAX_DEC) + 1;

  // payload buffer, a_seg is always below K and so below NMAX_DEC
  localparam int unsigned PAY_BITS = NMAX_DEC;
  localparam int unsigned PAY_BEATS = PAY_BITS / MEM_DATA_W;
  localparam int unsigned BEAT_W = $clog2(PAY_BEATS);

  localparam logic [GAP_W-1:0] GAP_NONE = GAP_W'(32767);

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic                        rate1;
    logic                        spc;
    logic [2:0]                  stage;
    logic [UWORD_AW-1:0]         ubase;
    logic [LMAX-1:0][SLOT_W-1:0] parent;
    logic [LMAX-1:0]             ubit;
  } path_row_t;

  typedef logic [LMAX-1:0][UWORD_BITS-1:0] path_uword_t;

  typedef struct packed {
    logic             payload;
    logic [A_W:0]     payload_idx;
    logic [CRC_W-1:0] column;
  } info_t;

  typedef info_t [INFO_PER_WR-1:0] info_word_t;

  // selection outcome handed to the traceback
  typedef struct packed {
    logic                   slot;
    status_e                status;
    logic [1:0]             rnti_idx;
    logic [PM_ABS_W-1:0]    metric;
    logic [GAP_W-1:0]       gap;
    logic [A_W-1:0]         a_seg;
    logic [LIST_W-1:0]      list_used;
    logic [SLOT_W-1:0]      chosen;
    logic [ROW_AW:0]        rows;
    logic [DEC_BITS_W-1:0]  decided;
    logic [KNOWN_CNT_W-1:0] mismatches;
  } sel_ctx_t;

endpackage
