// ============================================================================
// tb_llr_source.sv : demodulator LLR stream model
// ============================================================================

module tb_llr_source (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [31:0] cycle_i,
    input logic        gate_release_i,

    output logic [63:0] tdata_o,
    output logic [ 3:0] tuser_o,
    output logic        tlast_o,
    output logic        tvalid_o,
    input  logic        tready_i
);

  localparam int unsigned MAX_SEGMENTS = 256;

  typedef struct {
    int           id;
    logic [3:0]   tag;
    byte unsigned llr[$];
    int unsigned  gap_pct;
  } segment_t;

  segment_t    queue             [           $];
  int unsigned beat = 0;
  bit          presenting = 1'b0;

  // per segment id, -1 until seen
  int          hold_cycles       [MAX_SEGMENTS];
  longint      first_cycle       [MAX_SEGMENTS];
  longint      accept_cycle      [MAX_SEGMENTS];
  int unsigned last_beat_at      [MAX_SEGMENTS];
  bit          finished          [MAX_SEGMENTS];

  longint      count_beats = 0;
  longint      count_inner = 0;
  int unsigned dropped = 0;
  int          errors = 0;

  // a closed gate keeps the next first beat back until its release
  bit          gated = 1'b0;
  int          gate_wait = -1;
  int unsigned gate_delay = 0;

  initial begin
    tvalid_o = 1'b0;
    for (int i = 0; i < MAX_SEGMENTS; i++) begin
      hold_cycles[i]  = 0;
      first_cycle[i]  = -1;
      accept_cycle[i] = -1;
      last_beat_at[i] = 0;
      finished[i]     = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Queue access
  // --------------------------------------------------------------------------

  function automatic void push(int id, logic [3:0] tag, int unsigned gap_pct, byte unsigned llr[$]);
    segment_t segment;
    segment.id       = id;
    segment.tag      = tag;
    segment.gap_pct  = gap_pct;
    segment.llr      = llr;
    hold_cycles[id]  = 0;
    first_cycle[id]  = -1;
    accept_cycle[id] = -1;
    finished[id]     = 1'b0;
    queue.push_back(segment);
  endfunction

  // the gate opens by hand or delay cycles after gate_release_i
  function automatic void close_gate(int unsigned delay);
    gated      = 1'b1;
    gate_wait  = -1;
    gate_delay = delay;
  endfunction

  function automatic void release_gate(int unsigned delay);
    gate_wait = int'(delay);
  endfunction

  function automatic bit idle();
    return queue.size() == 0;
  endfunction

  function automatic int unsigned beats_of(int unsigned llrs);
    return (llrs + 7) / 8;
  endfunction

  // --------------------------------------------------------------------------
  // Beat engine
  // --------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // the source resets with the block, so queued segments are lost
      dropped += queue.size();
      queue.delete();
      beat       = 0;
      presenting = 1'b0;
      gated      = 1'b0;
      gate_wait  = -1;
      tvalid_o <= 1'b0;
      tlast_o  <= 1'b0;
      tdata_o  <= '0;
      tuser_o  <= '0;
    end else begin
      automatic bit accepted = presenting && tready_i;

      // accepted beat
      if (accepted) begin
        count_beats++;
        if (!tlast_o) count_inner++;
        if (beat == 0) accept_cycle[queue[0].id] = longint'(cycle_i);
        if (tlast_o) begin
          last_beat_at[queue[0].id] = cycle_i;
          finished[queue[0].id]     = 1'b1;
          void'(queue.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
        presenting = 1'b0;
      end else if (presenting && beat == 0) begin
        hold_cycles[queue[0].id]++;
      end

      if (gated && gate_wait < 0 && gate_release_i) gate_wait = int'(gate_delay);
      if (gated && gate_wait >= 0) begin
        if (gate_wait == 0) gated = 1'b0;
        else gate_wait--;
      end

      // next beat, held until accepted
      if (!presenting && queue.size() != 0 && !(gated && beat == 0)) begin
        if (($urandom % 100) >= queue[0].gap_pct) begin
          automatic logic [63:0] data = '0;
          automatic int unsigned total = queue[0].llr.size();
          for (int i = 0; i < 8; i++) begin
            if (beat * 8 + i < total) data[8*i+:8] = queue[0].llr[beat*8+i];
          end
          if (beat == 0) first_cycle[queue[0].id] = longint'(cycle_i);
          presenting = 1'b1;
          tdata_o <= data;
          tuser_o <= queue[0].tag;
          tlast_o <= (beat + 1 == beats_of(total));
        end
      end
      tvalid_o <= presenting;
    end
  end

endmodule
