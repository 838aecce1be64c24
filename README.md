# Guwahati-SCL

Guwahati-SCL is a 5G NR polar control-channel codec subsystem in
SystemVerilog. It decodes with CRC-aided successive-cancellation list
decoding (list size 1 to 8, mother code 32 to 1,024 bits) on two decoder
cores, predicts the finish cycle of every job before it admits it, and
includes rate recovery, LLR intake with soft combining, code construction,
an encoder and rate matcher, and the host, memory and result ports. Two
builds come from one RTL tree: a handset build (DCI and PBCH decoding up to
N = 512, UCI encoding) and a small-cell build (UCI decoding up to N = 1,024,
DCI and PBCH encoding). This tree is release 1.1, which reads as 2 in
BUILD[31:28]. Its changes from release 1.0 are listed in section 5, and its
open items in section 6.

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
| formal/ | SymbiYosys proofs of the pending pool, the core queue, the path manager, the sorter and the LLR page pointers and reads |
| scripts/ | Test runner, elaboration check, table generator, mutant, coverage, layout report and gate-level scripts |

## 2. Use

The test command, which CI runs after installing the Python packages of
`requirements.txt`, is:

```
make lint elab test formal mutants
```

`make lint` lints the three builds, `make elab` elaborates the three
builds with Yosys and the corners of every build-value range with slang.
Both run their jobs in one pool of `CHECK_JOBS` (the core count by
default). `.ci/run` starts the tests and the proofs first, runs lint and
elaboration beside them, then the mutants, and fails if any step fails.
`make test TESTS=name` runs the tests whose names contain `name`.
`make formal` runs every proof and fails on any failed, undecided or
timed-out proof. `make mutants` applies each deliberate test bug of
`dv/mutants/table.tsv` to a copy of the tree and runs its catching test,
proves the waived rows equivalent, and reports the rows listed as
survivors without failing on them. The following targets run outside
CI:

| Target | Action |
|---|---|
| `make synth SYN_TOP=module SYN_BUILD=handset` | ASAP7 synthesis of one module at 2.604 ns, its timing and summary |
| `make synth-top SYN_BUILD=handset` | Hierarchical timing of gw_top: gw_core, gw_enc and gw_sched synthesized alone, replaced by Liberty models of their netlists, setup at the slow corner (syn/README.md) |
| `make pnr` | Layout of `gw_core` in the reduced layout build, with the report of `scripts/pnr_report.py` (detailed routing holds about 20 GB) |
| `make gatesim` | Reset check from X in Icarus and a core test on the layout netlist against the RTL run |
| `make coverage` | Line, branch and cover-point coverage over every simulation test, merged by `verilator_coverage` |
| `make bler` | Error-rate sweep of the fixed-point model against floating-point CA-SCL (`BLER_SPC=1` with the SPC shortcut) |

## 3. Features

Every unit is in RTL and connected in `gw_top` for both builds. The
following features run end to end at the top level, checked against the
reference model and py3gpp:

- descriptor rings with four priorities, the 16-entry pending pool with
  per-ring reservation, completion ring, interrupts with coalescing;
- LLR intake with tag generations, reader hold and saturating combining,
  with TREADY from a flop and the first beat of a segment decided from
  registered tag state;
- rate recovery in every rate-matching mode, with the uplink channel
  deinterleaver, shared recoveries and read-ahead of up to four jobs;
- code construction at run time with Rate-0, Rate-1, repetition and SPC
  shortcuts, PC bits and segmentation;
- CA-SCL decoding at L = 1 to 8 on two cores, bit-exact against the model in
  the full-tree walk and with shortcuts, with RNTI lists for DCI;
- exact-time prediction and deadline admission, with the actual finish equal
  to the predicted finish on every job of every top-level test;
- encoding of DCI, PBCH and UCI (N up to 1,024, PC bits, segmentation,
  channel interleaver at 16 rows per cycle), bit for bit against py3gpp and
  the model;
- memory-port requests and result records registered at the unit
  boundaries, with the reject records sent against credits for the result
  writer's reject queue;
- memory errors, invalid descriptors, and reset in mid-traffic.

py3gpp 0.6.0 rate-matches by repetition only and has no puncturing,
shortening, uplink channel interleaver or PC bits. Codes it covers (N = 512
downlink, PBCH) are checked against py3gpp directly, and the others against
the reference model, whose encoder matches py3gpp wherever py3gpp applies
(`model_py3gpp`). The SPC shortcut is enabled by CTRL bit 4 and is off
after reset.

## 4. Measured results

