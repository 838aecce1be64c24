// ============================================================================
// gw_construct_pkg.sv : code construction sizes and helpers
// ============================================================================

package gw_construct_pkg;

  import gw_pkg::*;
  import gw_tables_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned POS_W = LEAF_W;
  localparam int unsigned STREAM_LANES = 8;
  localparam int unsigned ROW_W = POS_W - $clog2(STREAM_LANES);
  localparam int unsigned CHUNK = NODES_PER_WR;
  localparam int unsigned CHUNK_LOG2 = $clog2(CHUNK);
  localparam int unsigned CHUNK_IDX_W = POS_W - CHUNK_LOG2;
  localparam int unsigned CHUNKS_MAX = NMAX / CHUNK;
  localparam int unsigned NODE_COST_W = 10;
  localparam int unsigned LIMIT_W = POS_W + 1;
  localparam int unsigned SEL_LANES = INFO_PER_WR;
  localparam int unsigned IL_IDX_W = $clog2(IL_MAX);

  // stages held in the chunk line buffers, one 64-entry word each
  localparam int unsigned LINE_STAGES = $clog2(NMAX) - CHUNK_LOG2;

  // per-leaf record in the classification pipeline
  typedef struct packed {
    logic                   frozen;
    logic                   info;
    logic                   rep;
    logic                   spc;
    logic                   after_pc;
    logic [NODE_COST_W-1:0] cost;
  } node_rec_t;

  // source of one entry of node-map word 0 in the chunk outputs
  typedef struct packed {
    logic                   valid;
    logic                   leaf;
    logic [CHUNK_IDX_W-1:0] chunk;
    logic [CHUNK_LOG2-1:0]  node;
  } root_src_t;

  // --------------------------------------------------------------------------
  // Pre-frozen positions
  // --------------------------------------------------------------------------

  function automatic logic [4:0] subblock_inverse(input logic [4:0] block);
    logic [4:0] index;
    index = '0;
    for (int unsigned i = 0; i < 32; i++) begin
      if (SUBBLOCK_PATTERN[i] == block) index = 5'(i);
    end
    return index;
  endfunction

  // puncturing limit of TS 38.212 section 5.4.1.1, ceil(3N/4 - E/2) or ceil(9N/16 - E/4)
  function automatic logic [LIMIT_W-1:0] punct_limit(input logic [NLOG_W-1:0] n_log2,
                                                     input logic [E_W-1:0] e_len);
    logic [E_W+3:0] n_size;
    logic [E_W+3:0] e_wide;
    logic [E_W+3:0] limit;
    n_size = (E_W + 4)'(1) << n_log2;
    e_wide = (E_W + 4)'(e_len);
    if (e_wide * 4 >= n_size * 3) begin
      limit = (n_size * 3 - e_wide * 2 + (E_W + 4)'(3)) >> 2;
    end else begin
      limit = (n_size * 9 - e_wide * 4 + (E_W + 4)'(15)) >> 4;
    end
    return LIMIT_W'(limit);
  endfunction

  function automatic logic prefrozen(input logic [POS_W-1:0] position,
                                     input logic [NLOG_W-1:0] n_log2, input logic [E_W-1:0] e_len,
                                     input rm_mode_e rm_mode, input logic [LIMIT_W-1:0] limit);
    logic [NLOG_W-1:0] shift;
    logic [ POS_W-1:0] offset_mask;
    logic [       4:0] block;
    logic [     E_W:0] source;
    logic [     E_W:0] n_size;
    shift = n_log2 - NLOG_W'(5);
    block = 5'(position >> shift);
    offset_mask = POS_W'((11'd1 << shift) - 11'd1);
    source = ((E_W + 1)'(subblock_inverse(block)) << shift) | (E_W + 1)'(position & offset_mask);
    n_size = (E_W + 1)'(1) << n_log2;
    case (rm_mode)
      RM_PUNCT:   return (source + (E_W + 1)'(e_len) < n_size) || ((LIMIT_W)'(position) < limit);
      RM_SHORTEN: return source >= (E_W + 1)'(e_len);
      default:    return 1'b0;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Node-map word 0
  // --------------------------------------------------------------------------

  // Word 0 holds every stage with fewer than 64 nodes. Entry x at stage s
  // comes from chunk (x - N/2^s) / (64/2^s), which depends on N alone.
  function automatic root_src_t root_source(input logic [NLOG_W-1:0] n_log2,
                                            input int unsigned entry);
    root_src_t   source;
    int unsigned first;
    int unsigned offset;
    source = '0;
    for (int unsigned stage = 0; stage <= CHUNK_LOG2; stage++) begin
      if (stage <= 32'(n_log2) && 32'(n_log2) - stage < CHUNK_LOG2) begin
        first  = 1 << (32'(n_log2) - stage);
        offset = entry - first;
        if (entry >= first && entry < 2 * first) begin
          source.valid = 1'b1;
          source.leaf  = stage == 0;
          source.chunk = CHUNK_IDX_W'(offset >> (CHUNK_LOG2 - stage));
          if (stage == 0) begin
            source.node = CHUNK_LOG2'(offset);
          end else begin
            source.node = CHUNK_LOG2'((CHUNK >> stage) + (offset & ((CHUNK >> stage) - 1)));
          end
        end
      end
    end
    return source;
  endfunction

  // --------------------------------------------------------------------------
  // Table reads
  // --------------------------------------------------------------------------

  // row of eight sequence entries, least reliable first
  function automatic logic [STREAM_LANES-1:0][POS_W-1:0] rel_row(input logic [NLOG_W-1:0] n_log2,
                                                                 input logic [ROW_W-1:0] row);
    logic [STREAM_LANES-1:0][POS_W-1:0] entries;
    logic [       POS_W-1:0]            index;
    for (int unsigned lane = 0; lane < STREAM_LANES; lane++) begin
      index = {row, 3'(lane)};
      case (n_log2)
        4'd5:    entries[lane] = REL_SEQ_32[index[4:0]];
        4'd6:    entries[lane] = REL_SEQ_64[index[5:0]];
        4'd7:    entries[lane] = REL_SEQ_128[index[6:0]];
        4'd8:    entries[lane] = REL_SEQ_256[index[7:0]];
        4'd9:    entries[lane] = REL_SEQ_512[index[8:0]];
        default: entries[lane] = REL_SEQ_1024[index];
      endcase
    end
    return entries;
  endfunction

  function automatic logic [CHUNK-1:0][POS_W-1:0] rank_row(input logic [CHUNK_IDX_W-1:0] chunk);
    logic [CHUNK-1:0][POS_W-1:0] ranks;
    for (int unsigned lane = 0; lane < CHUNK; lane++) begin
      ranks[lane] = REL_RANK[{chunk, CHUNK_LOG2'(lane)}];
    end
    return ranks;
  endfunction

  // --------------------------------------------------------------------------
  // CRC columns
  // --------------------------------------------------------------------------

  function automatic logic [CRC_MAX_W-1:0] crc_times_x(input logic [CRC_MAX_W-1:0] value,
                                                       input crc_type_e crc_type);
    logic [CRC_MAX_W-1:0] shifted;
    logic                 carry;
    shifted = value << 1;
    case (crc_type)
      CRC_11: begin
        carry   = value[CRC11_LEN-1];
        shifted = CRC_MAX_W'(shifted[CRC11_LEN-1:0] ^ (carry ? CRC_MAX_W'(CRC11_POLY) : '0));
      end
      CRC_6: begin
        carry   = value[CRC6_LEN-1];
        shifted = CRC_MAX_W'(shifted[CRC6_LEN-1:0] ^ (carry ? CRC_MAX_W'(CRC6_POLY) : '0));
      end
      default: begin
        carry   = value[CRC24C_LEN-1];
        shifted = shifted ^ (carry ? CRC24C_POLY : '0);
      end
    endcase
    return shifted;
  endfunction

  function automatic logic [CRC_MAX_W-1:0] crc_div_x(input logic [CRC_MAX_W-1:0] value,
                                                     input crc_type_e crc_type);
    logic [CRC_MAX_W-1:0] poly;
    logic [CRC_MAX_W-1:0] top;
    case (crc_type)
      CRC_11:  poly = CRC_MAX_W'(CRC11_POLY);
      CRC_6:   poly = CRC_MAX_W'(CRC6_POLY);
      default: poly = CRC24C_POLY;
    endcase
    top = CRC_MAX_W'(1) << (crc_length(crc_type) - 5'd1);
    return value[0] ? ((value ^ poly) >> 1) | top : value >> 1;
  endfunction

  // x^m mod g for m = 0 to NMAX - 1, entry m in bits [24m +: 24]
  function automatic logic [NMAX*CRC_MAX_W-1:0] crc_powers(input crc_type_e crc_type);
    logic [NMAX*CRC_MAX_W-1:0] table_bits;
    logic [     CRC_MAX_W-1:0] value;
    value = CRC_MAX_W'(1);
    for (int unsigned m = 0; m < NMAX; m++) begin
      table_bits[m*CRC_MAX_W+:CRC_MAX_W] = value;
      value                              = crc_times_x(value, crc_type);
    end
    return table_bits;
  endfunction

  // DCI expected syndrome per K, the sum of x^(K+j) mod g for j = 0 to 23
  function automatic logic [(IL_MAX+1)*CRC_MAX_W-1:0] dci_syndromes();
    logic [(IL_MAX+1)*CRC_MAX_W-1:0] table_bits;
    logic [           CRC_MAX_W-1:0] power;
    logic [           CRC_MAX_W-1:0] sum;
    logic [           CRC_MAX_W-1:0] term;
    table_bits = '0;
    power      = CRC_MAX_W'(1);
    for (int unsigned k = 0; k <= IL_MAX; k++) begin
      sum  = '0;
      term = power;
      for (int unsigned j = 0; j < CRC24C_LEN; j++) begin
        sum  = sum ^ term;
        term = crc_times_x(term, CRC_24C);
      end
      table_bits[k*CRC_MAX_W+:CRC_MAX_W] = sum;
      power = crc_times_x(power, CRC_24C);
    end
    return table_bits;
  endfunction

  // --------------------------------------------------------------------------
  // Costs
  // --------------------------------------------------------------------------

  // cost of the stages above the chunk roots, all ordinary
  function automatic logic [CYCLES_W-1:0] upper_cost(input logic [NLOG_W-1:0] n_log2,
                                                     input int unsigned lanes);
    logic [CYCLES_W-1:0] total;
    total = '0;
    for (int unsigned stage = CHUNK_LOG2 + 1; stage <= $clog2(NMAX); stage++) begin
      if (stage <= 32'(n_log2)) begin
        total = total + CYCLES_W'(2) * op_cost(NLOG_W'(stage), n_log2, lanes) *
            CYCLES_W'(1 << (32'(n_log2) - stage));
      end
    end
    return total;
  endfunction

  // --------------------------------------------------------------------------
  // Running counts, inclusive, in log-depth steps
  // --------------------------------------------------------------------------

  function automatic logic [CHUNK-1:0][CHUNK_LOG2:0] prefix_counts(input logic [CHUNK-1:0] mask);
    logic [CHUNK-1:0][CHUNK_LOG2:0] sums;
    logic [CHUNK-1:0][CHUNK_LOG2:0] next;
    for (int unsigned lane = 0; lane < CHUNK; lane++) begin
      sums[lane] = (CHUNK_LOG2 + 1)'(mask[lane]);
    end
    for (int unsigned span = 1; span < CHUNK; span = span << 1) begin
      next = sums;
      for (int unsigned lane = span; lane < CHUNK; lane++) begin
        next[lane] = sums[lane] + sums[lane-span];
      end
      sums = next;
    end
    return sums;
  endfunction

  // --------------------------------------------------------------------------
  // Payload bits of the segment
  // --------------------------------------------------------------------------

  // CRC input bits below a_seg, without the filler bit at 0
  function automatic logic [KNOWN_POS_W-1:0] payload_bits(input code_params_t params);
    logic [KNOWN_POS_W-1:0] bits;
    for (int unsigned c = 0; c < KNOWN_POS_W; c++) begin
      bits[c] = A_W'(c) < params.a_seg;
    end
    if (params.filler) bits[0] = 1'b0;
    return bits;
  endfunction

  // --------------------------------------------------------------------------
  // Lowest set bit, with a log-depth prefix OR in place of a carry chain
  // --------------------------------------------------------------------------

  function automatic logic [CHUNK-1:0] lowest_bit(input logic [CHUNK-1:0] mask);
    logic [CHUNK-1:0] below;
    below = mask << 1;
    for (int unsigned span = 1; span < CHUNK; span = span << 1) begin
      below = below | (below << span);
    end
    return mask & ~below;
  endfunction

  function automatic logic [IL_MAX-1:0] lowest_il_bit(input logic [IL_MAX-1:0] mask);
    logic [IL_MAX-1:0] below;
    below = mask << 1;
    for (int unsigned span = 1; span < IL_MAX; span = span << 1) begin
      below = below | (below << span);
    end
    return mask & ~below;
  endfunction

endpackage
