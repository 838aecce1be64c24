# Guwahati-SCL

Guwahati-SCL is a 5G NR polar control-channel codec subsystem in
SystemVerilog. It decodes with CRC-aided successive-cancellation list
decoding (list size 1 to 8, mother code 32 to 1,024 bits) on two decoder
cores, predicts the finish cycle of every job before it admits it, and
includes rate recovery, LLR intake with soft combining, code construction,
an encoder and rate matcher, and the host, memory and result ports. Two
builds come from one RTL tree: a handset build (DCI and PBCH decoding up to
N = 512, UCI encoding) and a small-cell build (UCI decoding up to N = 1,024,
DCI and PBCH encoding). This is release 1.0, which reads as 1 in BUILD[31:28].

```
 LLR stream --> gw_intake --+               +--> gw_core 0 --+
                            |               |                |
 AXI4-Lite --> gw_host <====+==> gw_recovery+--> gw_core 1 --+--> gw_result --> AXI4 memory, irq
 (registers,  (rings,       |               |                |
  rings)       arbiter)     +--> gw_sched --+--> gw_enc -----+
                                  gw_construct
```

## 1. Contents

The repository is organized as follows.

| Folder | Contents |
|---|---|
| rtl/ | RTL, one folder per unit. `rtl/gw_handset.f` and `rtl/gw_smallcell.f` are the file lists of the two builds, `rtl/gw_layout.f` that of the reduced layout build of `gw_core` |
| dv/ | Testbenches and test lists (`tests.toml`), unit and top level, cover points (dv/cover), deliberate test bugs (dv/mutants) |
| model/ | Python reference model (`gwmodel`) and the error-rate sweep |
| doc/ | Specification (`interface.rst`), architecture, design review, verification plan and known issues |
| sw/ | Register header for software |
| syn/ | ASAP7 synthesis flow (`make synth`) and layout flow (syn/pnr, `make pnr`) |
| formal/ | SymbiYosys proofs of the pending pool, the core queue, the path manager, the sorter and the LLR page pointers |
| scripts/ | Test runner, elaboration check, table generator, mutant, coverage, layout report and gate-level scripts |

## 2. Use

The test command, which CI runs after installing the Python packages of
`requirements.txt`, is:

```
make lint elab test formal mutants
```

`make test TESTS=name` runs the tests whose names contain `name`.
`make formal` runs every proof and fails on any failed, undecided or
timed-out proof. `make mutants` applies each deliberate test bug of
`dv/mutants/table.tsv` to a copy of the tree and runs its catching test,
and proves the two waived rows equivalent. The following targets run
outside CI:

| Target | Action |
|---|---|
| `make synth SYN_TOP=module SYN_BUILD=handset` | ASAP7 synthesis of one module at 2.604 ns and its timing and summary (`SYN_BLACKBOX` lists modules kept as black boxes) |
| `make pnr` | Layout of `gw_core` in the reduced layout build, with the report of `scripts/pnr_report.py` |
| `make gatesim` | Reset check from X in Icarus and a core test on the synthesized layout netlist |
| `make coverage` | Line, branch, toggle and cover-point coverage over every simulation test |
| `make bler` | Error-rate sweep of the fixed-point model against floating-point CA-SCL |
| `make lint-layout` | Lint of the layout build |

## 3. Features

Every unit is in RTL and connected in `gw_top` for both builds. The
following features run end to end at the top level, checked against the
reference model and py3gpp:

- descriptor rings with four priorities, the 16-entry pending pool with
  per-ring reservation, completion ring, interrupts with coalescing;
- LLR intake with tag generations, reader hold and saturating combining;
- rate recovery in every rate-matching mode, with the uplink channel
  deinterleaver and shared recoveries;
- code construction at run time with Rate-0, Rate-1 and repetition
  shortcuts, PC bits and segmentation;
- CA-SCL decoding at L = 1 to 8 on two cores, bit-exact against the model in
  the full-tree walk and with shortcuts, with RNTI lists for DCI;
- exact-time prediction and deadline admission, with the actual finish equal
  to the predicted finish on every job of every top-level test;
- encoding of DCI, PBCH and UCI (N up to 1,024, PC bits, segmentation,
  channel interleaver), bit for bit against py3gpp and the model;
