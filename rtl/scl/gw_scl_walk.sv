// ============================================================================
// gw_scl_walk.sv : node-map memory and tree walk sequencer
// ============================================================================

module gw_scl_walk
  import gw_pkg::*;
  import gw_scl_pkg::*;
#(
    parameter int unsigned LANES    = 64,
    parameter int unsigned NMAX_DEC = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     slot_wr_valid_i,
    input slot_wr_t slot_wr_i,

    input  logic              start_i,
    input  logic              start_slot_i,
    output logic [NLOG_W-1:0] start_n_log2_o,

    output logic op_valid_o,
    output op_t  op_o,
    input  logic op_pop_i
);

  `include "gw_assert.svh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES_LOG2 = $clog2(LANES);
  localparam int unsigned MAP_WORDS = (2 * NMAX_DEC + NODES_PER_WR - 1) / NODES_PER_WR;
  localparam int unsigned WORD_AW = (MAP_WORDS > 1) ? $clog2(MAP_WORDS) : 1;
  localparam int unsigned MAP_DEPTH = JOB_SLOTS * MAP_WORDS;
  localparam int unsigned MAP_AW = $clog2(MAP_DEPTH);
  localparam int unsigned MAP_W = NODE_TYPE_W * NODES_PER_WR;
  localparam int unsigned ENTRY_AW = $clog2(NODES_PER_WR);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_AW = $clog2(FIFO_DEPTH);

  typedef enum logic [1:0] {
    SEQ_IDLE   = 2'd0,
    SEQ_ENTER  = 2'd1,
    SEQ_G      = 2'd2,
    SEQ_FINISH = 2'd3
  } seq_state_e;

  // ---------------------------------------------------------------------------
  // Job-slot parameters
  // ---------------------------------------------------------------------------

  logic         [JOB_SLOTS-1:0][NLOG_W-1:0] slot_n_log2_q;
  slot_params_t                             params_word;

  assign params_word = slot_params_t'(slot_wr_i.data[$bits(slot_params_t)-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_n_log2_q <= '0;
    end else if (slot_wr_valid_i && (slot_wr_i.mem == SLOT_MEM_PARAMS) && (slot_wr_i.addr == '0)) begin
      slot_n_log2_q[slot_wr_i.slot] <= params_word.params.n_log2;
    end
  end

  assign start_n_log2_o = slot_n_log2_q[start_slot_i];

  // ---------------------------------------------------------------------------
  // Node map
  // ---------------------------------------------------------------------------

  logic              map_we;
  logic [MAP_AW-1:0] map_waddr;
  logic              map_re;
  logic [MAP_AW-1:0] map_raddr;
  logic [ MAP_W-1:0] map_rdata;

  assign map_we    = slot_wr_valid_i && (slot_wr_i.mem == SLOT_MEM_NODEMAP) &&
                     (32'(slot_wr_i.addr) < MAP_WORDS);
  assign map_waddr = MAP_AW'({slot_wr_i.slot, slot_wr_i.addr[WORD_AW-1:0]});

  gw_ram_1r1w #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(MAP_W)
  ) u_map (
      .clk_i  (clk_i),
      .we_i   (map_we),
      .waddr_i(map_waddr),
      .wdata_i(slot_wr_i.data[MAP_W-1:0]),
      .re_i   (map_re),
      .raddr_i(map_raddr),
      .rdata_o(map_rdata)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  seq_state_e              state_q;
  seq_state_e              state_d;
  logic       [NODE_W-1:0] node_q;
  logic       [NODE_W-1:0] node_d;
  logic       [NLOG_W-1:0] stage_q;
  logic       [NLOG_W-1:0] stage_d;
  logic       [NLOG_W-1:0] n_log2_q;
  logic                    slot_q;

  logic                    push;
  op_t                     push_op;
  logic                    fifo_full;
  node_e                   entry;
  logic       [NODE_W-1:0] read_node;
  logic       [NODE_W-1:0] leaf_mask;
  logic       [NODE_W-1:0] climb_node;
  logic       [NLOG_W-1:0] climb_stage;

  // count of trailing ones, the number of right-child levels that complete
  function automatic logic [NLOG_W-1:0] trailing_ones(input logic [NODE_W-1:0] value);
    logic [NLOG_W-1:0] count;
    logic              run;
    count = '0;
    run   = 1'b1;
    for (int unsigned i = 0; i < NODE_W; i++) begin
      run = run && value[i];
      if (run) count = count + NLOG_W'(1);
    end
    return count;
  endfunction

  assign entry       = node_e'(map_rdata[NODE_TYPE_W*node_q[ENTRY_AW-1:0]+:NODE_TYPE_W]);
  assign leaf_mask   = (NODE_W'(1) << n_log2_q) - NODE_W'(1);
  assign climb_stage = stage_q + trailing_ones(node_q);
  assign climb_node  = node_q >> trailing_ones(node_q);

  always_comb begin
    state_d   = state_q;
    node_d    = node_q;
    stage_d   = stage_q;
    push      = 1'b0;
    push_op   = '0;
    read_node = node_q << 1;
    map_re    = 1'b0;

    case (state_q)
      SEQ_ENTER: begin
        push_op.stage = stage_q;
        push_op.node  = node_q;
        push_op.leaf  = LEAF_W'((node_q << stage_q) & leaf_mask);
        if (stage_q == '0) begin
          push_op.kind       = OP_LEAF;
          push_op.leaf_type  = leaf_e'(entry[1:0]);
          push_op.leaf_value = entry[LEAF_VALUE_BIT];
        end else begin
          case (entry)
            NODE_RATE0: push_op.kind = OP_RATE0;
            NODE_RATE1: push_op.kind = OP_RATE1;
            NODE_REP:   push_op.kind = OP_REP;
            NODE_SPC:   push_op.kind = OP_SPC;
            default:    push_op.kind = OP_F;
          endcase
        end

        if (!fifo_full) begin
          push   = 1'b1;
          map_re = 1'b1;
          if (push_op.kind == OP_F) begin
            node_d  = node_q << 1;
            stage_d = stage_q - NLOG_W'(1);
          end else if (climb_node == '0) begin
            state_d = SEQ_FINISH;
          end else begin
            state_d = SEQ_G;
            node_d  = climb_node | NODE_W'(1);
            stage_d = climb_stage;
          end
        end
      end

      // G of the parent, then enter the right sibling
      SEQ_G: begin
        push_op.kind  = OP_G;
        push_op.stage = stage_q + NLOG_W'(1);
        push_op.node  = node_q >> 1;
        read_node     = node_q;
        if (!fifo_full) begin
          push    = 1'b1;
          map_re  = 1'b1;
          state_d = SEQ_ENTER;
        end
      end

      SEQ_FINISH: begin
        push_op.kind = OP_END;
        if (!fifo_full) begin
          push    = 1'b1;
          state_d = SEQ_IDLE;
        end
      end

      default: ;
    endcase

    // the root F is run by the executor, so the walk starts at node 2
    if (start_i) begin
      state_d   = SEQ_ENTER;
      node_d    = NODE_W'(2);
      stage_d   = start_n_log2_o - NLOG_W'(1);
      read_node = NODE_W'(2);
      map_re    = 1'b1;
      push      = 1'b0;
    end
  end

  assign map_raddr = MAP_AW'({start_i ? start_slot_i : slot_q, WORD_AW'(read_node >> ENTRY_AW)});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= SEQ_IDLE;
      node_q   <= '0;
      stage_q  <= '0;
      n_log2_q <= '0;
      slot_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      node_q  <= node_d;
      stage_q <= stage_d;
      if (start_i) begin
        n_log2_q <= start_n_log2_o;
        slot_q   <= start_slot_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operation queue
  // ---------------------------------------------------------------------------

  op_t  [FIFO_DEPTH-1:0] fifo_q;
  logic [   FIFO_AW-1:0] wr_ptr_q;
  logic [   FIFO_AW-1:0] rd_ptr_q;
  logic [     FIFO_AW:0] count_q;
  logic                  pop;

  assign fifo_full  = (count_q == (FIFO_AW + 1)'(FIFO_DEPTH));
  assign op_valid_o = (count_q != '0);
  assign op_o       = fifo_q[rd_ptr_q];
  assign pop        = op_pop_i && op_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (start_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + FIFO_AW'(1);
      if (pop) rd_ptr_q <= rd_ptr_q + FIFO_AW'(1);
      count_q <= count_q + (FIFO_AW + 1)'(push) - (FIFO_AW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) fifo_q[wr_ptr_q] <= push_op;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // shortcuts must fit in one lane vector
  `GW_ASSERT(
      shortcut_fits_a,
      (push && (push_op.kind inside {OP_RATE0, OP_REP, OP_RATE1, OP_SPC})) |-> (32'(push_op.stage) <= LANES_LOG2),
      clk_i, rst_ni)
  // only a known leaf carries a value bit
  `GW_ASSERT_NEVER(
      leaf_value_a,
      push && (push_op.kind == OP_LEAF) && entry[LEAF_VALUE_BIT] && (push_op.leaf_type != LEAF_KNOWN),
      clk_i, rst_ni)
  `GW_ASSERT_NEVER(spc_size_a, push && (push_op.kind == OP_SPC) && (push_op.stage < NLOG_W'(2)),
                   clk_i, rst_ni)
  `GW_ASSERT_NEVER(pop_empty_a, op_pop_i && !op_valid_o, clk_i, rst_ni)
  `GW_ASSERT_NEVER(start_busy_a, start_i && (state_q != SEQ_IDLE), clk_i, rst_ni)

endmodule
