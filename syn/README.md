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
| Removal of the asynchronous reset pins | not checked | checked |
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

The models are written at the slow corner, and the hierarchical run uses
only their setup checks and maximum delays. Hold across unit boundaries is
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
and a removal check, and the reset term of the clock-gate force input of
gw_core (`!rst_ni`) is timed as an enable path. In a unit's own run,
`rst_ni` is the synchronized reset and keeps the port delays of every
other input.

Before placement the synchronized reset drives every reset pin over one
unbuffered net. OpenSTA times that net at several nanoseconds where a cell
drives it (gw_top) and at none from an ideal port (a unit's own run), and
neither stands for a real tree. The OpenSTA of the flow ignores
`set_ideal_network`, so the SDC replaces the delay of that net by a fixed
budget for the buffer tree that placement builds, with an ideal transition
at the reset pins. The budget is given in the following table. The latest
release is used by the recovery checks at both corners and the earliest by
the removal check at BC.

| Term | Latest release | Earliest release | Reason |
|---|---|---|---|
| Port delay of `rst_ni`, unit's own run | 781.2 ps | 20 ps | the same as every input |
| Reset tree | 400 ps | 10 ps | five stages of 16 loads (about a million sinks) at WC, one buffer with a single load at BC |

In a unit's own run the tree adds to the port delay of `rst_ni`, so the
release reaches the reset pins and the clock-gate force logic at 1,181.2 ps
at the latest and 30 ps at the earliest, because every load of the port is
behind the tree in a layout. In gw_top the tree replaces the delay of the
cell that leaves the synchronizer, which is either the inverter that
synthesis puts after its last flop or that flop itself. After an inverter
the last flop's clock-to-output delay is still timed. A last flop that
drives the tree itself has its clock-to-output delay replaced as well, so
its recovery is checked about 77 ps short at WC, and its earliest release
of 10 ps fails the removal check of a `SETN` pin at BC. The release of
each modelled unit is timed at its model pin in the boundary rows of the
summary.

Removal is checked at BC only, because the earliest figures of the table
are those of the fast corner. At WC the removal time of a `SETN` pin of
`DFFASRHQNx1_ASAP7_75t_R` is 42.8 ps, which a release at 30 ps would miss
in every unit's own run, whatever its logic. The layout checks removal at
both corners on the real tree. Note that the removal time of that pin at
BC with ideal transitions is 25.8 ps, so every unit with a flop that resets
to one shows a removal slack of +4.2 ps in its own run. That figure checks
the budget against the library. Any logic between the synchronizer and a
reset pin is timed with its real delay. A release that arrives too late
gives a negative recovery slack, which must be fixed in the RTL and never
by relaxing the clock.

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
netlist, `syn/sta.tcl` or the SDC is. The models and each unit's own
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
| Worst recovery of the reset pins at WC and BC, worst removal at BC | top run |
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
removal slacks of each of those runs. The script test `flow_summary`
(`dv/flow`) checks each of these failures on fabricated reports.
