// ============================================================================
// gw_construct.sv : frozen set, node map and cost generator
// ============================================================================

module gw_construct
  import gw_pkg::*;
  import gw_construct_pkg::*;
#(
    parameter int unsigned NUM_CORES = gw_cfg_pkg::NUM_CORES,
    parameter int unsigned LANES     = gw_cfg_pkg::LANES
) (
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid_i,
    output logic req_ready_o,
    input gw_pkg::con_req_t req_i,
    output logic done_valid_o,
    output gw_pkg::con_done_t done_o,

    // job-slot writes, index NUM_CORES is the encoder
    output logic [NUM_CORES:0] slot_wr_valid_o,
    output gw_pkg::slot_wr_t slot_wr_o
);

  `include "gw_assert.svh"

  localparam int unsigned TARGET_W = $clog2(NUM_CORES + 1);

  localparam logic [(gw_tables_pkg::IL_MAX+1)*CRC_MAX_W-1:0] DCI_SYNDROME = dci_syndromes();

  // the stream of one job runs while the previous job writes its slot
  typedef enum logic [1:0] {
    FRONT_IDLE,
    FRONT_PREP,
    FRONT_STREAM,
    FRONT_HANDOFF
  } front_e;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_KNOWN,
    ST_NODES,
    ST_ROOT,
    ST_INFO,
    ST_PARAMS,
    ST_DONE
  } state_e;

  logic                                                   out_of_reset_q;
  front_e                                                 front_q;
  front_e                                                 front_d;
  state_e                                                 state_q;
  state_e                                                 state_d;

  logic      [          KNOWN_POS_W-1:0]                  req_payload;
  con_req_t                                               front_job_q;
  logic      [              LIMIT_W-1:0]                  front_limit_q;
  logic                                                   front_known;
  logic                                                   handoff;

  con_req_t                                               job_q;
  logic      [              LIMIT_W-1:0]                  limit_q;
  logic                                                   job_known_q;

  logic      [               NLOG_W-1:0]                  n_log2;
  logic                                                   core_target;
  logic                                                   has_pc;
  logic      [            CHUNK_IDX_W:0]                  chunks;

  logic                                                   stream_start;
  logic                                                   stream_done;
  logic      [                POS_W-1:0]                  stream_info_rank;
  logic      [                POS_W-1:0]                  stream_pc_rank;
  logic                                                   stream_wm_valid;
  logic      [                POS_W-1:0]                  stream_wm_pos;
  logic      [                POS_W-1:0]                  stream_last_pc;

  logic      [                POS_W-1:0]                  info_rank_q;
  logic      [                POS_W-1:0]                  pc_rank_q;
  logic                                                   wm_valid_q;
  logic      [                POS_W-1:0]                  wm_pos_q;
  logic      [                POS_W-1:0]                  last_pc_q;

  logic                                                   known_busy;
  logic                                                   known_done;
  logic      [                CHUNK-1:0]                  known_flags;
  logic      [                CHUNK-1:0]                  known_values;
  logic      [                CHUNK-1:0]                  feed_known;
  logic      [                CHUNK-1:0]                  feed_value;

  logic      [            CHUNK_IDX_W:0]                  feed_q;
  logic      [            CHUNK_IDX_W:0]                  feed_d;
  logic                                                   feed_valid;
  logic                                                   feed_ready;
  logic                                                   chunk_valid;
  logic                                                   chunk_ready;
  logic      [          CHUNK_IDX_W-1:0]                  chunk_index;
  leaf_e     [                CHUNK-1:0]                  chunk_leaf;
  logic      [                CHUNK-1:0]                  chunk_value;
  node_e     [                CHUNK-1:0]                  chunk_node;
  logic      [          NODE_COST_W-1:0]                  chunk_cost;

  logic      [                CHUNK-1:0][NODE_TYPE_W-1:0] chunk_leaf_entry;
  logic                                                   absorb;
  logic      [            CHUNK_IDX_W:0]                  absorbed_q;
  logic      [             CYCLES_W-1:0]                  cost_q;
  node_e     [            LINE_STAGES:1][      CHUNK-1:0] line_q;
  logic      [            LINE_STAGES:1]                  pending_q;
  logic      [            LINE_STAGES:1][SLOT_ADDR_W-1:0] pending_addr_q;
  logic      [                CHUNK-1:0][NODE_TYPE_W-1:0] root_word_q;
  logic                                                   line_write;
  logic      [$clog2(LINE_STAGES+1)-1:0]                  line_stage;

  logic                                                   info_start;
  logic                                                   info_chunk_ready;
  logic                                                   info_wr_valid;
  logic      [          SLOT_ADDR_W-1:0]                  info_wr_addr;
  logic      [            SLOT_WR_W-1:0]                  info_wr_data;
  logic                                                   info_done;

  logic                                                   wr_valid_d;
  slot_wr_t                                               wr_d;
  logic                                                   wr_valid_q;
  slot_wr_t                                               wr_q;
  logic      [             TARGET_W-1:0]                  wr_port;

  logic      [             CYCLES_W-1:0]                  root_cost;
  logic                                                   done_valid_q;
  con_done_t                                              done_q;

  // --------------------------------------------------------------------------
  // Job
  // --------------------------------------------------------------------------

  assign n_log2 = job_q.params.n_log2;
  assign core_target = job_q.target != TGT_ENC;
  assign has_pc = job_q.params.n_pc != 2'd0;
  assign chunks      = (32'(n_log2) <= CHUNK_LOG2) ? (CHUNK_IDX_W + 1)'(1)
                                                   : (CHUNK_IDX_W + 1)'(1) << (n_log2 - NLOG_W'(CHUNK_LOG2));

  // --------------------------------------------------------------------------
  // Request and reliability stream
  // --------------------------------------------------------------------------

  assign req_ready_o = out_of_reset_q && front_q == FRONT_IDLE;
  assign req_payload = payload_bits(req_i.params);
  assign handoff = front_q == FRONT_HANDOFF && state_q == ST_IDLE;

  always_comb begin
    front_d = front_q;
    case (front_q)
      FRONT_IDLE:   if (req_valid_i && req_ready_o) front_d = FRONT_PREP;
      FRONT_PREP:   front_d = FRONT_STREAM;
      FRONT_STREAM: if (stream_done) front_d = FRONT_HANDOFF;
      default:      if (handoff) front_d = FRONT_IDLE;
    endcase
  end

  // no request is taken in the cycle reset is released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q       <= FRONT_IDLE;
      front_job_q   <= '0;
      front_limit_q <= '0;
    end else begin
      front_q <= front_d;
      if (req_valid_i && req_ready_o) begin
        front_job_q             <= req_i;
        front_job_q.known_mask  <= req_i.known_mask & req_payload;
        front_job_q.known_value <= req_i.known_value & req_i.known_mask & req_payload;
      end
      if (front_q == FRONT_PREP)
        front_limit_q <= punct_limit(front_job_q.params.n_log2, front_job_q.params.e_seg);
    end
  end

  // front_limit_q is loaded in the start cycle, and the stream reads it two cycles later
  assign stream_start = front_q == FRONT_PREP;
  assign front_known  = front_job_q.target != TGT_ENC && front_job_q.known_mask != '0;

  gw_construct_stream u_stream (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (stream_start),
      .n_log2_i   (front_job_q.params.n_log2),
      .k_i        (front_job_q.params.k),
      .e_len_i    (front_job_q.params.e_seg),
      .rm_mode_i  (front_job_q.params.rm_mode),
      .limit_i    (front_limit_q),
      .n_pc_i     (front_job_q.params.n_pc),
      .n_pc_wm_i  (front_job_q.params.n_pc_wm),
      .done_o     (stream_done),
      .info_rank_o(stream_info_rank),
      .pc_rank_o  (stream_pc_rank),
      .wm_valid_o (stream_wm_valid),
      .wm_pos_o   (stream_wm_pos),
      .last_pc_o  (stream_last_pc)
  );

  // --------------------------------------------------------------------------
  // Handed-off job
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q       <= '0;
      limit_q     <= '0;
      job_known_q <= 1'b0;
      info_rank_q <= '0;
      pc_rank_q   <= '0;
      wm_valid_q  <= 1'b0;
      wm_pos_q    <= '0;
      last_pc_q   <= '0;
    end else if (handoff) begin
      job_q       <= front_job_q;
      limit_q     <= front_limit_q;
      job_known_q <= front_known;
      info_rank_q <= stream_info_rank;
      pc_rank_q   <= stream_pc_rank;
      wm_valid_q  <= stream_wm_valid;
      wm_pos_q    <= stream_wm_pos;
      last_pc_q   <= stream_last_pc;
    end
  end

  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE:   if (handoff) state_d = front_known ? ST_KNOWN : ST_NODES;
      ST_KNOWN:  if (known_done) state_d = ST_NODES;
      ST_NODES:  if (absorbed_q == chunks && pending_q == '0) state_d = ST_ROOT;
      ST_ROOT:   state_d = core_target ? ST_INFO : ST_PARAMS;
      ST_INFO:   if (info_done) state_d = ST_PARAMS;
      ST_PARAMS: state_d = ST_DONE;
      default:   state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign info_start = state_q == ST_ROOT && core_target;

  // --------------------------------------------------------------------------
  // Known leaves
  // --------------------------------------------------------------------------

  // A job with known bits takes one more pass over its chunks before the
  // node map, which marks the known leaves from the leaf types alone.
  gw_construct_known u_known (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (stream_start && front_known),
      .k_i          (front_job_q.params.k),
      .downlink_i   (!front_job_q.params.uplink),
      .mask_i       (front_job_q.known_mask),
      .value_i      (front_job_q.known_value),
      .busy_o       (known_busy),
      .load_i       (handoff && front_known),
      .chunks_i     (chunks),
      .chunk_valid_i(chunk_valid && state_q == ST_KNOWN),
      .chunk_index_i(chunk_index),
      .chunk_leaf_i (chunk_leaf),
      .done_o       (known_done),
      .rd_valid_i   (job_known_q),
      .rd_chunk_i   (feed_d[CHUNK_IDX_W-1:0]),
      .rd_known_o   (known_flags),
      .rd_value_o   (known_values)
  );

  // the flags of feed_q were read in the cycle before, from feed_d
  assign feed_known = (job_known_q && state_q != ST_KNOWN) ? known_flags : '0;
  assign feed_value = (job_known_q && state_q != ST_KNOWN) ? known_values : '0;

  // --------------------------------------------------------------------------
  // Chunk classification, once for the node map and once for the table
  // --------------------------------------------------------------------------

  assign feed_valid = (state_q == ST_KNOWN || state_q == ST_NODES || state_q == ST_INFO) &&
      feed_q != chunks;

  always_comb begin
    feed_d = feed_q;
    if (state_q == ST_IDLE || state_q == ST_ROOT || (state_q == ST_KNOWN && known_done)) begin
      feed_d = '0;
    end else if (feed_valid && feed_ready) begin
      feed_d = feed_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_q <= '0;
    end else begin
      feed_q <= feed_d;
    end
  end

  gw_construct_chunk u_chunk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (feed_valid),
      .in_ready_o (feed_ready),
      .in_chunk_i (feed_q[CHUNK_IDX_W-1:0]),
      .in_known_i (feed_known),
      .in_value_i (feed_value),
      .n_log2_i   (n_log2),
      .e_len_i    (job_q.params.e_seg),
      .rm_mode_i  (job_q.params.rm_mode),
      .limit_i    (limit_q),
      .info_rank_i(info_rank_q),
      .pc_rank_i  (pc_rank_q),
      .has_pc_i   (has_pc),
      .wm_valid_i (wm_valid_q),
      .wm_pos_i   (wm_pos_q),
      .last_pc_i  (last_pc_q),
      .sc_rate0_i (job_q.sc_rate0),
      .sc_rate1_i (job_q.sc_rate1),
      .sc_rep_i   (job_q.sc_rep),
      .sc_spc_i   (job_q.sc_spc),
      .out_valid_o(chunk_valid),
      .out_ready_i(chunk_ready),
      .out_chunk_o(chunk_index),
      .out_leaf_o (chunk_leaf),
      .out_value_o(chunk_value),
      .out_node_o (chunk_node),
      .out_cost_o (chunk_cost)
  );

  always_comb begin
    case (state_q)
      ST_KNOWN: chunk_ready = 1'b1;
      ST_NODES: chunk_ready = absorb;
      ST_INFO:  chunk_ready = info_chunk_ready;
      default:  chunk_ready = 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Node map words
  // --------------------------------------------------------------------------

  // The encoder keeps two bits per leaf, so its words drop the top bit of
  // every entry. Leaf types fit in the low two bits, and only a known leaf
  // sets the top bit, which encode jobs never have.
  function automatic logic [SLOT_WR_W-1:0] map_word(
      input logic [CHUNK-1:0][NODE_TYPE_W-1:0] entries, input logic narrow);
    logic [SLOT_WR_W-1:0] word;
    word = '0;
    for (int unsigned entry = 0; entry < CHUNK; entry++) begin
      if (narrow) begin
        word[2*entry+:2] = entries[entry][1:0];
      end else begin
        word[NODE_TYPE_W*entry+:NODE_TYPE_W] = entries[entry];
      end
    end
    return word;
  endfunction

  for (genvar lane = 0; lane < CHUNK; lane++) begin : g_leaf_entry
    assign chunk_leaf_entry[lane] = {chunk_value[lane], chunk_leaf[lane]};
  end

  // A stage with 64 or more nodes fills whole words from line_q, one chunk's
  // share at a time. Smaller stages share word 0 with the root.
  assign absorb = state_q == ST_NODES && chunk_valid && pending_q == '0;

  always_comb begin
    line_write = 1'b0;
    line_stage = '0;
    for (int unsigned stage = LINE_STAGES; stage >= 1; stage--) begin
      if (pending_q[stage]) begin
        line_write = 1'b1;
        line_stage = ($clog2(LINE_STAGES + 1))'(stage);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      absorbed_q <= '0;
      cost_q     <= '0;
      pending_q  <= '0;
    end else if (state_q == ST_IDLE) begin
      absorbed_q <= '0;
      cost_q     <= '0;
      pending_q  <= '0;
    end else if (absorb) begin
      absorbed_q <= absorbed_q + 1'b1;
      cost_q     <= cost_q + CYCLES_W'(chunk_cost);
      for (int unsigned stage = 1; stage <= LINE_STAGES; stage++) begin
        if (core_target && 32'(n_log2) >= stage + CHUNK_LOG2) begin
          pending_q[stage] <= (32'(chunk_index) & ((1 << stage) - 1)) == (1 << stage) - 1;
        end
      end
    end else if (line_write) begin
      pending_q[line_stage] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    root_src_t source;
    if (state_q == ST_IDLE) begin
      root_word_q <= '0;
    end else if (absorb) begin
      for (int unsigned stage = 1; stage <= LINE_STAGES; stage++) begin
        if (32'(n_log2) >= stage + CHUNK_LOG2) begin
          for (int unsigned j = 0; j < (CHUNK >> stage); j++) begin
            line_q[stage][(32'(chunk_index) & ((1 << stage) - 1)) * (CHUNK >> stage) + j] <= chunk_node[(CHUNK >> stage) + j];
          end
          pending_addr_q[stage] <= SLOT_ADDR_W'((32'(1) << (32'(n_log2) - stage - CHUNK_LOG2)) +
                                               (32'(chunk_index) >> stage));
        end
      end

      // stages below 64 nodes, and the leaves when N = 32
      for (int unsigned entry = 0; entry < CHUNK; entry++) begin
        source = root_source(n_log2, entry);
        if (source.valid && source.chunk == chunk_index && (core_target || source.leaf)) begin
          root_word_q[entry] <= source.leaf ? chunk_leaf_entry[source.node] : chunk_node[source.node];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Information table
  // --------------------------------------------------------------------------

  gw_construct_info u_info (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (info_start),
      .chunks_i     (chunks),
      .k_i          (job_q.params.k),
      .a_seg_i      (job_q.params.a_seg),
      .downlink_i   (!job_q.params.uplink),
      .crc_type_i   (job_q.params.crc_type),
      .known_mask_i (job_q.known_mask),
      .known_value_i(job_q.known_value),
      .chunk_valid_i(chunk_valid && state_q == ST_INFO),
      .chunk_ready_o(info_chunk_ready),
      .chunk_leaf_i (chunk_leaf),
      .chunk_value_i(chunk_value),
      .chunk_node_i (chunk_node),
      .wr_valid_o   (info_wr_valid),
      .wr_addr_o    (info_wr_addr),
      .wr_data_o    (info_wr_data),
      .done_o       (info_done)
  );

  // --------------------------------------------------------------------------
  // Cycle count
  // --------------------------------------------------------------------------

  always_comb begin
    root_cost = cost_q;
    if (32'(n_log2) > CHUNK_LOG2) root_cost = cost_q + upper_cost(n_log2, LANES);
  end

  // --------------------------------------------------------------------------
  // Slot writes
  // --------------------------------------------------------------------------

  always_comb begin
    slot_params_t params_word;

    params_word = '0;
    params_word.crc_expected = (job_q.job_type[1:0] == JOB_DEC_DCI[1:0]) ?
                               DCI_SYNDROME[job_q.params.k[7:0]*CRC_MAX_W+:CRC_MAX_W] : '0;
    params_word.info_count = job_q.params.k;
    params_word.last_pc = K_W'(last_pc_q);
    params_word.has_pc = has_pc;
    params_word.params = job_q.params;
    params_word.job_type = job_q.job_type;

    wr_valid_d = 1'b0;
    wr_d = '0;
    wr_d.slot = job_q.slot;
    case (state_q)
      ST_NODES: begin
        if (absorb && 32'(n_log2) >= CHUNK_LOG2) begin
          wr_valid_d = 1'b1;
          wr_d.mem   = SLOT_MEM_NODEMAP;
          wr_d.addr  = SLOT_ADDR_W'((32'(1) << (32'(n_log2) - CHUNK_LOG2)) + 32'(chunk_index));
          wr_d.data  = map_word(chunk_leaf_entry, !core_target);
        end else if (!absorb && line_write) begin
          wr_valid_d = 1'b1;
          wr_d.mem   = SLOT_MEM_NODEMAP;
          wr_d.addr  = pending_addr_q[line_stage];
          wr_d.data  = map_word(line_q[line_stage], 1'b0);
        end
      end
      ST_ROOT: begin
        wr_valid_d = core_target || 32'(n_log2) < CHUNK_LOG2;
        wr_d.mem   = SLOT_MEM_NODEMAP;
        wr_d.addr  = '0;
        wr_d.data  = map_word(root_word_q, !core_target);
      end
      ST_INFO: begin
        wr_valid_d = info_wr_valid;
        wr_d.mem   = SLOT_MEM_INFO;
        wr_d.addr  = info_wr_addr;
        wr_d.data  = info_wr_data;
      end
      ST_PARAMS: begin
        wr_valid_d = 1'b1;
        wr_d.mem   = SLOT_MEM_PARAMS;
        wr_d.addr  = '0;
        wr_d.data  = SLOT_WR_W'(params_word);
      end
      default: ;
    endcase
  end

  assign wr_port = core_target ? TARGET_W'(job_q.target) : TARGET_W'(NUM_CORES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q      <= 1'b0;
      slot_wr_valid_o <= '0;
    end else begin
      wr_valid_q      <= wr_valid_d;
      slot_wr_valid_o <= wr_valid_d ? (NUM_CORES + 1)'(1) << wr_port : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_d) wr_q <= wr_d;
  end

  assign slot_wr_o = wr_q;

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= state_q == ST_DONE;
      if (state_q == ST_PARAMS) begin
        done_q.target <= job_q.target;
        done_q.slot <= job_q.slot;
        done_q.cycles <= core_target ? root_cost + CYCLES_W'(COST_SELECT) : enc_cycles(
            job_q.params
        );
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o       = done_q;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  `GW_ASSERT_HANDSHAKE(a_req, req_valid_i, req_ready_o, req_i, clk_i, rst_ni)
  `GW_ASSERT_ONEHOT0(a_wr_onehot, slot_wr_valid_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_wr_idle, wr_valid_d && state_q == ST_IDLE, clk_i, rst_ni)
  `GW_ASSERT_NEVER(
      a_core_type,
      handoff && front_job_q.target != TGT_ENC && !gw_cfg_pkg::DEC_TYPES[front_job_q.job_type[2:0]],
      clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_req_target, req_valid_i && req_ready_o && (req_i.target != TGT_ENC) &&
                   (32'(req_i.target) >= NUM_CORES), clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_wr_port, wr_valid_d && core_target && (32'(wr_port) >= NUM_CORES), clk_i,
                   rst_ni)
  `GW_ASSERT_NEVER(a_info_early, info_wr_valid && state_q != ST_INFO, clk_i, rst_ni)
  `GW_ASSERT_KNOWN(a_done_known, done_valid_o, clk_i, rst_ni)

  // The front waits for the stream alone. The mask by information index is
  // ready eight cycles after the start, and no downlink stream ends before
  // thirteen.
  `GW_ASSERT_NEVER(a_known_late, stream_done && known_busy, clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_known_encode,
                   req_valid_i && req_ready_o && req_i.target == TGT_ENC && req_i.known_mask != '0,
                   clk_i, rst_ni)
  `GW_ASSERT_NEVER(a_known_payload,
                   req_valid_i && req_ready_o && (req_i.known_mask & ~req_payload) != '0, clk_i,
                   rst_ni)
  `GW_COVER(c_pending_line, line_write && chunk_valid, clk_i, rst_ni)
  `GW_COVER(c_known_pass, state_q == ST_KNOWN && known_done && chunks != (CHUNK_IDX_W + 1)'(1),
            clk_i, rst_ni)
  `GW_COVER(c_known_front, stream_start && front_known && job_known_q && state_q != ST_IDLE, clk_i,
            rst_ni)

  // cost widths against the build's fork cost
  // The largest chunk has an information bit in every leaf and no shortcut,
  // with its root reading the channel buffer. A Rate-1 or SPC chunk costs less.
  // The decode bound counts every operation at the cost of a root read.
  localparam int unsigned CHUNK_COST_MAX = CHUNK * COST_FORK + 2 * (CHUNK - 1) + 2 * COST_READ_LAT;
  localparam int unsigned DECODE_COST_MAX = gw_cfg_pkg::NMAX_DEC * COST_FORK +
      2 * (gw_cfg_pkg::NMAX_DEC - 1) * (gw_cfg_pkg::NMAX_DEC / (2 * LANES) + 1 + COST_READ_LAT) +
      COST_SELECT;

  if (CHUNK_COST_MAX >= (1 << NODE_COST_W)) begin : g_chunk_cost_check
    $error("gw_construct: NODE_COST_W too narrow for the chunk cost bound");
  end
  if (DECODE_COST_MAX >= (1 << CYCLES_W)) begin : g_decode_cost_check
    $error("gw_construct: CYCLES_W too narrow for the decode cost bound");
  end

endmodule
