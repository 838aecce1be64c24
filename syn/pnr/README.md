# Layout of the decoder core

## 1. Design

The layout flow places and routes `gw_core` in ASAP7 with the stock OpenROAD
flow scripts at 384 MHz (2,604 ps). A full `gw_core` synthesizes to about
640,000 cells (handset) or 710,000 cells (small-cell), which is far beyond
what can be routed on the build machine, so the layout is made of a reduced
build of the same RTL. The reduced build differs from the full builds only
in its package values. The full builds are timed after synthesis
(`make synth-top`).

`make pnr` runs the flow from synthesis to the final report in `build/pnr`
and then `scripts/pnr_report.py`, which reads the routed design's reports
and fails when a figure is missing or a sign-off criterion is missed. The
criteria are listed below. The slacks come from `syn/pnr/signoff.tcl`,
which the flow runs after extraction, so they include the parasitics of
the routed nets.

| Figure | Criterion |
|---|---|
| Worst setup and hold slack, WC and BC | 0 ps or more |
| Worst setup and hold slack of the clock gate enables, WC and BC | 0 ps or more |
| Worst recovery and removal slack of the asynchronous reset pins, WC and BC | 0 ps or more |
| Clock gates (`ICGx1_ASAP7_75t_R`) | at least one |
| Asynchronous reset pins | at least one |
| Router DRC violations after the last iteration | 0 |
| Unrouted signal nets | 0 |

Each slack is the least over the path groups of its section. A check
without a path fails, and so does a path that OpenSTA marks as violated,
whatever its rounded slack. The script test `flow_pnr_report` (`dv/flow`)
checks these failures on fabricated reports.

The path-lane registers of the core are clocked through `gw_clk_gate`,
which both flows map to the ASAP7 integrated clock gate (syn/README.md,
section 1). The enable of every ICG cell is checked against the rising
clock at the cell, after the cell's own insertion delay. The enable and
reset checks are also part of the worst slacks of the first row. The enable
checks are reported on their own because the clock tree puts a gate ahead
of the flops it drives, which leaves its enable less time than a flop's
data input. A layout without ICG cells fails the report, since it can only
come from ungated RTL or from a flow without the defines.

`make pnr PNR_STAGE=synth PNR_DIR=<folder>` runs the synthesis step alone
(about 2 minutes), for a quick look at the netlist without disturbing a
layout in `build/pnr`. The report is made only by a run to `finish`.

## 2. Reduced build

The build package is `rtl/common/gw_cfg_layout_pkg.sv` and the file list is
`rtl/gw_layout.f`, which holds only the files of `gw_core`. Its values are
listed below next to the small-cell build.

| Value | Layout | Small-cell |
|---|---|---|
| LANES | 8 | 64 |
| LMAX | 2 | 8 |
| NMAX_DEC | 128 | 1,024 |
| NMAX_ENC | 128 | 512 |
| NUM_CORES | 1 | 2 |
| Decode types, DEC_CRC_W | UCI, 11 | UCI, 11 |
| MACRO_MIN_BITS | 512 | 4,096 |

With LMAX = 4 the core synthesized to 144,084 cells and with LMAX = 2 to
65,502 cells, so LMAX = 2 was taken. Detailed routing of the 16-lane core
(N up to 256) held more than 20 GB, so the build was then reduced to 8
lanes and N up to 128. The layout unit tests (core, SCL and path) run at
these values.

`gw_ram_1p` tiles an array from fakeram macros when its size is above
MACRO_MIN_BITS of the build package and `GW_MACROS` is defined. The layout
build lowers the threshold to 512 bits, so the large arrays of the core are
macros, as they are in the full builds. The path u-bit words fall below the
threshold at 8 lanes and N up to 128 and are built from flops.

| Memory | Full handset | Layout |
|---|---|---|
| Stage LLR memories (`gw_scl_sram`) | fakeram7_64x256, 32 | fakeram7_64x256, 2 |
| Path rows (`gw_path`) | fakeram7_256x256, 4 | fakeram7_256x256, 2 |
| Path u-bit words (`gw_path`) | fakeram7_256x256, 2 | flops |
| Information table (`gw_select`) | fakeram7_256x256, 2 | fakeram7_64x256, 2 |

The full-handset counts follow from the RTL parameters. The channel LLR
memories and the tree map go through `gw_ram_1r1w`, which maps them to 9
fakeregfile_32x46 macros in the layout build.

