# Synthesis and timing

## 1. Design

Synthesis uses the stock OpenROAD flow scripts in ASAP7 with the settings of
`syn/config.mk` and the single clock of `syn/constraint.sdc` (2,604 ps).
Every input and output port has 30 % of the period as its external delay.
RAM arrays map to the fakeram and fakeregfile macros that `GW_MACROS`
selects in `gw_ram_1p` and `gw_ram_1r1w`. Timing is checked with OpenSTA
before placement, in one run of `syn/sta.tcl` per corner, as the following
table shows.

| Check | Slow corner (WC) | Fast corner (BC) |
|---|---|---|
| Setup of data paths and clock-gate enables | checked | not checked |
| Recovery of the asynchronous reset pins | checked | checked |
| Removal of the asynchronous reset pins | checked | checked |
| Hold of data paths and clock-gate enables | not checked | not checked |

Hold of ordinary data paths would mean nothing before placement, because
the clocks are ideal and the nets unbuffered, so it is checked only in the
layout. The reset pins are the exception, because their release is timed
against a budget for the buffer tree (section 2).

The whole block does not fit one synthesis run on the build machine (two
decoder cores are about 1.3 million cells), so gw_top is signed off
hierarchically. `gw_core`, `gw_enc` and `gw_sched` are synthesized alone,
OpenSTA writes a Liberty timing model of each netlist
(`write_timing_model`), and gw_top is then synthesized with these units as
black boxes and timed with their models. A path that crosses a unit
boundary is timed with the real delay on both sides.

The models are written at the slow corner. They hold setup and hold arcs
for every input, `rst_ni` included, but the hierarchical run reports only
setup and the reset pins of library cells. Hold across unit boundaries is
checked only where a layout runs (design review, SR-TIM-2), so the
hierarchical run reports no hold across them. The reset checks of a
modelled unit's own pins come from that unit's own runs.

Both flows define `GW_ICG` and `OPENROAD_CLKGATE`. With `GW_ICG`,
`gw_clk_gate` instantiates `OPENROAD_CLKGATE`, and the platform's clock-gate
map turns it into `ICGx1_ASAP7_75t_R` only when `OPENROAD_CLKGATE` is
defined too. Without that define the map is a plain wire and the banks are
clocked ungated. The platform lists `ICG*` as dont-use, so the resizer
never changes the cell that synthesis placed. OpenSTA times the `ENA` pin
of each ICG cell with the cell's own setup and hold arcs against the rising
edge at its `CLK` pin, and shows it as a clock gating end point.

An ICG cell is not a register to OpenSTA, so these checks count in the
worst and total negative slack of a run but fall into none of the path
classes of the summary (section 4).

`make synth SYN_TOP=gw_clk_gate` maps the wrapper to one
`ICGx1_ASAP7_75t_R`, and the full report of `syn/sta.tcl` gives the setup
check of its enable (1,736.2 ps of slack from `force_i` under the port
delays). The target then fails, because the wrapper has no register for
the path classes and no reset pin, so that run serves only to read the
enable check. No other module has been synthesized with the clock-gate
defines in this flow.

## 2. Reset timing

In gw_top, `rst_ni` clears `gw_rst_sync` (instance `u_rst_sync`) and
nothing else. The first flop of the synchronizer takes its asynchronous
release, so the path from the `rst_ni` port into the synchronizer is the
one false path of the SDC. The synchronized reset is timed as a data path.
Every reset pin (`RESETN` and `SETN` of the `DFFASR*` cells) has a recovery
and a removal check at both corners, and the reset term of the clock-gate
force input of gw_core (`!rst_ni`) is timed as an enable path. In a unit's
own run, `rst_ni` is the synchronized reset.

