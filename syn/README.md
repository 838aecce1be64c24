# Synthesis and timing

## 1. Design

Synthesis uses the stock OpenROAD flow scripts in ASAP7 with the settings of
`syn/config.mk` and the single clock of `syn/constraint.sdc` (2,604 ps).
Every input and output port has 30 % of the period as its external delay.
RAM arrays map to the fakeram and fakeregfile macros that `GW_MACROS`
selects in `gw_ram_1p` and `gw_ram_1r1w`. Timing is checked with OpenSTA at
the slow corner (WC) before placement, setup only.

The whole block does not fit one synthesis run on the build machine (two
decoder cores are about 1.3 million cells), so gw_top is signed off
hierarchically. `gw_core`, `gw_enc` and `gw_sched` are synthesized alone,
OpenSTA writes a Liberty timing model of each netlist
(`write_timing_model`), and gw_top is then synthesized with these units as
black boxes and timed with their models. A path that crosses a unit
boundary is timed with the real delay on both sides.

The models keep setup checks and maximum delays of the slow corner only.
Hold across unit boundaries is checked only where a layout runs (design
review, SR-TIM-2), so the hierarchical run reports setup only.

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
classes of the summary (section 3).

## 2. Targets

The following table lists the targets. Both read `SYN_BUILD` (handset,
smallcell or l16) and write to `build/syn`.

| Target | Action |
|---|---|
| `make synth SYN_TOP=module` | Synthesis of one module, its timing under the SDC and a summary of cells, macros and worst paths |
| `make synth-top SYN_BUILD=build` | Hierarchical timing of gw_top as described above, with the summary in `build/syn/gw_top_<build>/summary.txt` |

`make synth-top` runs the units one after another, each with
`SYNTH_ARGS=-noabc`, because yosys' own abc pass runs for more than 25
minutes on the scheduler's pool. A unit's netlist is rebuilt whenever a
file of the build is newer than it. The models and each unit's own timing
report are written next to the top run (`<unit>.lib`, `<unit>.rpt`).

## 3. Summary

`syn/summary.py` reads the netlists and the tagged lines of the timing
reports. For gw_top it gives the following results.

| Result | Source |
|---|---|
| Cells and area per top-level instance | top netlist, and each unit's own netlist |
| Macros per RAM instance with their area | all netlists |
| Worst register-to-register path inside each unit | top run, or the unit's own run for a modelled unit |
| Worst register-to-register path across each unit boundary | top run |
| Worst path from input ports, to output ports and between ports | top run, under the SDC port delays |
| Worst slack and total negative slack | top run |

`make synth SYN_TOP=gw_clk_gate` maps the wrapper to one
`ICGx1_ASAP7_75t_R` and reports the setup check of its enable (1,736.2 ps
of slack from `force_i` under the port delays). `syn/sta.tcl` stops after
its full report on that run, because the path classes need a register and
the wrapper has none. No other module has been synthesized with the
clock-gate defines in this flow.

A unit is the top-level instance named before the first dot or slash of a
cell's name, because the flow flattens the smaller units (gw_host, for
example) into gw_top. The reset synchronizer has no timed path, since the
SDC makes its paths false paths. The summary fails when a netlist, a report
or a timing class is missing, a tagged line cannot be parsed, or setup fails
anywhere in the top run.