## 3. Flow settings

The flow configuration is `syn/pnr/config.mk` with the constraints in
`syn/pnr/constraint.sdc`.

| Setting | Value |
|---|---|
| Platform, top | asap7, `gw_core` |
| Clock | `clk_i`, 2,604 ps |
| Corners | WC (setup sign-off corner) and BC, both with the macro libraries |
| Input and output delay | 781.2 ps maximum (30 % of the period), 20 ps minimum, every port, from the clock at a leaf flop |
| Reset | `rst_ni` with the port delays of every other input |
| Synthesis | slang front end, `-noabc`, no adder map, `GW_MACROS`, `GW_ICG` and `OPENROAD_CLKGATE` defined |
| Clock gates | `ICGx1_ASAP7_75t_R` from the platform's clock-gate map, dont-use for the resizer |
| Parasitics | OpenRCX extraction in the final step, written to `6_final.spef` |
| Floorplan | 35 % core utilization, placement density 0.55, macro halo 6 um |
| Global routing | 50 congestion iterations, continues past residual overflow and writes the congestion report |
| Threads | 4 |

Every port of `gw_core` is driven or sampled by a flop of `gw_top` on the
same clock tree, so the port delays are given with `-reference_pin` at the
clock pin of a flop of the block. The flop is taken from those on the
ungated clock, so that no ICG delay is added to the ports. Against the ideal
clock, every input would need hold buffers as long as the insertion delay
of the built tree. The reset of `gw_core` comes from the last flop of the
synchronizer in `gw_top`, so `rst_ni` takes the same port delays, and its
release is timed by the recovery and removal checks of the reset pins at
both corners and by the enable checks of the clock gates, whose force input
it holds open during reset.

## 4. Results

The reduced core (8 lanes, L up to 2, N up to 128) of release 1.6, with
its clock gates, known leaves and per-path mismatch counts, was placed and
routed on commit 15e2069 with a hold margin of 10 ps (`HOLD_SLACK_MARGIN`
in `config.mk`) and the reset timed as above. Its gw_core sources equal
those of this tree. Every sign-off criterion is met. The figures, as the
report and the flow logs give them, are listed below.

| Figure | Value | Stage |
|---|---|---|
| Standard cells | 44,514, of which 32 `ICGx1_ASAP7_75t_R` | final |
| Asynchronous reset pins | 1,158 | final |
| Macros | 4 fakeram7_64x256, 2 fakeram7_256x256, 9 fakeregfile_32x46 | final |
| Core area, utilization | 52,323.8 um2, 36 % | final |
| Hold buffers | 833 after clock-tree synthesis, 21 after global routing | repair |
| Router DRC violations per iteration | 10,776, 1,213, 674, 10, 0 | detailed routing |
| Unrouted nets | 0 | final |
| Worst setup and hold slack, WC | +779.8 ps and +33.6 ps | final, extracted parasitics |
| Worst setup and hold slack, BC | +942.1 ps and +17.1 ps | final, extracted parasitics |
| Clock gate enable checks, WC | setup +1,122.7 ps (from `rst_ni`), hold +232.8 ps | final, extracted parasitics |
| Clock gate enable checks, BC | setup +1,459.2 ps (from `rst_ni`), hold +110.3 ps | final, extracted parasitics |
| Reset recovery and removal, WC | +1,254.7 ps and +118.8 ps | final, extracted parasitics |
| Reset recovery and removal, BC | +1,537.2 ps and +66.0 ps | final, extracted parasitics |
| Worst IR drop | 8.07 mV and 7.87 mV, about 1.28 % of the WC supply | final |
| Peak memory | 1.8 GB to global routing, 23.4 GB in detailed routing | flow logs |
| Run time | 8 min placement, 3 min clock tree, 10 min global routing, 123 min detailed routing with four threads, 9 min final report, 167 min in all | flow logs |

The flow repairs hold after clock-tree synthesis and after global routing,
at both corners together and on the parasitics that global routing
estimates, so the extracted parasitics of the routed nets can take part of
the margin. The release 1.5 layout (commit b05f305, with `rst_ni` cut) had
43,800 cells, 660 hold buffers after clock-tree synthesis, +749.8 ps and
+31.0 ps at WC and +917.3 ps and +5.5 ps at BC, and its detailed routing
took 67 minutes at 21.5 GB. Detailed routing of this run shared the machine
with simulation builds for part of its time.

