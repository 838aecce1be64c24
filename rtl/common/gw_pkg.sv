// ============================================================================
// gw_pkg.sv : shared types, formats and code rules
// ============================================================================

package gw_pkg;

  import gw_cfg_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------

  localparam int unsigned ADDR_W        = 32;
  localparam int unsigned MEM_DATA_W    = 128;
  localparam int unsigned MEM_STRB_W    = MEM_DATA_W / 8;
  localparam int unsigned MEM_ID_W      = 4;
  localparam int unsigned MEM_LEN_W     = 8;
  localparam int unsigned REG_ADDR_W    = 12;
  localparam int unsigned REG_DATA_W    = 32;
  localparam int unsigned CYCLE_W       = 32;

  localparam int unsigned LLR_MEM_W     = 8;
  localparam int unsigned LLR_CH_W      = 6;
  localparam int unsigned LLR_W         = 8;
  localparam int unsigned PM_W          = 12;
  localparam int unsigned PM_ABS_W      = 20;
  localparam int unsigned GAP_W         = 16;

  // column width of one RAM macro, the unit of a RAM column group
  localparam int unsigned RAM_COL_W     = 256;

  localparam int signed   LLR_CH_MAX    = (1 <<< (LLR_CH_W - 1)) - 1;
  localparam int signed   LLR_MAX       = (1 <<< (LLR_W - 1)) - 1;
  localparam int unsigned PM_MAX        = (1 << PM_W) - 1;

  localparam int unsigned NMAX          = 1024;
  localparam int unsigned NLOG_W        = 4;
  localparam int unsigned A_W           = 11;
  localparam int unsigned K_W           = 11;
  localparam int unsigned E_W           = 14;
  localparam int unsigned EMAX          = 8192;
  localparam int unsigned CRC_MAX_W     = 24;
  localparam int unsigned RNTI_W        = 16;
  localparam int unsigned NUM_RNTI      = 4;
  localparam int unsigned JOB_ID_W      = 16;
  localparam int unsigned RING_IDX_W    = 16;
  localparam int unsigned TAG_GEN_W     = 8;
  localparam int unsigned CYCLES_W      = 16;
  localparam int unsigned KNOWN_W       = 32;
  localparam int unsigned KNOWN_POS_W   = KNOWN_W + 1;
  localparam int unsigned KNOWN_CNT_W   = $clog2(KNOWN_W + 1);

  // list size 1 to 16, slot index of at least 3 bits
  localparam int unsigned LIST_W        = 5;
  localparam int unsigned ATTEMPT_W     = 3;
  localparam int unsigned LIST_SLOT_W   = (LMAX > 8) ? $clog2(LMAX) : 3;

  localparam int unsigned NUM_RINGS     = 4;
  localparam int unsigned NUM_TAGS      = 16;
  localparam int unsigned POOL_SIZE     = 16;
  localparam int unsigned POOL_RSVD     = 2;
  localparam int unsigned JOB_SLOTS     = 2;
  localparam int unsigned HALVES        = 2;

  // core number of two or three cores, and result slots for one running and
  // one admitted job per core, rounded up to a power of two
  localparam int unsigned CORE_W        = 2;
  localparam int unsigned RES_SLOTS     = 1 << $clog2(JOB_SLOTS * NUM_CORES);

  localparam int unsigned DESC_BYTES    = 64;
  localparam int unsigned RECORD_BYTES  = 32;
  localparam int unsigned CPL_BYTES     = 16;

  // LLR group written by recovery into a core buffer
  localparam int unsigned GROUP_LLRS    = 8;
  localparam int unsigned GROUP_ADDR_W  = $clog2(NMAX / GROUP_LLRS);

  // --------------------------------------------------------------------------
  // Cost table
  // --------------------------------------------------------------------------

  localparam int unsigned COST_READ_LAT   = 2;
  localparam int unsigned COST_LEAF       = 1;
  localparam int unsigned COST_FORK       = gw_cfg_pkg::FORK_CYCLES;
  localparam int unsigned COST_RATE0      = 2;
  localparam int unsigned COST_REP_SUM    = 2;
  localparam int unsigned COST_RATE1_TAIL = 1;
  localparam int unsigned COST_SPC_ENTRY  = 4;
  localparam int unsigned COST_SELECT     = gw_cfg_pkg::SELECT_CYCLES;
  localparam int unsigned COST_TURNAROUND = 4;
  localparam int unsigned ADMIT_LATENCY   = 8;
  localparam int unsigned ENC_ILV_CYCLES  = 21;
  localparam int unsigned ENC_TRI_LANES   = 16;
  localparam int unsigned ENC_TRI_DRAIN   = 4;

  // --------------------------------------------------------------------------
  // Enumerations
  // --------------------------------------------------------------------------

  typedef enum logic [3:0] {
    JOB_DEC_DCI  = 4'd0,
    JOB_DEC_PBCH = 4'd1,
    JOB_DEC_UCI  = 4'd2,
    JOB_ENC_DCI  = 4'd4,
    JOB_ENC_PBCH = 4'd5,
    JOB_ENC_UCI  = 4'd6
  } job_type_e;

  typedef enum logic [3:0] {
    ST_OK        = 4'd0,
    ST_CRC_FAIL  = 4'd1,
    ST_INVALID   = 4'd2,
    ST_DEADLINE  = 4'd3,
    ST_LLR_FETCH = 4'd4,
    ST_LLR_TAG   = 4'd5,
    ST_MEM_ERR   = 4'd6
  } status_e;

  typedef enum logic [1:0] {
    RM_REPEAT  = 2'd0,
    RM_PUNCT   = 2'd1,
    RM_SHORTEN = 2'd2
  } rm_mode_e;

  typedef enum logic [1:0] {
    CRC_24C = 2'd0,
    CRC_11  = 2'd1,
    CRC_6   = 2'd2
  } crc_type_e;

  // tree node types above the leaves
  typedef enum logic [2:0] {
    NODE_ORD   = 3'd0,
    NODE_RATE0 = 3'd1,
    NODE_RATE1 = 3'd2,
    NODE_REP   = 3'd3,
    NODE_SPC   = 3'd4
  } node_e;

  localparam int unsigned NODE_TYPE_W = $bits(node_e);

  // smallest single-parity-check node decoded as a shortcut
  localparam int unsigned SPC_MIN_LEAVES = 4;

  // Leaf types at stage 0. A leaf entry of the node map holds leaf_e in
  // bits [1:0] and the value of a known leaf in bit 2.
  typedef enum logic [1:0] {
    LEAF_FROZEN = 2'd0,
    LEAF_INFO   = 2'd1,
    LEAF_PC     = 2'd2,
    LEAF_KNOWN  = 2'd3
  } leaf_e;

  localparam int unsigned LEAF_VALUE_BIT = 2;

  // memory-port requesters, index equals AXI ID
  typedef enum logic [2:0] {
    REQ_DESC   = 3'd0,
    REQ_INTAKE = 3'd1,
    REQ_REC    = 3'd2,
    REQ_ENC    = 3'd3,
    REQ_RESULT = 3'd4
  } requester_e;

  localparam int unsigned NUM_REQ = 5;

  // construction targets
  typedef enum logic [1:0] {
    TGT_CORE0 = 2'd0,
    TGT_CORE1 = 2'd1,
    TGT_CORE2 = 2'd2,
    TGT_ENC   = 2'd3
  } con_target_e;

  // core job-slot memory selects
  typedef enum logic [1:0] {
    SLOT_MEM_NODEMAP = 2'd0,
    SLOT_MEM_INFO    = 2'd1,
    SLOT_MEM_PARAMS  = 2'd2
  } slot_mem_e;

  // --------------------------------------------------------------------------
  // Host memory formats (first field is the most significant)
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [127:0]              rsvd_w12;
    logic [KNOWN_W-1:0]        known_value;
    logic [KNOWN_W-1:0]        known_mask;
    logic [RNTI_W-1:0]         rnti3;
    logic [RNTI_W-1:0]         rnti2;
    logic [RNTI_W-1:0]         rnti1;
    logic [RNTI_W-1:0]         rnti0;
    logic [31:0]               rsvd_w7;
    logic [ADDR_W-1:0]         out_addr;
    logic [ADDR_W-1:0]         result_addr;
    logic [ADDR_W-1:0]         in_addr;
    logic [CYCLE_W-1:0]        deadline;
    logic [12:0]               rsvd_w2;
    logic [2:0]                rnti_count;
    logic [JOB_ID_W-1:0]       job_id;
    logic [1:0]                rsvd_w1b;
    logic [E_W-1:0]            e_len;
    logic [4:0]                rsvd_w1a;
    logic [A_W-1:0]            a_len;
    logic [3:0]                first_list;
    logic                      rsvd_w0b;
    logic [2:0]                llr_shift;
    logic [TAG_GEN_W-1:0]      tag_gen;
    logic [2:0]                rsvd_w0a;
    logic [3:0]                tag;
    logic                      tag_en;
    logic [3:0]                list_size;
    job_type_e                 job_type;
  } desc_t;

  typedef struct packed {
    logic [15:0]               cycles2;
    logic [GAP_W-1:0]          gap2;
    logic                      rsvd_w6;
    logic [KNOWN_CNT_W-1:0]    mismatches2;
    logic [LIST_W-1:0]         list_used2;
    logic [PM_ABS_W-1:0]       metric2;
    logic [15:0]               cycles;
    logic [4:0]                rsvd_w5;
    logic [A_W-1:0]            a_len;
    logic [15:0]               rsvd_w4;
    logic [GAP_W-1:0]          gap;
    logic                      rsvd_w3;
    logic [KNOWN_CNT_W-1:0]    mismatches;
    logic [LIST_W-1:0]         list_used;
    logic [PM_ABS_W-1:0]       metric;
    logic [CYCLE_W-1:0]        actual_finish;
    logic [CYCLE_W-1:0]        predicted_finish;
    logic [JOB_ID_W-1:0]       job_id;
    logic [CORE_W-1:0]         core_num;
    logic [1:0]                ring;
    logic                      segmented;
    logic [1:0]                rnti_idx;
    logic                      core;
    job_type_e                 job_type;
    status_e                   status;
  } record_t;

  typedef struct packed {
    logic [CYCLE_W-1:0]        actual_finish;
    logic [ADDR_W-1:0]         result_addr;
    logic [15:0]               rsvd_w1;
    logic [RING_IDX_W-1:0]     desc_index;
    logic [5:0]                rsvd_w0;
    logic [1:0]                ring;
    job_type_e                 job_type;
    status_e                   status;
    logic [JOB_ID_W-1:0]       job_id;
  } cpl_t;

  // --------------------------------------------------------------------------
  // Register map (byte offsets)
  // --------------------------------------------------------------------------

  localparam logic [REG_ADDR_W-1:0] REG_ID           = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_BUILD        = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL         = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS       = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS   = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_MASK     = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_COALESCE = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_STATUS   = 12'h01C;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_DESC     = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_RESULT   = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_TAG      = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_POOL         = 12'h02C;

  localparam logic [REG_ADDR_W-1:0] REG_CNT_DONE     = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_CRC_FAIL = 12'h044;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_REJECT   = 12'h048;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_DEADLINE = 12'h04C;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_MISS     = 12'h050;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_BUSY0    = 12'h054;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_BUSY1    = 12'h058;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_SLOT     = 12'h05C;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_BUSY2    = 12'h060;

  // ring r at REG_RING_BASE + r * REG_RING_STRIDE
  localparam logic [REG_ADDR_W-1:0] REG_RING_BASE    = 12'h100;
  localparam int unsigned           REG_RING_STRIDE  = 16;
  localparam logic [REG_ADDR_W-1:0] RING_ADDR        = 12'h0;
  localparam logic [REG_ADDR_W-1:0] RING_SIZE        = 12'h4;
  localparam logic [REG_ADDR_W-1:0] RING_PROD        = 12'h8;
  localparam logic [REG_ADDR_W-1:0] RING_CONS        = 12'hC;

  localparam logic [REG_ADDR_W-1:0] REG_CPL_ADDR     = 12'h180;
  localparam logic [REG_ADDR_W-1:0] REG_CPL_SIZE     = 12'h184;
  localparam logic [REG_ADDR_W-1:0] REG_CPL_PROD     = 12'h188;
  localparam logic [REG_ADDR_W-1:0] REG_CPL_CONS     = 12'h18C;

  // tag t at REG_TAG_BASE + t * REG_TAG_STRIDE
  localparam logic [REG_ADDR_W-1:0] REG_TAG_BASE     = 12'h200;
  localparam int unsigned           REG_TAG_STRIDE   = 16;
  localparam logic [REG_ADDR_W-1:0] TAG_ADDR         = 12'h0;
  localparam logic [REG_ADDR_W-1:0] TAG_LEN          = 12'h4;
  localparam logic [REG_ADDR_W-1:0] TAG_CFG          = 12'h8;
  localparam logic [REG_ADDR_W-1:0] TAG_STATE        = 12'hC;

  localparam logic [31:0]           GW_ID_VALUE      = 32'h4757_5343;
  localparam logic [3:0]            GW_RELEASE       = 4'd7;

  // CTRL bits
  localparam int unsigned CTRL_ENABLE   = 0;
  localparam int unsigned CTRL_SC_RATE0 = 1;
  localparam int unsigned CTRL_SC_RATE1 = 2;
  localparam int unsigned CTRL_SC_REP   = 3;
  localparam int unsigned CTRL_SC_SPC   = 4;
  localparam int unsigned CTRL_CLK_ON   = 5;
  localparam int unsigned CTRL_RING_EN  = 8;

  // IRQ bits
  localparam int unsigned IRQ_CPL       = 0;
  localparam int unsigned IRQ_ERR       = 1;

  // ERR_STATUS bits
  localparam int unsigned ERR_DESC_FETCH = 0;
  localparam int unsigned ERR_LLR_FETCH  = 1;
  localparam int unsigned ERR_TAG_LEN    = 2;
  localparam int unsigned ERR_TAG_MEM    = 3;
  localparam int unsigned ERR_TAG_REARM  = 4;
  localparam int unsigned ERR_RESULT     = 5;
  localparam int unsigned ERR_ENC_MEM    = 6;
  localparam int unsigned ERR_REG        = 7;
  localparam int unsigned NUM_ERR        = 8;

  // --------------------------------------------------------------------------
  // Internal interfaces
  // --------------------------------------------------------------------------

  // memory-port requester channels
  typedef struct packed {
    logic [ADDR_W-1:0]         addr;
    logic [MEM_LEN_W-1:0]      len;
  } mem_cmd_t;

  typedef struct packed {
    logic [MEM_DATA_W-1:0]     data;
    logic [1:0]                resp;
    logic                      last;
  } mem_rdata_t;

  typedef struct packed {
    logic [MEM_DATA_W-1:0]     data;
    logic [MEM_STRB_W-1:0]     strb;
    logic                      last;
  } mem_wdata_t;

  // control register fields
  typedef struct packed {
    logic [NUM_RINGS-1:0]      ring_en;
    logic                      clk_on;
    logic                      sc_spc;
    logic                      sc_rep;
    logic                      sc_rate1;
    logic                      sc_rate0;
    logic                      enable;
  } ctrl_t;

  // LLR tag table
  typedef struct packed {
    logic [ADDR_W-1:0]         addr;
    logic [E_W:0]              len;
    logic                      accumulate;
  } tag_cfg_t;

  typedef struct packed {
    logic [TAG_GEN_W-1:0]      gen;
    logic                      armed;
    logic                      writing;
    logic                      error;
  } tag_state_t;

  // code parameters derived from job type, A and E
  typedef struct packed {
    logic                      valid;
    logic                      uplink;
    logic                      segmented;
    logic                      filler;
    logic [A_W-1:0]            a_seg;
    logic [E_W-1:0]            e_seg;
    logic [K_W-1:0]            k;
    logic [NLOG_W-1:0]         n_log2;
    rm_mode_e                  rm_mode;
    crc_type_e                 crc_type;
    logic [1:0]                n_pc;
    logic                      n_pc_wm;
  } code_params_t;

  // descriptor hand-off from host to scheduler
  typedef struct packed {
    logic [1:0]                ring;
    logic [RING_IDX_W-1:0]     index;
    desc_t                     desc;
  } desc_entry_t;

  // rate recovery request
  typedef struct packed {
    logic [CORE_W-1:0]         core;
    logic                      half;
    logic [ADDR_W-1:0]         llr_addr;
    logic [E_W-1:0]            e_len;
    logic [NLOG_W-1:0]         n_log2;
    rm_mode_e                  rm_mode;
    logic                      ibil;
    logic [2:0]                llr_shift;
  } rec_req_t;

  typedef struct packed {
    logic [CORE_W-1:0]         core;
    logic                      half;
    logic                      error;
  } rec_done_t;

  // Code construction request. The known bits are indexed by the CRC input
  // bit of the segment, so segment 1 of a job with a filler bit has them one
  // place up.
  typedef struct packed {
    logic [KNOWN_POS_W-1:0]    known_mask;
    logic [KNOWN_POS_W-1:0]    known_value;
    con_target_e               target;
    logic                      slot;
    job_type_e                 job_type;
    code_params_t              params;
    logic                      sc_rate0;
    logic                      sc_rate1;
    logic                      sc_rep;
    logic                      sc_spc;
  } con_req_t;

  typedef struct packed {
    con_target_e               target;
    logic                      slot;
    logic [CYCLES_W-1:0]       cycles;
  } con_done_t;

  // job-slot memory write, shared by both cores and the encoder
  localparam int unsigned SLOT_WR_W    = 192;
  localparam int unsigned SLOT_ADDR_W  = 11;
  localparam int unsigned NODES_PER_WR = 64;
  localparam int unsigned INFO_PER_WR  = 4;
  localparam int unsigned INFO_ENTRY_W = 40;

  typedef struct packed {
    logic                      slot;
    slot_mem_e                 mem;
    logic [SLOT_ADDR_W-1:0]    addr;
    logic [SLOT_WR_W-1:0]      data;
  } slot_wr_t;

  // one information-table entry, one per decided bit in decode order
  typedef struct packed {
    logic                      known;
    logic                      known_value;
    logic                      payload;
    logic [A_W:0]              payload_idx;
    logic [CRC_MAX_W-1:0]      column;
  } info_entry_t;

  // job-slot parameter word (SLOT_MEM_PARAMS, address 0)
  typedef struct packed {
    logic [CRC_MAX_W-1:0]      crc_expected;
    logic [K_W-1:0]            info_count;
    logic [K_W-1:0]            last_pc;
    logic                      has_pc;
    code_params_t              params;
    job_type_e                 job_type;
  } slot_params_t;

  // decode job start
  typedef struct packed {
    logic                      slot;
    logic                      half;
    logic [LIST_W-1:0]         list_size;
    logic [LIST_W-1:0]         first_list;
    logic [2:0]                rnti_count;
    logic [NUM_RNTI-1:0][RNTI_W-1:0] rnti;
  } core_job_t;

  // decode result header, payload beats follow
  typedef struct packed {
    logic                      slot;
    status_e                   status;
    logic [1:0]                rnti_idx;
    logic [PM_ABS_W-1:0]       metric;
    logic [GAP_W-1:0]          gap;
    logic [A_W-1:0]            a_seg;
    logic [LIST_W-1:0]         list_used;
    logic [KNOWN_CNT_W-1:0]    mismatches;
  } core_res_t;

  // recovered LLR group write into a core buffer
  typedef struct packed {
    logic                      half;
    logic [GROUP_ADDR_W-1:0]   addr;
    logic [GROUP_LLRS-1:0][LLR_CH_W-1:0] data;
  } llr_wr_t;

  // encode job
  typedef struct packed {
    job_type_e                 job_type;
    code_params_t              params;
    logic [ADDR_W-1:0]         in_addr;
    logic [ADDR_W-1:0]         out_addr;
    logic [RNTI_W-1:0]         rnti;
    logic [A_W-1:0]            a_len;
    logic [E_W-1:0]            e_len;
  } enc_job_t;

  typedef struct packed {
    status_e                   status;
  } enc_res_t;

  // scheduler to result writer
  typedef enum logic [1:0] {
    RES_ADMIT_CORE = 2'd0,
    RES_ADMIT_ENC  = 2'd1,
    RES_REJECT     = 2'd2
  } res_kind_e;

  typedef struct packed {
    res_kind_e                 kind;
    logic [CORE_W-1:0]         core;
    logic                      slot;
    logic                      seg2;
    logic                      segmented;
    logic                      filler;
    status_e                   status;
    job_type_e                 job_type;
    logic [JOB_ID_W-1:0]       job_id;
    logic [1:0]                ring;
    logic [RING_IDX_W-1:0]     desc_index;
    logic [ADDR_W-1:0]         result_addr;
    logic [A_W-1:0]            a_len;
    logic [CYCLES_W-1:0]       cycles;
    logic [LIST_W-1:0]         first_list;
    logic [ATTEMPT_W-1:0]      attempts;
    logic [CYCLE_W-1:0]        predicted_finish;
  } res_job_t;

  // counters from the result writer
  typedef struct packed {
    logic                      done;
    logic                      crc_fail;
    logic                      reject;
    logic                      deadline;
    logic                      miss;
  } res_events_t;

  // --------------------------------------------------------------------------
  // Decoder core internal events
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    DEC_FROZEN = 2'd0,
    DEC_PC     = 2'd1,
    DEC_RATE0  = 2'd2,
    DEC_FORK   = 2'd3
  } dec_kind_e;

  localparam int unsigned LEAF_W = $clog2(NMAX);

  // One leaf or node operation from the walker to the path manager. A known
  // leaf is a DEC_PC event with known set, crc set and its value in
  // known_value.
  typedef struct packed {
    dec_kind_e                 kind;
    logic                      known;
    logic                      known_value;
    logic                      crc;
    logic                      spc;
    logic                      node_first;
    logic                      node_last;
    logic [2:0]                stage;
    logic [6:0]                rotate;
    logic [LEAF_W-1:0]         leaf;
  } dec_evt_t;

  // survivor map entry of one slot
  typedef struct packed {
    logic [LIST_SLOT_W-1:0]    parent;
    logic                      bit_value;
  } surv_t;

  // SPC fork k seen from one parent slot: hard decision of the decided
  // position j, j = k + 1 rather than k, p = k, p = k + 1, and x_p
  typedef struct packed {
    logic                      hard_j;
    logic                      j_high;
    logic                      p_low;
    logic                      p_high;
    logic                      xp;
  } spc_fork_t;

  // --------------------------------------------------------------------------
  // Functions
  // --------------------------------------------------------------------------

  function automatic logic [NLOG_W:0] ceil_log2(input logic [E_W+3:0] value);
    logic [NLOG_W:0] result;
    result = '0;
    for (int unsigned bit_pos = 0; bit_pos <= E_W + 3; bit_pos++) begin
      if (value > (18'(1) << bit_pos)) begin
        result = (NLOG_W + 1)'(bit_pos + 1);
      end
    end
    return result;
  endfunction

  function automatic logic is_uplink(input job_type_e job_type);
    return (job_type == JOB_DEC_UCI) || (job_type == JOB_ENC_UCI);
  endfunction

  function automatic logic is_encode(input job_type_e job_type);
    return job_type[2];
  endfunction

  function automatic logic [4:0] crc_length(input crc_type_e crc_type);
    case (crc_type)
      CRC_11:  return 5'd11;
      CRC_6:   return 5'd6;
      default: return 5'd24;
    endcase
  endfunction

  // N, rate matching, CRC, PC and segmentation of one job
  function automatic code_params_t code_params(
    input job_type_e      job_type,
    input logic [A_W-1:0] a_len,
    input logic [E_W-1:0] e_len
  );
    code_params_t    params;
    logic [NLOG_W:0] e_log2;
    logic [NLOG_W:0] n1;
    logic [NLOG_W:0] n2;
    logic [NLOG_W:0] n_max;
    logic [NLOG_W:0] n_sel;
    logic [E_W+3:0]  e_wide;
    logic [E_W+3:0]  k_wide;
    logic [E_W+3:0]  n_full;

    params        = '0;
    params.uplink = is_uplink(job_type);

    params.segmented = params.uplink &&
                       ((a_len >= A_W'(1013)) || ((a_len >= A_W'(360)) && (e_len >= E_W'(1088))));
    params.filler    = params.segmented && a_len[0];
    params.a_seg     = params.segmented ? A_W'((a_len + A_W'(1)) >> 1) : a_len;
    params.e_seg     = params.segmented ? (e_len >> 1) : e_len;

    if (!params.uplink) begin
      params.crc_type = CRC_24C;
    end else if (a_len >= A_W'(20)) begin
      params.crc_type = CRC_11;
    end else begin
      params.crc_type = CRC_6;
    end
    params.k = K_W'(params.a_seg) + K_W'(crc_length(params.crc_type));

    if (params.uplink && (a_len >= A_W'(12)) && (a_len <= A_W'(19))) begin
      params.n_pc    = 2'd3;
      params.n_pc_wm = (E_W + 4)'(params.e_seg) + (E_W + 4)'(3) > (E_W + 4)'(params.k) + (E_W + 4)'(192);
    end

    e_wide = (E_W + 4)'(params.e_seg);
    k_wide = (E_W + 4)'(params.k);
    e_log2 = ceil_log2(e_wide);
    if ((e_wide * 8 <= (E_W + 4)'(9) << (e_log2 - 1)) && (k_wide * 16 < e_wide * 9)) begin
      n1 = e_log2 - 1;
    end else begin
      n1 = e_log2;
    end
    n2    = ceil_log2(k_wide * 8);
    n_max = params.uplink ? (NLOG_W + 1)'(10) : (NLOG_W + 1)'(9);
    n_sel = n1;
    if (n2 < n_sel) n_sel = n2;
    if (n_max < n_sel) n_sel = n_max;
    if (n_sel < (NLOG_W + 1)'(5)) n_sel = (NLOG_W + 1)'(5);
    params.n_log2 = NLOG_W'(n_sel);

    n_full = (E_W + 4)'(1) << n_sel;
    if (e_wide >= n_full) begin
      params.rm_mode = RM_REPEAT;
    end else if (k_wide * 16 <= e_wide * 7) begin
      params.rm_mode = RM_PUNCT;
    end else begin
      params.rm_mode = RM_SHORTEN;
    end

    params.valid = 1'b1;
    return params;
  endfunction

  // List field of a descriptor and of BUILD. 0 stands for 16 where the
  // build allows 16 and stays invalid elsewhere.
  function automatic logic [LIST_W-1:0] list_size_of(input logic [3:0] field);
    if ((field == 4'd0) && (LMAX >= 16)) begin
      return LIST_W'(16);
    end
    return LIST_W'(field);
  endfunction

  // Adaptive list size. Attempt k + 1 runs at twice the list size of
  // attempt k, capped at the job's list size. First list size 0 means a
  // fixed list size, which is one attempt.
  function automatic logic [LIST_W-1:0] next_list(input logic [LIST_W-1:0] size,
                                                  input logic [LIST_W-1:0] list);
    logic [LIST_W:0] doubled;
    doubled = {size, 1'b0};
    return (doubled < (LIST_W + 1)'(list)) ? doubled[LIST_W-1:0] : list;
  endfunction

  function automatic logic [ATTEMPT_W-1:0] attempt_count(input logic [LIST_W-1:0] first,
                                                         input logic [LIST_W-1:0] list);
    logic [LIST_W-1:0]    size;
    logic [ATTEMPT_W-1:0] count;
    size  = first;
    count = ATTEMPT_W'(1);
    if (first != '0) begin
      for (int step = 0; step < LIST_W; step++) begin
        if (size < list) begin
          size  = next_list(size, list);
          count = count + ATTEMPT_W'(1);
        end
      end
    end
    return count;
  endfunction

  // worst-case decode time of a attempts of D cycles each
  function automatic logic [CYCLES_W-1:0] attempt_cycles(input logic [CYCLES_W-1:0] cycles,
                                                         input logic [ATTEMPT_W-1:0] count);
    logic [CYCLES_W-1:0] total;
    total = '0;
    for (int bit_pos = 0; bit_pos < ATTEMPT_W; bit_pos++) begin
      if (count[bit_pos]) total = total + (cycles << bit_pos);
    end
    return total + CYCLES_W'(COST_TURNAROUND) * CYCLES_W'(count - ATTEMPT_W'(1));
  endfunction

  // descriptor field checks, result INVALID when false
  function automatic logic desc_fields_ok(input desc_t desc, input code_params_t params);
    logic       ok;
    logic       decode;
    logic [7:0] type_mask;

    decode    = !is_encode(desc.job_type);
    type_mask = decode ? DEC_TYPES : ENC_TYPES;
    ok        = 1'b1;

    case (desc.job_type)
      JOB_DEC_DCI, JOB_DEC_PBCH, JOB_DEC_UCI, JOB_ENC_DCI, JOB_ENC_PBCH, JOB_ENC_UCI: ;
      default: ok = 1'b0;
    endcase
    if (!type_mask[desc.job_type[2:0]]) ok = 1'b0;

    case (desc.job_type)
      JOB_DEC_DCI, JOB_ENC_DCI: begin
        if ((desc.a_len < A_W'(12)) || (desc.a_len > A_W'(140))) ok = 1'b0;
      end
      JOB_DEC_PBCH, JOB_ENC_PBCH: begin
        if ((desc.a_len != A_W'(32)) || (desc.e_len != E_W'(864))) ok = 1'b0;
      end
      default: begin
        if ((desc.a_len < A_W'(12)) || (desc.a_len > A_W'(1706))) ok = 1'b0;
      end
    endcase

    if ((desc.e_len > E_W'(EMAX)) ||
        ((E_W + 1)'(params.e_seg) < (E_W + 1)'(params.k) + (E_W + 1)'(params.n_pc))) begin
      ok = 1'b0;
    end
    if ((K_W + 1)'(params.k) > ((K_W + 1)'(1) << params.n_log2)) ok = 1'b0;
    if ((desc.in_addr[3:0] != 4'd0) || (desc.result_addr[3:0] != 4'd0)) ok = 1'b0;
    if (!decode && (desc.out_addr[3:0] != 4'd0)) ok = 1'b0;

    if (decode) begin
      if ((list_size_of(desc.list_size) == '0) || (list_size_of(desc.list_size) > LIST_W'(LMAX))) begin
        ok = 1'b0;
      end
      if ((desc.first_list != 4'd0) && (LIST_W'(desc.first_list) >= list_size_of(desc.list_size))) begin
        ok = 1'b0;
      end
      if ((desc.job_type == JOB_DEC_DCI) &&
          ((desc.rnti_count == 3'd0) || (desc.rnti_count > 3'(NUM_RNTI)))) begin
        ok = 1'b0;
      end
      if ((desc.known_mask >> desc.a_len) != '0) ok = 1'b0;
    end
    return ok;
  endfunction

  // Known bits of one segment by CRC input bit. Segment 2 of a segmented
  // job has none, because A is at least 360 there.
  function automatic logic [2*KNOWN_POS_W-1:0] known_of_segment(input desc_t        desc,
                                                                input code_params_t params,
                                                                input logic         seg2);
    logic [KNOWN_POS_W-1:0] mask;
    logic [KNOWN_POS_W-1:0] value;
    mask  = {1'b0, desc.known_mask};
    value = {1'b0, desc.known_value & desc.known_mask};
    if (params.filler) begin
      mask  = {desc.known_mask, 1'b0};
      value = {desc.known_value & desc.known_mask, 1'b0};
    end
    if (seg2 || is_encode(desc.job_type)) begin
      mask  = '0;
      value = '0;
    end
    return {mask, value};
  endfunction

  // cycles of one F or G operation whose source is stage src_stage
  function automatic logic [CYCLES_W-1:0] op_cost(
    input logic [NLOG_W-1:0] src_stage,
    input logic [NLOG_W-1:0] n_log2,
    input int unsigned       lanes
  );
    logic [CYCLES_W-1:0] rows;
    logic                from_ram;
    rows     = CYCLES_W'((1 << src_stage) / (2 * lanes));
    if (rows == '0) rows = CYCLES_W'(1);
    from_ram = (src_stage == n_log2) || (32'(src_stage) > $clog2(lanes));
    return rows + (from_ram ? CYCLES_W'(COST_READ_LAT) : '0);
  endfunction

  // lower bound of any decode at this N, used for early deadline rejection
  function automatic logic [CYCLES_W-1:0] min_decode_cycles(
    input logic [NLOG_W-1:0] n_log2,
    input int unsigned       lanes
  );
    return CYCLES_W'(2) * op_cost(n_log2, n_log2, lanes) + CYCLES_W'(2 * COST_RATE0 + COST_SELECT);
  endfunction

  // encoder compute cycles from start to finish, both segments included
  function automatic logic [CYCLES_W-1:0] enc_cycles(input code_params_t params);
    logic [CYCLES_W-1:0] rows;
    logic [CYCLES_W-1:0] transform;
    logic [CYCLES_W-1:0] output_len;
    logic [CYCLES_W-1:0] per_segment;
    logic [128:1]        side_below;
    logic [CYCLES_W-1:0] tri_groups;

    // The channel interleaver reads a triangle of side T, the smallest with
    // T (T + 1) / 2 >= E_seg, in ceil((T - c) / lanes) groups per column c.
    // The flags of the sides up to T form a prefix, so the group count of
    // T is picked at the flags' edge rather than through a priority chain.
    for (int unsigned side = 1; side <= 128; side++) begin
      side_below[side] = (32'(params.e_seg) > side * (side - 1) / 2);
    end
    tri_groups = '0;
    for (int unsigned side = 1; side <= 128; side++) begin
      if (side_below[side] && ((side == 128) || !side_below[(side%128)+1])) begin
        tri_groups = tri_groups | CYCLES_W'((side / ENC_TRI_LANES + 1) *
                                            (side / ENC_TRI_LANES * ENC_TRI_LANES / 2 + side % ENC_TRI_LANES));
      end
    end

    rows        = (params.n_log2 <= NLOG_W'(6)) ? CYCLES_W'(1) : CYCLES_W'((1 << params.n_log2) >> 6);
    transform   = (params.n_log2 > NLOG_W'(6)) ? CYCLES_W'(params.n_log2) - CYCLES_W'(5) : CYCLES_W'(1);
    output_len  = params.uplink ? tri_groups + CYCLES_W'(ENC_TRI_DRAIN)
                                : ((CYCLES_W'(params.e_seg) + CYCLES_W'(63)) >> 6);
    per_segment = CYCLES_W'(1)
                + CYCLES_W'(params.a_seg >> 5)
                + CYCLES_W'(params.a_seg[4:0])
                + CYCLES_W'(crc_length(params.crc_type))
                + (params.uplink ? '0 : CYCLES_W'(ENC_ILV_CYCLES))
                + rows + CYCLES_W'(1)
                + transform
                + CYCLES_W'(1)
                + output_len;
    return CYCLES_W'(3) + (params.segmented ? per_segment << 1 : per_segment);
  endfunction

  // wrap-around comparison of cycle counts: true when a is later than b
  function automatic logic cycle_after(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    logic [CYCLE_W-1:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[CYCLE_W-1];
  endfunction

endpackage