The following table gives the measured results of this tree. Each figure
names the command that measured it.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| 48 PDCCH candidates (N = 512, L = 8) with PBCH combining, last LLR to last result | 10,045 cycles, 9,609 with SPC | 48,000 cycles | `make test TESTS=top_dr9_pdcch48` (and `top_dr9_pdcch48_spc`) |
| N = 1,024 rate-1/2 decode at L = 8 (small-cell) | 2,105 cycles, 2,010 with SPC | 3,500 cycles | `make test TESTS=top_n1024_latency` (and `top_n1024_latency_spc`) |
| Jobs with actual finish different from predicted | 0 | 0 | `make test` (every core and top-level test) |
| Core utilization, 40 short UCI jobs (small-cell) | 90.9 % | none given | `make test TESTS=top_dr7_uci_utilization` |
| BLER gap of the fixed-point model to floating-point min-sum CA-SCL at 1 % BLER, L = 8 | -0.015 dB (N = 512), +0.002 dB (N = 1,024); with SPC -0.017 dB and +0.001 dB; each known to about 0.05 dB | 0.25 dB | `make bler` (89,200 frames) and `make bler BLER_SPC=1` (88,200 frames), at least 100 frame errors at each point bracketing 1 % |
| SPC shortcut against the full-tree walk (wide, non-saturating model) | 0 mismatches on 265 tie-free random codes and 1,562 tie-free single nodes (m = 4 to 64, L = 1 to 8) | 0 | `make test TESTS=model_spc` |
| Rate recovery throughput | 8.0 to 16.0 LLRs per cycle in every tested mode, except 6.1 to 7.9 for repetition with the channel deinterleaver at N = 32 or 64 and E of about 34 to 95 | 8 LLRs per cycle | `make test TESTS=recovery_rate` |
| Deliberate test bugs | 33 of 37 rows killed, 3 waived with an equivalence proof, 1 listed survivor (row 41) | every one killed or proved equivalent, at most two waived | `make mutants` |
| Proofs | 29 SymbiYosys tasks pass, every property of section 4 of doc/verification.rst by k-induction except the path manager with the sorter in place for L above 2 (bounded) | pass | `make formal` |
| Line, branch and cover-point coverage of rtl/ | 99.9 % (4,607 of 4,613), 99.8 % (3,006 of 3,012) and 128 of 128 plan points | 90 % | `make coverage` |
| Worst setup slack of gw_top, hierarchical, ASAP7 slow corner, 2.604 ns, before placement | handset +421.6 ps (TNS 0) on this tree, with the gw_core netlist synthesized from commit af534a2 (its sources differ from this tree only in gw_pkg's encoder constants, encode-time function and release number, which gw_core does not use); small-cell +502.1 ps (TNS 0), on the RTL before the recovery, encoder and reject-credit changes of release 1.1 | 0 ps or more | `make synth-top SYN_BUILD=handset`, `make synth-top SYN_BUILD=smallcell` |
| Worst setup slack inside the units | handset: gw_core +153.2 (own run), gw_enc +487.9 (own run), gw_sched +618.2 (own run), gw_recovery +421.6, gw_construct +697.7, gw_result +1,117.4, gw_intake +1,400.0, gw_host +1,445.5 ps. Small-cell: gw_core +645.2, gw_enc +408.3, gw_sched +576.8 (own runs), gw_recovery +502.1 ps | about 250 ps of margin | same |
| Worst setup slack across unit boundaries | handset +799.7 ps (gw_host to gw_sched), +1,645.1 ps into gw_core; small-cell +746.4 ps and +1,120.2 ps | 0 ps or more | same |
| Cells | handset gw_top 1,942,958, of which gw_core 707,637 each; small-cell gw_top 2,069,410, of which gw_core 793,584 each (both with the SPC unit) | none given | same |
| Layout of `gw_core`, reduced layout build (8 lanes, L up to 2, N up to 128) | Routed with 0 router DRC violations and 0 unrouted nets (44,186 cells, 4 fakeram7_64x256, 2 fakeram7_256x256, 9 fakeregfile_32x46, 36 % utilization): setup +657.7 ps and hold +40.6 ps at WC, setup +820.1 ps and hold +14.6 ps at BC, on commit af534a2 (SPC shortcut included) | no negative slack at either corner, no DRC violation, every net routed | `make pnr` |
| Gate-level core test | The reset check from X (Icarus) and a 4-job core case (N = 32, 64 and 128, L = 2) pass on the routed netlist, with results and finish cycles equal to the RTL run | pass | `make gatesim` |

## 5. Release 1.1

Release 1.1 adds the single-parity-check (SPC) node shortcut (interface
specification, sections 3.4 to 3.8). It is enabled by CTRL bit 4, is off
after reset, and gives the same decisions and path metrics as the full-tree
walk on tie-free decodes. It also contains the following changes.

- Rate recovery writes codes below N = 256 out in one pass and reads up to
  four jobs ahead, so it meets 8 LLRs per cycle for short codes.
- The UCI encoder's channel interleaver reads 16 rows per cycle, so a UCI
  encode with E = 8,192 takes 632 cycles instead of 8,244 by the formula of
  the interface specification, section 3.8, which every encode test checks
  against the actual finish.
- Reject records go to the result writer against credits for its reject
  queue, so an admission record is never held behind a reject. Before this
  change, write backpressure of 95 % could let a core finish a job whose
  admission record had not yet reached the result writer.
- A loading recovered-LLR half without sharers is never joined, and the
  two segments of a UCI job can take different shortcut enables (interface
  specification, sections 4.3 and 6.4).
- The layout build is reduced to 8 lanes and N up to 128.

## 6. Limits of this release

Release 1.1 is routed and timed with positive setup and hold slack at
both corners in its reduced layout build, and its gate-level test passes
on the routed netlist. The full configuration has no layout, because one
full core is about 710,000 to 790,000 cells after synthesis, so the full
builds are timed hierarchically before placement and setup only (hold
across unit boundaries is checked only where a layout runs, design review
SR-TIM-2). The open items are these.

- The small-cell hierarchical run was not repeated on this tree. It is on
  the RTL before the recovery, encoder and reject-credit changes. The
  handset gw_core keeps +153.2 ps in its own run, less than the margin kept
  for placement.
- Three mutant rows are waived where two are allowed, and one survives
  with neither a test nor a proof.
- Rate recovery reaches 6.1 to 7.9 LLRs per cycle, against 8, for
  repetition with the channel deinterleaver on uplink codes of N = 32 and
  64.
- CI takes about 13 minutes against the 10-minute aim.

The known-issues list in doc/verification.rst, section 6, gives these and
every other unmet target, skipped check and open item with its reason.