The release 1.1 layout of the ungated core (commit af534a2) had 44,186
cells, +657.7 ps and +40.6 ps at WC and +820.1 ps and +14.6 ps at BC.

The synthesis step alone (`make pnr PNR_STAGE=synth`) was also run with
the clock-gate defines on the tree before the gates were added and on the
gated tree.

| Netlist | Cells | Flops | ICG cells |
|---|---|---|---|
| Before the clock gates | 40,728 | 5,695 | 0 |
| Gated tree | 41,338 | 5,699 | 32 |

The ICG cells belong to `gw_scl` (26), `gw_path` (4) and `gw_select` (2).

## 5. Gate-level check

`make gatesim` takes the newest netlist of the layout run in `build/pnr`
(`6_final.v`, else `1_synth.v`, `1_synth.v.gz` or `1_2_yosys.v`), or the
one given with `make gatesim GATE_NETLIST=<file>`. It first checks that every
cell of the netlist has a model in both simulators, then runs the checks
below. `clk_on_i` is tied low in the reset check.

| Check | Simulator | Cell models | Pass condition |
|---|---|---|---|
| Reset (`tb_gate_reset`) | Icarus | Library models of the flow installation without their ICG cells, tap and filler cells, ICG and macro models of `dv/gate` | From X in every flop, latch and macro, with data inputs held at X, `done_o`, `busy_o`, `slot_free_o`, `res_valid_o` and `pay_valid_o` are known for 200 cycles after reset and low at the end, and `slot_free_idx_o` and `pay_last_o` are known whenever their valid is high |
| Core test (`tb_core`) | Verilator | Library models of the combinational cells, flop models of `dv/gate/asap7_flops.v`, ICG and macro models of `dv/gate` | A model case file of four jobs (N = 32, 64 and 128, L = 2, seed 7) passes on the RTL and on the netlist with the same seed, and the finish cycle, result fields and payload beats of every job are the same in both runs |
| Activity runs (`tb_core`) | Verilator | As the core test | For L = 1 and for L = 2, a case file of four jobs at N = 128 (seed 7) passes on the RTL with `clk_on_i` low and on the netlist with `clk_on_i` low and high, and all three runs give the same records |

The cell models of `dv/gate` are written from the pin lists of the cells'
Liberty and LEF views, with the behaviour that the RTL expects.

| Model | Behaviour |
|---|---|
| `fakeram7_64x256`, `fakeram7_256x256` | One port on `clk`. A read when `ce_in` is high and `we_in` low, data out one cycle later and held through writes and idle cycles. No write mask |
| `fakeregfile_32x46`, `_64x64`, `_128x64` | Read port on `rclk`, write port on `wclk`. A write of `wdata_in` under `wmask_in` when `wen_in` is high. A read when `ren_in` is high, data out one cycle later. The output turns X (random in Verilator) after a clock without a read. An unknown `wen_in` or write address turns the whole array X |
| `ICGx1_ASAP7_75t_R` | A latch open while `CLK` is low takes `ENA` or `SE`, and `GCLK` is `CLK` and the latch. An enable that changes after a rising edge reaches `GCLK` at the next rising edge |

The ICG model replaces the library model in both simulators. For Icarus the
library's sequential models are copied to a temporary folder without their
ICG modules, because Icarus rejects a second definition of a module.

The core test uses its own flop models because the library flops are UDP
tables, which Verilator 5.052 evaluates both slowly and wrongly. With them
the netlist ran at about 140 cycles per second (C++ at -O0), and the first
job never finished (`busy_o` stayed high past 8,000 cycles for a job of 135
cycles), so the 4,000,000-cycle watchdog of `tb_core` would have ended the
run only after hours. The earlier attempt used the same library flop models
in Verilator, and its run of 20 minutes without a verdict fits this. A trace of both models showed that the first wrong value
comes from a `DFFASRHQNx1` flop that took the new value of the flop feeding
it in the same clock edge. Two such flops in series with an inverter show
the same shoot-through in Verilator and not in Icarus. The flop models keep
the function of the Liberty cells without X handling, which the Icarus
reset check covers.

### 5.1 Activity files

