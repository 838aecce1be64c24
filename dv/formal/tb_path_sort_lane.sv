// ============================================================================
// tb_path_sort_lane.sv : random sorter lane with its own reference
// ============================================================================

module tb_path_sort_lane
  import gw_pkg::*;
#(
    parameter int unsigned LMAX    = 8,
    parameter int unsigned VECTORS = 20000
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  int   seed_i,
    output logic done_o,
    output int   errors_o,
    output int   checked_o
);

  localparam int unsigned NumCand = 2 * LMAX;
  localparam int unsigned CandW = $clog2(NumCand);
  localparam int unsigned KeyW = 1 + PM_W + CandW;

  logic                          valid;
  logic [ LIST_W-1:0]            list_size;
  logic [NumCand-1:0]            cand_inf;
  logic [NumCand-1:0][ PM_W-1:0] cand_pm;
  logic                          out_valid;
  logic [   LMAX-1:0][CandW-1:0] sel;
  logic [   LMAX-1:0]            sel_inf;
  logic [   LMAX-1:0][ PM_W-1:0] sel_pm;

  gw_path_sort_formal #(
      .LMAX(LMAX)
  ) u_harness (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid),
      .list_size_i(list_size),
      .cand_inf_i (cand_inf),
      .cand_pm_i  (cand_pm),
      .valid_o    (out_valid),
      .sel_o      (sel),
      .sel_inf_o  (sel_inf),
      .sel_pm_o   (sel_pm)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------

  typedef struct {
    int unsigned          index[LMAX];
    logic infinite[LMAX];
    logic [PM_W-1:0]      metric[LMAX];
  } result_t;

  // The whole tie rule is one unsigned compare of {flag, metric, index}.
  function automatic result_t reference(input logic [LIST_W-1:0] list,
                                        input logic [NumCand-1:0] infinite,
                                        input logic [NumCand-1:0][PM_W-1:0] metric);
    result_t            result;
    logic    [KeyW-1:0] key    [NumCand];
    bit                 taken  [NumCand];
    for (int unsigned c = 0; c < NumCand; c++) begin
      key[c]   = {infinite[c], metric[c], CandW'(c)};
      taken[c] = 1'b0;
    end
    for (int unsigned r = 0; r < LMAX; r++) begin
      if (r < 32'(list)) begin
        int unsigned best;
        best = NumCand;
        for (int unsigned c = 0; c < NumCand; c++) begin
          if (!taken[c] && (best == NumCand || key[c] < key[best])) best = c;
        end
        taken[best]        = 1'b1;
        result.index[r]    = best;
        result.infinite[r] = infinite[best];
        result.metric[r]   = metric[best];
      end else begin
        result.index[r]    = 2 * r;
        result.infinite[r] = 1'b1;
        result.metric[r]   = metric[2*r];
      end
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  result_t pending[$];
  int      sent;

  // Metric styles: narrow range for ties, saturation edge, all equal, wide.
  function automatic logic [PM_W-1:0] draw_metric(input int style, input logic [PM_W-1:0] common);
    case (style)
      0:       return PM_W'($urandom_range(0, 3));
      1:       return PM_W'($urandom_range(PM_MAX - 3, PM_MAX));
      2:       return common;
      3:       return ($urandom_range(0, 1) != 0) ? PM_W'(PM_MAX) : PM_W'($urandom_range(0, 1));
      default: return PM_W'($urandom);
    endcase
  endfunction

  task automatic draw();
    int              style;
    int              live;
    logic [PM_W-1:0] common;
    style     = $urandom_range(0, 4);
    common    = PM_W'($urandom);
    list_size = LIST_W'($urandom_range(1, LMAX));
    live      = $urandom_range(0, LMAX);
    for (int unsigned p = 0; p < LMAX; p++) begin
      logic slot_inf;
      // mostly a finite prefix as the path manager keeps it, sometimes any mix
      slot_inf = ($urandom_range(0, 3) == 0) ? 1'($urandom) : (p >= live);
      for (int unsigned b = 0; b < 2; b++) begin
        cand_inf[2*p+b] = slot_inf;
        cand_pm[2*p+b]  = draw_metric(style, common);
      end
    end
    pending.push_back(reference(list_size, cand_inf, cand_pm));
  endtask

  initial begin
    void'($urandom(seed_i + int'(LMAX)));
    valid     = 1'b0;
    list_size = LIST_W'(1);
    cand_inf  = '0;
    cand_pm   = '0;
    done_o    = 1'b0;
    @(posedge rst_ni);
    while (sent < int'(VECTORS)) begin
      @(negedge clk_i);
      valid = ($urandom_range(0, 3) != 0);
      if (valid) begin
        draw();
        sent++;
      end
    end
    @(negedge clk_i);
    valid = 1'b0;
    repeat (4) @(negedge clk_i);
    if (pending.size() != 0) begin
      $display("%%Error: LMAX %0d, %0d results missing", LMAX, pending.size());
      errors_o++;
    end
    done_o = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------

  initial begin
    errors_o  = 0;
    checked_o = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni && out_valid) begin
      result_t want;
      if (pending.size() == 0) begin
        $display("%%Error: LMAX %0d, result without input", LMAX);
        errors_o++;
      end else begin
        want = pending.pop_front();
        for (int unsigned r = 0; r < LMAX; r++) begin
          if ((32'(sel[r]) != want.index[r]) || (sel_inf[r] !== want.infinite[r]) ||
              (sel_pm[r] !== want.metric[r])) begin
            if (errors_o < 10) begin
              $display(
                  "%%Error: LMAX %0d slot %0d: candidate %0d flag %0b metric %0d, expected %0d %0b %0d",
                  LMAX, r, sel[r], sel_inf[r], sel_pm[r], want.index[r], want.infinite[r],
                  want.metric[r]);
            end
            errors_o++;
          end
        end
        checked_o++;
      end
    end
  end

endmodule