- memory errors, invalid descriptors, and reset in mid-traffic.

py3gpp 0.6.0 rate-matches by repetition only and has no puncturing,
shortening, uplink channel interleaver or PC bits. Codes it covers (N = 512
downlink, PBCH) are checked against py3gpp directly, and the others against
the reference model, whose encoder matches py3gpp wherever py3gpp applies
(`model_py3gpp`).

## 4. Measured results

The following table gives the measured results of release 1.0. Each figure
names the command that measured it.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| 48 PDCCH candidates (N = 512, L = 8) with PBCH combining, last LLR to last result | 10,082 cycles | 48,000 cycles | `make test TESTS=top_dr9_pdcch48` |
| N = 1,024 rate-1/2 decode at L = 8 (small-cell) | 2,105 cycles | 3,500 cycles | `make test TESTS=top_n1024_latency` |
| Jobs with actual finish different from predicted | 0 | 0 | `make test` (every core and top-level test) |
| Core utilization, 40 short UCI jobs (small-cell) | 90.2 % | none given | `make test TESTS=top_dr7_uci_utilization` |
| BLER gap of the fixed-point model to floating-point min-sum CA-SCL at 1 % BLER, L = 8 | -0.015 dB (N = 512), +0.002 dB (N = 1,024), each known to about 0.05 dB | 0.25 dB | `make bler` (89,200 frames, at least 100 frame errors at each point bracketing 1 %) |
| Same gap to floating-point CA-SCL with exact LLR updates (information) | 0.014 dB (N = 512), 0.023 dB (N = 1,024) | none given | `make bler` |
| Rate recovery throughput | 6.8 to 7.9 LLRs per cycle, by mode | 8 LLRs per cycle | `make test TESTS=recovery_rate` |
| Deliberate test bugs killed | 26 of 28 rows, 2 waived with an equivalence proof | every one killed or proved equivalent | `make mutants` |
| Proofs | 24 SymbiYosys tasks, see doc/verification.rst, section 4 | pass | `make formal` |
| Line and branch coverage of rtl/ | 99.0 % and 98.4 %, on the RTL before the timing changes of this release | 90 % | `make coverage` |
| Worst register-to-register setup slack, ASAP7 slow corner, 2.604 ns, before placement | gw_core +305 ps (handset, 649,869 cells) and +522 ps (small-cell, 793,421 cells), gw_sched +460 ps, gw_enc +371 ps (before its output beat count was registered), gw_construct +636 ps, gw_recovery +875 ps, gw_result +1,031 ps, gw_intake +1,133 ps, gw_host +1,705 ps, gw_top with both cores, gw_sched and gw_enc as black boxes +590 ps (handset) and +806 ps (small-cell) | 0 ps or more | `make synth SYN_TOP=<module>` (gw_sched, gw_enc and gw_construct with `SYNTH_ARGS=-noabc`), each a query of register-to-register paths of the netlist. The gw_top figures come from the steps of `make synth SYN_TOP=gw_top SYN_BLACKBOX="gw_core gw_enc gw_sched"` run one by one, because the target ends non-zero without the black boxes' own netlists |
| Layout of `gw_core`, reduced layout build (16 lanes, L up to 2, N up to 256) | Placed and clock-tree synthesized with +9.3 ps worst setup slack and 0.0 ps worst hold slack at both corners (65,502 cells, 8 fakeram7_64x256 and 2 fakeram7_256x256, 40 % utilization). Global routing ended with congestion (26 overflowing edges at 10.6 % average use), so the routed figures are missing | no negative slack at either corner, no DRC violation, every net routed | `make pnr` |

## 5. Limits of this release

The full configuration is signed off by synthesis timing only. The layout
is of `gw_core` in the reduced layout build, whose values are the smallest
at which the RTL elaborates, because one full core is about 650,000 cells
after synthesis and cannot be placed and routed on the project's machines.
The whole block has not been timed as one netlist: the units meet 2.604 ns
alone, and the top meets it with the cores, the scheduler and the encoder
as black boxes, but several paths across those boundaries fail under the
30 % port budgets. The known-issues list in doc/verification.rst, section
6, gives these and every other unmet target, skipped check and open item
with its reason.