Each netlist run of the activity check writes the switching activity of
every pin of `tb_core.dut` as a SAIF file in `build/gatesim/activity`,
through `dv/gate/tb_gate_activity.sv`, which is bound into `tb_core`. The
runs are listed below.

| Run | L | `clk_on_i` |
|---|---|---|
| `l1_gated` | 1 | 0 (gates on) |
| `l1_forced` | 1 | 1 (clocks forced on) |
| `l2_gated` | 2 | 0 |
| `l2_forced` | 2 | 1 |

A file covers the whole run from time 0, with reset, the slot and LLR
writes, the four decodes and the result transfers (1,894 cycles with the
case files of this tree). The testbench clock has a period of 2 ns, and
OpenSTA takes SAIF durations as absolute times, so the durations are
rescaled to the 2,604 ps period of `syn/pnr/constraint.sdc`. Only the
`tb_core` instance is kept, because Verilator writes each package as a
top-level instance of its own, which the SAIF reader of OpenSTA rejects.
When every check has passed, the SHA-1 of the simulated netlist is written
to `netlist.txt` beside the files.

### 5.2 Runs made

On the routed netlist of section 4 (44,529 cells and macros), every check
passed: the reset check from X, the core test with records and finish
cycles equal to the RTL run, and the four activity runs with records equal
to the RTL. The netlist is simulated without delays, so it does not check
hold. `tb_core` drives `rst_n` high and then low at time 0, because a reset
that starts at 0 gives no falling edge, and flops behind a closed gate would
then never see the asynchronous reset.

## 6. Power

`make power` runs `scripts/power.py`, which analyzes the netlist with
OpenSTA once for each activity file of `make gatesim` and prints one line
per run. It reads the following inputs.

| Input | Default | Other |
|---|---|---|
| Netlist | `6_final.v` of `build/pnr` | `POWER_NETLIST=<file>` |
| Parasitics | `6_final.spef` of `build/pnr`, with propagated clocks | `POWER_SPEF=<file>`, or `POWER_SPEF=none` for an unrouted netlist with an ideal clock |
| Liberty | `WC_LIB_FILES` of the layout flow (slow corner, macro libraries included) | none |
| Constraints | `syn/pnr/constraint.sdc` | none |
| Activity | the four SAIF files of `build/gatesim/activity` | none |

The activity must come from the same netlist, so the power check must run
after `make gatesim` on that netlist. The table gives the groups of
`report_power` in mW.

| Column | Content |
|---|---|
| `total mW` | every instance |
| `clock mW` | instances of the clock network, that is the clock buffers and the ICG cells |
| `sequential mW` | flops and latches, including the internal power of their clock pins |
| `combinational mW` | the other standard cells |
| `macro mW` | the fakeram and fakeregfile macros |
| `pins annotated` | pins with activity from the file, of all pins of the netlist |

The script fails when an input is missing, the activity was simulated on
another netlist, OpenSTA reports an error, no pin is annotated, the clock
period of an activity file differs from the constraints by more than 1 %,
or a group of the power report cannot be read. The fakeram Liberty files
give their clock pins an energy on every edge, whatever the enables, so
the macro column is the same in every run.

The check was run on the routed netlist of section 4 with its extracted
parasitics and propagated clocks, with the activity of section 5.2 from the
same netlist. Every pin was annotated in every run (153,804 pins). Its
figures are listed below in mW.

| Run | Total | Clock | Sequential | Combinational | Macro |
|---|---|---|---|---|---|
| `l1_gated` | 30.872 | 2.051 | 1.549 | 0.534 | 26.738 |
| `l1_forced` | 32.541 | 3.160 | 2.109 | 0.534 | 26.738 |
| `l2_gated` | 31.132 | 2.122 | 1.592 | 0.679 | 26.738 |
| `l2_forced` | 32.675 | 3.160 | 2.100 | 0.677 | 26.738 |

Gating takes 1.669 mW (5.1 %) off the total at L = 1 and 1.543 mW (4.7 %)
at L = 2, and 35 % and 33 % off the clock network. Without the macros,
whose Liberty charges every edge, the saving is 29 % and 26 %. The release
1.5 layout (commit b05f305) gave 30.784 against 32.401 mW at L = 1 and
31.035 against 32.528 mW at L = 2. The L = 2 job of this build has no idle
slot, so its saving comes from lanes, idle cycles and the time between
jobs.