Before placement the synchronized reset drives every reset pin over one
unbuffered net. OpenSTA times that net at several nanoseconds where a cell
drives it (gw_top) and at none from an ideal port (a unit's own run), and
neither stands for a real tree. The OpenSTA of the flow ignores
`set_ideal_network`, so the SDC gives the tree a fixed budget, with an
ideal transition at the reset pins. The release is made up of the terms in
the following table. The tree budget is the same at both corners.

| Term | Latest release | Earliest release | Source |
|---|---|---|---|
| Synchronizer, gw_top | clock-to-output delay of the last flop | clock-to-output delay of the last flop | the netlist, with the flop's real load |
| Synchronizer, unit's own run | 781.2 ps, the port delay of every input | clock-to-output delay of the last flop, 70.2 ps at WC and 33.9 ps at BC | `syn/sta.tcl`, from the Liberty of the corner |
| Reset tree | 400 ps | 10 ps | five stages of 16 loads (about a million sinks) at WC, one buffer with a single load at BC |

`DFFASRHQNx1_ASAP7_75t_R` has an inverted output only, so synthesis puts an
inverter after the synchronizer's last flop. In gw_top the budget replaces
the delay of that inverter, and the clock-to-output delay of the flop is
timed with its real load. The SDC stops the run when the last flop drives a
reset pin itself, because the budget would then replace its clock-to-output
delay, and when the cell after it has more than one input.

In a unit's own run every load of `rst_ni` is behind the tree in a layout,
so the release reaches them at 1,181.2 ps at the latest and at 80.2 ps (WC)
and 43.9 ps (BC) at the earliest. Before it reads the netlist, `syn/sta.tcl`
times the clock-to-output delay on a copy of the flop loaded by
`INVx1_ASAP7_75t_R`, the smallest inverter that synthesis may use, so the
earliest release follows the Liberty of the corner and is never later than
in gw_top. The top run stops when the last flop of its synchronizer is not
the cell of that copy. The release at the model pin of each modelled unit
is timed in the boundary rows of the summary.

`make synth SYN_TOP=gw_host` gives the reset slacks below. The worst pin
is a `SETN` pin, whose removal time with ideal transitions is 42.8 ps at WC
and 25.8 ps at BC, so every unit with a flop that resets to one and no
logic in its reset path shows the same removal slacks in its own run.

| Check | WC | BC |
|---|---|---|
| Recovery | +1,435.3 ps | +1,429.8 ps |
| Removal | +37.3 ps | +18.1 ps |

Any logic between the synchronizer and a reset pin is timed with its real
delay. A negative recovery or removal slack must be fixed in the RTL and
never by relaxing the clock. The layout checks both at both corners on the
real tree (syn/pnr/README.md).

## 3. Targets

The following table lists the targets. Both read `SYN_BUILD` (handset,
smallcell or l16) and write to `build/syn`.

| Target | Action |
|---|---|
| `make synth SYN_TOP=module` | Synthesis of one module, its timing under the SDC at WC (`timing.rpt`) and BC (`timing_bc.rpt`), and a summary of cells, macros and worst paths |
| `make synth-top SYN_BUILD=build` | Hierarchical timing of gw_top as described above, with the summary in `build/syn/gw_top_<build>/summary.txt` |

`make synth-top` runs the units one after another, each with
`SYNTH_ARGS=-noabc`, because yosys' own abc pass runs for more than 25
minutes on the scheduler's pool. A unit's netlist is rebuilt whenever a
file of the build is newer than it, and its model and reports whenever the
netlist, `syn/sta.tcl` or the SDC is. The flow scripts take the clock
period for synthesis from the SDC, so a newer SDC also resynthesizes every
unit and gw_top. The models and each unit's own
timing reports are written next to the top run (`<unit>.lib`, `<unit>.rpt`
at WC and `<unit>_bc.rpt` at BC).

## 4. Summary

`syn/summary.py` reads the netlists and the tagged lines of the timing
reports. For gw_top it gives the following results.

| Result | Source |
|---|---|
| Cells and area per top-level instance | top netlist, and each unit's own netlist |
| Macros per RAM instance with their area | all netlists |
| Worst register-to-register path inside each unit | top run, or the unit's own run for a modelled unit |
| Worst register-to-register path across each unit boundary | top run |
| Worst path from input ports, to output ports and between ports | top run, under the SDC port delays |
| Worst recovery and removal of the reset pins at WC and BC | top run |
| Worst slack and total negative slack | top run |
| Worst slack, total negative slack, recovery and removal of each modelled unit | the unit's own runs |

A unit is the top-level instance named before the first dot or slash of a
cell's name, because the flow flattens the smaller units (gw_host, for
example) into gw_top. The reset synchronizer is a unit of its own, and the
release of the synchronized reset shows in the row across its boundary.

The summary is the gate of both targets, since `sta` fails only on an
error of the script. It fails when a netlist, a report or a timing class is
missing, a tagged line cannot be parsed, a report holds an error of
OpenSTA, a cell has no area, a run has no constrained path or no reset pin,
or a reset check has no path. A run whose own netlist holds a macro must
also report the macro classes. The summary also fails when any of the
following is negative, a slack printed as -0.0 included: the worst slack at
WC of the run and of each modelled unit's own run, and the recovery and
removal slacks of each of those runs at both corners. The script test `flow_summary`
(`dv/flow`) checks each of these failures on fabricated reports.
