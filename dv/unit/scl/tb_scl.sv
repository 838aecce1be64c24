// ============================================================================
// tb_scl.sv : gw_scl unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_scl;

  import gw_pkg::*;

  localparam int unsigned LANES = gw_cfg_pkg::LANES;
  localparam int unsigned LMAX = gw_cfg_pkg::LMAX;
  localparam int unsigned NMAX_DEC = gw_cfg_pkg::NMAX_DEC;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned FILE_SLOTS = (LMAX > 8) ? LMAX : 8;

  // ---------------------------------------------------------------------------
  // Case storage
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned               at;
    logic [1:0]                kind;
    logic                      crc;
    logic                      spc;
    logic                      known;
    logic                      known_value;
    logic [LMAX-1:0]           mismatch;
    logic                      first;
    logic                      last;
    logic [2:0]                stage;
    logic [6:0]                rotate;
    logic [LEAF_W-1:0]         leaf;
    logic [LMAX-1:0][PM_W-1:0] pen0;
    logic [LMAX-1:0][PM_W-1:0] pen1;
  } expect_evt_t;

  typedef struct packed {
    logic [LMAX-1:0][LIST_SLOT_W-1:0] parent;
    logic [LMAX-1:0]                  bits;
  } expect_surv_t;

  class scl_case;
    int unsigned                             n_log2;
    int unsigned                             list_size;
    int unsigned                             slot;
    int unsigned                             half;
    int unsigned                             done_at;
    int unsigned                             map_addr                [$];
    logic         [SLOT_WR_W-1:0]            map_data                [$];
    int unsigned                             llr_group               [$];
    logic         [         47:0]            llr_data                [$];
    expect_evt_t                             events                  [$];
    logic         [     LMAX-1:0]            pc_bits[int unsigned];
    expect_surv_t                            survs[int unsigned];
    spc_fork_t    [     LMAX-1:0]            spc_forks[int unsigned];
    logic         [     LMAX-1:0][LANES-1:0] spc_bits[int unsigned];
  endclass

  scl_case                         cases         [$];

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                            clk;
  logic                            rst_n;
  logic                            slot_wr_valid;
  slot_wr_t                        slot_wr;
  logic                            llr_wr_valid;
  llr_wr_t                         llr_wr;
  logic                            start;
  core_job_t                       job;
  logic                            evt_valid;
  dec_evt_t                        evt;
  logic      [LMAX-1:0][ PM_W-1:0] pen0;
  logic      [LMAX-1:0][ PM_W-1:0] pen1;
  logic      [LMAX-1:0]            mismatch;
  logic      [LMAX-1:0]            pc_bit;
  logic                            surv_valid;
  surv_t     [LMAX-1:0]            surv;
  logic      [LMAX-1:0][LANES-1:0] spc_x;
  spc_fork_t [LMAX-1:0]            spc_fork;
  logic                            walk_done;
  logic                            busy;

  gw_scl #(
      .LANES   (LANES),
      .LMAX    (LMAX),
      .NMAX_DEC(NMAX_DEC)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clk_on_i       (1'b0),
      .slot_wr_valid_i(slot_wr_valid),
      .slot_wr_i      (slot_wr),
      .llr_wr_valid_i (llr_wr_valid),
      .llr_wr_i       (llr_wr),
      .start_i        (start),
      .job_i          (job),
      .evt_valid_o    (evt_valid),
      .evt_o          (evt),
      .pen0_o         (pen0),
      .pen1_o         (pen1),
      .mismatch_o     (mismatch),
      .pc_bit_i       (pc_bit),
      .surv_valid_i   (surv_valid),
      .surv_i         (surv),
      .spc_x_o        (spc_x),
      .spc_fork_o     (spc_fork),
      .walk_done_o    (walk_done),
      .busy_o         (busy)
  );

  // ---------------------------------------------------------------------------
  // Slot compares
  // ---------------------------------------------------------------------------

  // Slots at or above the list size are gated and hold their last values,
  // which the sorter masks, so only the slots of the list are compared.
  function automatic bit flags_match(input logic [LMAX-1:0] seen, input logic [LMAX-1:0] want,
                                     input int unsigned list_size);
    for (int unsigned slot = 0; slot < LMAX && slot < list_size; slot++) begin
      if (seen[slot] !== want[slot]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit slots_match(input logic [LMAX-1:0][PM_W-1:0] seen,
                                     input logic [LMAX-1:0][PM_W-1:0] want,
                                     input int unsigned list_size);
    for (int unsigned slot = 0; slot < LMAX && slot < list_size; slot++) begin
      if (seen[slot] !== want[slot]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit forks_match(input spc_fork_t [LMAX-1:0] seen,
                                     input spc_fork_t [LMAX-1:0] want,
                                     input int unsigned list_size);
    for (int unsigned slot = 0; slot < LMAX && slot < list_size; slot++) begin
      if (seen[slot] !== want[slot]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit bits_match(input logic [LMAX-1:0][LANES-1:0] seen,
                                    input logic [LMAX-1:0][LANES-1:0] want,
                                    input int unsigned list_size);
    for (int unsigned slot = 0; slot < LMAX && slot < list_size; slot++) begin
      if (seen[slot] !== want[slot]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Idle slot gates
  // ---------------------------------------------------------------------------

  // A slot at or above the list size of the running job must never see a
  // gate enable. The idle mask is taken from the job word driven here, not
  // from the core's own slot register.
  localparam int unsigned REGS_EN_W = 1024;

  logic [LMAX-1:0] idle_slots;
  logic [LMAX-1:0] idle_opened;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_slots <= '1;
    end else if (start) begin
      for (int unsigned slot = 0; slot < LMAX; slot++) begin
        idle_slots[slot] <= (slot >= 32'(job.list_size));
      end
    end
  end

  // the stage register gates are packed by gate and then by page
  always_comb begin
    logic [REGS_EN_W-1:0] regs_en;
    regs_en = REGS_EN_W'(u_dut.u_regs.gate_en);
    for (int unsigned slot = 0; slot < LMAX; slot++) begin
      logic opened;
      opened = u_dut.ptr_gate_en[slot] || (|u_dut.opnd_gate_en[slot]) || u_dut.node_gate_en[slot] ||
               u_dut.u_node.sum_en[slot] || u_dut.u_node.bits_en[slot] || u_dut.u_node.fork_en[slot] ||
               u_dut.u_psum.sums_en[slot] ||
               u_dut.u_spc.tree_a_en[slot] || u_dut.u_spc.tree_bc_en[slot] ||
               u_dut.u_spc.path_en[slot] || u_dut.u_spc.stage_en[slot];
      for (int unsigned index = slot; index < REGS_EN_W; index += LMAX) begin
        opened = opened || regs_en[index];
      end
      idle_opened[slot] = idle_slots[slot] && opened;
    end
  end

  always @(posedge clk) begin
    if (rst_n && (idle_opened != '0)) begin
      $display("ERROR cycle %0d: gate enable of idle slots %b", cycle, idle_opened);
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Case file
  // ---------------------------------------------------------------------------

  // whitespace-separated words of one line
  function automatic void split_words(input string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      if ((line[i] == " ") || (line[i] == "\t") || (line[i] == "\n") || (line[i] == "\r")) begin
        if (word.len() != 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, line.substr(i, i)};
      end
    end
    if (word.len() != 0) words.push_back(word);
  endfunction

  task automatic read_cases(input string path);
    int      fd;
    string   line;
    string   word;
    scl_case current;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open case file %s", path);
      $finish;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      void'($sscanf(line, "%s", word));
      case (word)
        "case": begin
          current = new();
          void'($sscanf(
              line,
              "case %d %d %d %d",
              current.n_log2,
              current.list_size,
              current.slot,
              current.half
          ));
        end
        "map": begin
          int unsigned addr;
          logic [SLOT_WR_W-1:0] data;
          void'($sscanf(line, "map %h %h", addr, data));
          current.map_addr.push_back(addr);
          current.map_data.push_back(data);
        end
        "llr": begin
          int unsigned group;
          logic [47:0] data;
          void'($sscanf(line, "llr %h %h", group, data));
          current.llr_group.push_back(group);
          current.llr_data.push_back(data);
        end
        "evt": begin
          expect_evt_t item;
          string       words[$];
          split_words(line, words);
          if (words.size() < 9 + 2 * FILE_SLOTS) begin
            $display("TEST FAILED: short event line %s", line);
            $finish;
          end
          item        = '0;
          item.at     = words[1].atoi();
          item.kind   = 2'(words[2].atoi());
          item.crc    = 1'(words[3].atoi());
          item.first  = 1'(words[4].atoi());
          item.last   = 1'(words[5].atoi());
          item.stage  = 3'(words[6].atoi());
          item.rotate = 7'(words[7].atoi());
          item.leaf   = LEAF_W'(words[8].atoi());
          for (int slot = 0; slot < LMAX; slot++) begin
            item.pen0[slot] = PM_W'(words[9+slot].atohex());
            item.pen1[slot] = PM_W'(words[9+FILE_SLOTS+slot].atohex());
          end
          if (words.size() > 9 + 2 * FILE_SLOTS) item.spc = 1'(words[9+2*FILE_SLOTS].atoi());
          if (words.size() > 12 + 2 * FILE_SLOTS) begin
            item.known       = 1'(words[10+2*FILE_SLOTS].atoi());
            item.known_value = 1'(words[11+2*FILE_SLOTS].atoi());
            item.mismatch    = LMAX'(words[12+2*FILE_SLOTS].atohex());
          end
          current.events.push_back(item);
        end
        "pc": begin
          int unsigned at;
          int unsigned mask;
          void'($sscanf(line, "pc %d %h", at, mask));
          current.pc_bits[at] = LMAX'(mask);
        end
        "surv": begin
          expect_surv_t item;
          string        words[$];
          int unsigned  at;
          split_words(line, words);
          if (words.size() < 3 + FILE_SLOTS) begin
            $display("TEST FAILED: short survivor line %s", line);
            $finish;
          end
          at = words[1].atoi();
          for (int slot = 0; slot < LMAX; slot++) begin
            item.parent[slot] = LIST_SLOT_W'(words[2+slot].atoi());
          end
          item.bits = LMAX'(words[2+FILE_SLOTS].atohex());
          current.survs[at] = item;
        end
        "spcf": begin
          spc_fork_t [LMAX-1:0] views;
          string                words [$];
          split_words(line, words);
          if (words.size() < 2 + FILE_SLOTS) begin
            $display("TEST FAILED: short SPC fork line %s", line);
            $finish;
          end
          for (int slot = 0; slot < LMAX; slot++) begin
            views[slot] = spc_fork_t'(words[2+slot].atohex());
          end
          current.spc_forks[words[1].atoi()] = views;
        end
        "spcx": begin
          logic  [LMAX-1:0][LANES-1:0] codes;
          string                       words [$];
          split_words(line, words);
          if (words.size() < 2 + FILE_SLOTS) begin
            $display("TEST FAILED: short SPC code line %s", line);
            $finish;
          end
          for (int slot = 0; slot < LMAX; slot++) begin
            logic [63:0] value;
            void'($sscanf(words[2+slot], "%h", value));
            codes[slot] = LANES'(value);
          end
          current.spc_bits[words[1].atoi()] = codes;
        end
        "done": begin
          void'($sscanf(line, "done %d", current.done_at));
        end
        "end":   cases.push_back(current);
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Table and LLR loading
  // ---------------------------------------------------------------------------

  task automatic load_case(input scl_case item);
    slot_params_t params;
    int           count;

    params = '0;
    params.params.n_log2 = NLOG_W'(item.n_log2);

    count = (item.map_addr.size() > item.llr_group.size()) ? item.map_addr.size() : item.llr_group.size();
    @(negedge clk);
    slot_wr_valid = 1'b1;
    slot_wr       = '0;
    slot_wr.slot  = 1'(item.slot);
    slot_wr.mem   = SLOT_MEM_PARAMS;
    slot_wr.data  = SLOT_WR_W'(params);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      slot_wr_valid = (i < item.map_addr.size());
      if (slot_wr_valid) begin
        slot_wr.mem  = SLOT_MEM_NODEMAP;
        slot_wr.addr = SLOT_ADDR_W'(item.map_addr[i]);
        slot_wr.data = SLOT_WR_W'(item.map_data[i]);
      end
      llr_wr_valid = (i < item.llr_group.size());
      if (llr_wr_valid) begin
        llr_wr.half = 1'(item.half);
        llr_wr.addr = GROUP_ADDR_W'(item.llr_group[i]);
        llr_wr.data = item.llr_data[i];
      end
    end
    @(negedge clk);
    slot_wr_valid = 1'b0;
    llr_wr_valid  = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Decode and compare
  // ---------------------------------------------------------------------------

  task automatic run_case(input int index, input scl_case item);
    int unsigned next_evt;
    int unsigned checked;

    next_evt = 0;
    checked  = 0;
    @(negedge clk);
    start         = 1'b1;
    job           = '0;
    job.slot      = 1'(item.slot);
    job.half      = 1'(item.half);
    job.list_size = LIST_W'(item.list_size);

    for (int unsigned at = 0; at <= item.done_at + 2; at++) begin
      surv_valid = item.survs.exists(at);
      surv       = '0;
      if (surv_valid) begin
        for (int slot = 0; slot < LMAX; slot++) begin
          surv[slot].parent    = item.survs[at].parent[slot];
          surv[slot].bit_value = item.survs[at].bits[slot];
        end
      end
      pc_bit = item.pc_bits.exists(at) ? item.pc_bits[at] : LMAX'($urandom);
      #1;

      if ((next_evt < item.events.size()) && (item.events[next_evt].at == at)) begin
        expect_evt_t want;
        want = item.events[next_evt];
        if (!evt_valid) begin
          $display("ERROR case %0d cycle %0d: event %0d missing (leaf %0d)", index, at, next_evt,
                   want.leaf);
          errors++;
        end else if ((evt.kind != dec_kind_e'(want.kind)) || (evt.crc != want.crc) ||
                     (evt.spc != want.spc) ||
                     (evt.node_first != want.first) || (evt.node_last != want.last) ||
                     (evt.stage != want.stage) || (evt.rotate != want.rotate) || (evt.leaf != want.leaf)) begin
          $display(
              "ERROR case %0d cycle %0d: event %0d is %p, expected kind %0d crc %0d first %0d last %0d stage %0d rotate %0d leaf %0d",
              index, at, next_evt, evt, want.kind, want.crc, want.first, want.last, want.stage,
              want.rotate, want.leaf);
          errors++;
        end else if ((evt.known != want.known) || (want.known && (evt.known_value != want.known_value))) begin
          $display("ERROR case %0d cycle %0d: event %0d leaf %0d known %0d value %0d, expected %0d %0d",
                   index, at, next_evt, want.leaf, evt.known, evt.known_value, want.known,
                   want.known_value);
          errors++;
        end else if (want.known && !flags_match(mismatch, want.mismatch, item.list_size)) begin
          $display("ERROR case %0d cycle %0d: event %0d leaf %0d mismatches %b, expected %b", index,
                   at, next_evt, want.leaf, mismatch, want.mismatch);
          errors++;
        end else if (!slots_match(pen0, want.pen0, item.list_size) ||
                     !slots_match(pen1, want.pen1, item.list_size)) begin
          $display("ERROR case %0d cycle %0d: event %0d leaf %0d penalties %h %h, expected %h %h",
                   index, at, next_evt, want.leaf, pen0, pen1, want.pen0, want.pen1);
          errors++;
        end
        next_evt++;
        checked++;
      end else if (evt_valid) begin
        $display("ERROR case %0d cycle %0d: unexpected event %p", index, at, evt);
        errors++;
      end

      // fork view of every parent slot and the code bits after the map
      if (item.spc_forks.exists(at) && !forks_match(spc_fork, item.spc_forks[at], item.list_size)) begin
        $display("ERROR case %0d cycle %0d: SPC fork view %h, expected %h", index, at, spc_fork,
                 item.spc_forks[at]);
        errors++;
      end
      if (item.spc_bits.exists(at) && !bits_match(spc_x, item.spc_bits[at], item.list_size)) begin
        $display("ERROR case %0d cycle %0d: SPC code bits %h, expected %h", index, at, spc_x,
                 item.spc_bits[at]);
        errors++;
      end

      if (walk_done != (at == item.done_at)) begin
        $display("ERROR case %0d cycle %0d: walk_done %0d, expected at cycle %0d", index, at,
                 walk_done, item.done_at);
        errors++;
      end
      if (busy != (at <= item.done_at)) begin
        $display("ERROR case %0d cycle %0d: busy %0d", index, at, busy);
        errors++;
      end
      if (errors > 20) begin
        $display("TEST FAILED: too many errors");
        $finish;
      end

      @(negedge clk);
      start = 1'b0;
    end
    surv_valid = 1'b0;

    if (next_evt != item.events.size()) begin
      $display("ERROR case %0d: %0d of %0d events seen", index, next_evt, item.events.size());
      errors++;
    end
    $display("case %0d: N %0d L %0d, %0d events, %0d cycles", index, 1 << item.n_log2,
             item.list_size, checked, item.done_at);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    string path;

    cycle         = 0;
    errors        = 0;
    rst_n         = 1'b0;
    slot_wr_valid = 1'b0;
    slot_wr       = '0;
    llr_wr_valid  = 1'b0;
    llr_wr        = '0;
    start         = 1'b0;
    job           = '0;
    pc_bit        = '0;
    surv_valid    = 1'b0;
    surv          = '0;

    if (!$value$plusargs("cases=%s", path)) begin
      $display("TEST FAILED: no +cases file");
      $finish;
    end
    read_cases(path);
    if (cases.size() == 0) begin
      $display("TEST FAILED: no cases in %s", path);
      $finish;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // the next job's tables and LLRs go in while the current one decodes
    load_case(cases[0]);
    for (int index = 0; index < cases.size(); index++) begin
      fork
        run_case(index, cases[index]);
        if (index + 1 < cases.size()) load_case(cases[index+1]);
      join
      repeat (COST_TURNAROUND) @(negedge clk);
    end

    if (errors == 0) begin
      $display("TEST PASSED: %0d cases", cases.size());
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
