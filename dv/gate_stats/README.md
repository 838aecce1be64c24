# Clock gate pulse counts

## 1. Measurement

A probe (`gw_gate_stats_gate`) is bound into every `gw_clk_gate`, and a
second one (`gw_gate_stats_core`) into every `gw_core`. At each rising edge
of `clk_i` a gate offers BITS register clock pulses, and it removes them
when `en_i || force_i` is low at that edge. The counts are kept per core in
`gw_gate_stats_pkg` and printed at the end of a test by `tb_top` and
`tb_core` when `+gate_stats` is given.
Without `+gate_stats` the probes only register their instances and count
nothing, so the other tests run at their usual speed.

A gate belongs to the core whose instance path contains it. The core index
is read from `g_core[i]` in that path and is 0 for the single core of
`tb_core`. Gates outside every core are counted on a line of their own,
without a busy window.

Two windows are counted. The busy window holds the edges at which the
core's `busy_o` was high before the edge, which runs from the start cycle
of a job to its actual finish, adaptive restarts included, so idle time
between jobs does not lower the figure. The whole run holds every edge with
`rst_ni` high. The gate probes add to the sums of an edge on the rising
edge and the core probe folds them into the totals on the falling edge, so
the two never race. The report must therefore be taken between a falling
edge and the next rising edge.

Only registers behind a gw_clk_gate are counted, and BITS is taken as the
designers set it. Flops of the path lanes outside every gate are missing
from the offered pulses, so the figure is the removed fraction of the gated
register pulses.

## 2. Report line

Each core gives one line, `gate_stats core=0 gates=...`, with the fields
in the following table.

| Field          | Meaning                                                      |
|----------------|--------------------------------------------------------------|
| core           | Core index                                                   |
| gates          | gw_clk_gate instances in the core                            |
| bits           | Sum of BITS over those gates                                 |
| busy_cycles    | Edges in the busy window                                     |
| busy_offered   | Pulses offered in the busy window (bits times busy_cycles)   |
| busy_removed   | Pulses removed in the busy window                            |
| busy_fraction  | busy_removed / busy_offered, `na` for a core that never ran  |
| run_cycles     | Edges out of reset                                           |
| run_offered    | Pulses offered out of reset                                  |
| run_removed    | Pulses removed out of reset                                  |
| run_fraction   | run_removed / run_offered                                    |

## 3. Checks

The report adds its errors to those of the testbench, so the test fails on
any of the following.

- No gw_clk_gate instance was seen, or a core holds none. A missing gate
  is never taken as a zero.
- No core was busy during the test.
- A gate has BITS = 0.
- The clock pulses at a gate's `clk_o` differ from its edges with the
  enable high.
- The offered sums of a core differ from bits times cycles, which means a
  gate missed edges of its core's clock.
- With `+gate_stats_zero`, a core removed a pulse while busy. The tests
  that hold the clocks on (CTRL bit 5 or `+clk_on`) give it.

Without the probes of `gw_gate_stats.f` in its file list, `tb_core` fails
when `+gate_stats` is given.

## 4. Tests

The following tests are listed in `tests.toml`. Every workload keeps the
checks of the test whose scenario it reuses.

| Test                             | Testbench, build      | Workload                                                           |
|----------------------------------|-----------------------|--------------------------------------------------------------------|
| gate_stats_unit                  | tb_gate_stats         | Stand-in cores with gates of known enables, and the failing cases  |
| gate_stats_n1024_l8              | tb_top, small-cell    | Rate-1/2 N = 1,024 decode at L = 8 (scenario of top_n1024_latency) |
| gate_stats_n1024_l2              | tb_top, small-cell    | The same code at L = 2                                             |
| gate_stats_pdcch48               | tb_top, handset       | 48-candidate PDCCH search (scenario of top_dr9_pdcch48)            |
| gate_stats_adapt_first1          | tb_core, small-cell   | 40 UCI jobs at L = 8, adaptive from L_1 = 1 except the fixed-list ones (generator of core_smallcell_adaptive) |
| gate_stats_n1024_l8_clk_on       | tb_top, small-cell    | gate_stats_n1024_l8 with CTRL bit 5 set by `ctrl_clk_on.py`, `+gate_stats_zero` |
| gate_stats_adapt_first1_clk_on   | tb_core, small-cell   | gate_stats_adapt_first1 with `+clk_on`, `+gate_stats_zero`         |

## 5. Results

The following table gives the removed fraction of the measured workloads
on commit 5015622 of main, whose path manager holds the mismatch count of
the known payload bits (92 bits in the metric bank of gw_path). A handset
slot has 4,061 gated bits and a handset core 32,488 (architecture, section
10.1), and a small-cell core has 36,400. In `gate_stats_n1024_l8` and
`gate_stats_n1024_l2` cores 1 and 2 run no job and remove every pulse of
the run.

| Test                     | Core | Gates | BITS   | Busy cycles | Removed while busy | Removed over the run |
|--------------------------|------|-------|--------|-------------|--------------------|----------------------|
| gate_stats_n1024_l8      | 0    | 208   | 36,400 | 2,106       | 90.29 %            | 93.60 %              |
| gate_stats_n1024_l2      | 0    | 208   | 36,400 | 2,106       | 97.57 %            | 98.40 %              |
| gate_stats_pdcch48       | 0    | 208   | 32,488 | 11,282      | 91.34 %            | 92.09 %              |
| gate_stats_pdcch48       | 1    | 208   | 32,488 | 11,282      | 91.34 %            | 92.09 %              |
| gate_stats_adapt_first1  | 0    | 208   | 36,400 | 75,472      | 94.66 %            | 95.56 %              |

Both cores of the PDCCH search run the same mix of codes, one about 64
cycles behind the other, which gives them equal totals. With the clocks
held on, no pulse is removed while a core is busy in
`gate_stats_n1024_l8_clk_on` and `gate_stats_adapt_first1_clk_on`. Their
whole-run counts still hold the cycles before CTRL bit 5 is written
(1.63 %) and the first cycle after reset (0.001 %).

The figures come from one run of the following command, in which every
test named passed.

    GW_BUILD_DIR=build/sim python3 scripts/run_tests.py -j 3 --exact \
        gate_stats_unit gate_stats_n1024_l8 gate_stats_n1024_l2 gate_stats_pdcch48 \
        gate_stats_adapt_first1 gate_stats_n1024_l8_clk_on gate_stats_adapt_first1_clk_on model_cases
