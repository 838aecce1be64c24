# Guwahati-SCL

Guwahati-SCL is a 5G NR polar control-channel codec subsystem in
SystemVerilog. It decodes with CRC-aided successive-cancellation list
decoding (list size 1 to 8, or 1 to 16 in the L=16 build, mother code 32
to 1,024 bits) on two decoder cores, or three in the small-cell build,
predicts the finish cycle of every
job before it admits it, and includes rate recovery, LLR intake with soft
combining, code construction, an encoder and rate matcher, and the host,
memory and result ports. Three builds come from one RTL tree: a handset
build (DCI and PBCH decoding up to N = 512, UCI encoding), a small-cell
build (UCI decoding up to N = 1,024, DCI and PBCH encoding) and the L=16
build, which is the small-cell build with a list size limit of 16. A
decode job can use an adaptive list size, which stops at the first list
size whose CRC passes while admission still plans for the worst case, and
each core stops the clocks of its idle path lanes. A host can give up to
32 payload bits that it already knows, which every path is forced to. This
tree is release 1.6, which reads as 7 in BUILD[31:28]. Its changes are
listed in section 5, and its open items in section 6.

```
 LLR stream --> gw_intake --+               +--> gw_core 0 --+
                            |               |                |
 AXI4-Lite --> gw_host <====+==> gw_recovery+--> gw_core 1 --+--> gw_result --> AXI4 memory, irq
 (registers,  (rings,       |               |                |
  rings)       arbiter)     |               +--> gw_core 2 --+   (small-cell build)
                            |               |                |
                            +--> gw_sched --+--> gw_enc -----+
                                  gw_construct
```

## 1. Contents

The repository is organized as follows.

| Folder | Contents |
|---|---|
| rtl/ | RTL, one folder per unit. `rtl/gw_handset.f`, `rtl/gw_smallcell.f` and `rtl/gw_l16.f` are the file lists of the three builds, `rtl/gw_layout.f` that of the reduced layout build of `gw_core` |
| dv/ | Testbenches and test lists (`tests.toml`), unit and top level, cover points (dv/cover), deliberate test bugs (dv/mutants) |
| model/ | Python reference model (`gwmodel`) and the error-rate sweep |
| doc/ | Specification (`interface.rst`), architecture, design review, verification plan and known issues |
| sw/ | Register header for software |
| syn/ | ASAP7 synthesis flow (`make synth`) and layout flow (syn/pnr, `make pnr`) |
| formal/ | SymbiYosys proofs of the pending pool, the core queue, the path manager, the sorter, the LLR page pointers and reads, the attempt unit of the adaptive list size, and the clock-gate enables of the decoder core |
| scripts/ | Test runner, elaboration check, table generator, mutant, coverage, layout report, gate-level and power scripts |

## 2. Use

The test command, which CI runs after installing the Python packages of
`requirements.txt`, is:

```
make lint elab test formal mutants
```

`make lint` lints the four builds (handset, small-cell, L=16 and layout),
`make elab` elaborates them with Yosys and the corners of every
build-value range with slang. Both run their jobs in one pool of
`CHECK_JOBS` (the core count by default). `.ci/run` starts the tests and
the proofs first, runs lint and elaboration beside them, then the mutants,
and fails if any step fails. `make test TESTS=name` runs the tests whose
names contain `name`, and keeps only the executables of the simulation
images after a full run unless `KEEP_OBJECTS=1` is given. `make formal` runs every proof and fails on any
failed, undecided or timed-out proof. `make mutants` applies each
deliberate test bug of `dv/mutants/table.tsv` to a copy of the tree and
runs its catching test, proves the waived rows equivalent, and reports the
rows listed as survivors without failing on them (`make mutant-proofs` and
`make mutant-runs` are its two halves, which CI starts at different
times). The following targets
run outside CI:

| Target | Action |
|---|---|
| `make synth SYN_TOP=module SYN_BUILD=handset` | ASAP7 synthesis of one module at 2.604 ns, its timing and summary (`SYN_BUILD` is handset, smallcell or l16) |
| `make synth-top SYN_BUILD=handset` | Hierarchical timing of gw_top: gw_core, gw_enc and gw_sched synthesized alone, replaced by Liberty models of their netlists, setup at the slow corner and the reset's recovery and removal (syn/README.md) |
| `make pnr` | Layout of `gw_core` in the reduced layout build, with the report of `scripts/pnr_report.py` (detailed routing holds more than 20 GB, section 4) |
| `make gatesim` | Reset check from X in Icarus, a core test on the layout netlist against the RTL run, and the activity of four core runs (L = 1 and L = 2, gated and with the clocks held on) for `make power` |
| `make power` | Total and clock-network power of the routed layout netlist with its parasitics, at the slow corner, for each activity run of `make gatesim` (`scripts/power.py`) |
| `make seeds` | Every test marked `random` in its tests.toml at seeds 101 to 120 (`SEEDS=first-last`), one image build each, one pass or fail line per test and seed |
| `make coverage` | Line, branch and cover-point coverage over every simulation test of every build, merged by `verilator_coverage` |
| `make bler` | Error-rate sweep of the fixed-point model against floating-point CA-SCL (`BLER_L=16` at list size 16, `BLER_SPC=1` with the SPC shortcut, `BLER_FIRST=1` for the adaptive decoder from list size 1 with its mean attempt count and the false-pass rate on noise, `BLER_KNOWN=k` with a_0 to a_(k-1) known, PBCH added and the false passes with and without known bits) |

## 3. Features

Every unit is in RTL and connected in `gw_top` for every build. The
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
- CA-SCL decoding at L = 1 to 8 on two cores, or three in the small-cell
  build (L = 1 to 16 in the L=16 build), bit-exact against the model in
  the full-tree walk and with shortcuts, with RNTI lists for DCI;
- placement of each new job on a core with a free job slot and half: a
  core that is free now first, then cores without a bound job waiting by
  the predicted finish of their unfinished job, then the rest, ties to the
  lower core, so placement never depends on the absolute cycle count;
- adaptive list size with CRC early stop: attempts at the first list size
  and at twice the list size of the attempt before, up to L, ending at the
  first attempt that passes, on the same core and recovered LLRs;
- gating of idle path lanes: every per-slot register bank of the decoder
  core and every 8-lane group of its crossbar operands has a clock gate,
  whose enable is the OR of the bank's write enables, and the lane inputs
  of idle slots and lanes are held at zero. Idle stage-memory columns get
  no enable, and CTRL bit 5 holds every gated clock on. Every test runs
  with gating on;
- known payload bits: descriptor words 10 and 11 give a mask and values
  over a_0 to a_31, construction marks the known leaves before it
  classifies the tree, every path of the core is forced to them, and the
  record gives the count of known bits at which the chosen path's hard
  decision differed, for each segment;
- exact-time prediction and deadline admission, with the cost table of
  the build. A fixed-list job finishes exactly at its predicted finish.
  An adaptive job is admitted on the time of all its attempts and finishes
  exactly (a - k) (D + 4) cycles before its predicted finish when attempt k
  of a passes, on every job of every top-level test;
- encoding of DCI, PBCH and UCI (N up to 1,024, PC bits, segmentation,
  channel interleaver at 16 rows per cycle), bit for bit against py3gpp and
  the model;
- memory-port requests and result records registered at the unit
  boundaries, with the reject records sent against credits for the result
  writer's reject queue;
- result records written in the order in which they became ready, ties in
  source order, so that no record waits behind more than 2 NUM_CORES + 5
  others under memory back-pressure;
- memory errors, invalid descriptors, and reset in mid-traffic.

py3gpp 0.6.0 rate-matches by repetition only and has no puncturing,
shortening, uplink channel interleaver or PC bits. Codes it covers (N = 512
downlink, PBCH) are checked against py3gpp directly, and the others against
the reference model, whose encoder matches py3gpp wherever py3gpp applies
(`model_py3gpp`). The SPC shortcut is enabled by CTRL bit 4 and is off
after reset.

## 4. Measured results

The following table gives the measured results. Each figure names the
command that measured it, and the release or commit where it is not of
this tree.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| 48 PDCCH candidates (N = 512, L = 8) with PBCH combining, last LLR to last result | 10,034 cycles, 9,599 with SPC | 48,000 cycles | `make test TESTS=top_dr9_pdcch48` (and `top_dr9_pdcch48_spc`) |
| N = 1,024 rate-1/2 decode at L = 8 (small-cell) | 2,105 cycles, 2,010 with SPC | 3,500 cycles | `make test TESTS=top_n1024_latency` (and `top_n1024_latency_spc`) |
| N = 1,024 rate-1/2 decode at L = 16 and at L = 8 (L=16 build) | 2,617 cycles at both list sizes, 2,522 with SPC | 3,500 cycles | `make test TESTS=top_n1024_latency_l16` (and `top_n1024_latency_l16_spc`) |
| Decodes with the worst known-bit mask of their code (`gwmodel.known`) | N = 1,024 rate-1/2: 2,185 cycles (2,093 with SPC) in the small-cell build and 2,686 (2,594) in the L=16 build; 48 PDCCH candidates with PBCH combining, last LLR to last result: 12,330 cycles (12,056 with SPC) | 3,500 and 48,000 cycles | `make test TESTS=top_known_n1024` and `TESTS=top_known_pdcch48` |
| Decode time D with known bits, from the model and equal in every top-level test | PBCH (A = 32, E = 864) 354 / 380 / 406 / 433 cycles with 0, 8 and 32 known bits and the worst mask; DCI (A = 140, E = 864) 777 / 787 / 810 / 842; UCI N = 1,024 rate-1/2 2,105 / 2,140 / 2,156 / 2,185 (L=16 build 2,617 / 2,644 / 2,636 / 2,686), SPC off | none given | `make test TESTS=model_known_times` |
| Jobs with actual finish different from predicted (fixed list), or from predicted - (a - k) (D + 4) (adaptive) | 0 (an adaptive segmented job with its segments on two cores is checked by a bound, section 6) | 0 | `make test` (every core and top-level test, every build) |
| Adaptive decoder from list size 1 at 1 % BLER, against floating-point CA-SCL at L | L = 8: -0.014 dB (N = 512), +0.001 dB (N = 1,024); L = 16: +0.007 dB and +0.009 dB; mean attempts per frame 1.22 to 1.87 at L = 8 and 1.28 to 2.08 at L = 16 over the points around 1 % | 0.25 dB | `make bler BLER_FIRST=1` and `make bler BLER_FIRST=1 BLER_L=16` (78,400 and 120,000 frames) |
| False passes on noise, fixed L = 8 against adaptive from list size 1 | CRC-6 UCI 12.1 % and 12.9 %, CRC-11 UCI 0.355 % and 0.630 %, CRC-24 DCI 0 and 0 (union bounds 12.5 % / 23.4 %, 0.391 % / 0.732 %) | none given | `make bler BLER_FIRST=1` (40,000 noise frames per code) |
| Core utilization, 60 short UCI jobs posted together (small-cell, three cores), each core from its first start to its last finish | 98.9 % on each core (20 jobs each, CNT_BUSY0 to CNT_BUSY2 5,020 cycles), model 98.5 %; 96.3 % over all cores from the first start to the last finish, model 97.0 % | 90 % per core | `make test TESTS=top_core3_util60` |
| The same with 40 jobs | 98.9 % on each core (14, 13 and 13 jobs), model 98.5 %; 94.2 % over all cores from the first start to the last finish, model 93.8 % | none given (design review SR-CORE3-3) | `make test TESTS=top_core3_util40` |
| Rate-1/2 N = 1,024 decodes at L = 8 finished within one 125 µs slot (48,000 cycles) of their post | 66 with three cores; the model gives 66 with three cores and 44 with two | none given | `make test TESTS=top_core3_slot1024` |
| Path-lane register clock pulses removed by gating, while the core is busy (over the whole test in parentheses) | N = 1,024 rate-1/2 at L = 8 (small-cell) 90.3 % (93.6 %); 48 PDCCH candidates 91.4 % per core (92.1 %); adaptive UCI jobs from L_1 = 1 to L = 8 94.7 % (95.6 %); N = 1,024 at L = 2 (small-cell) 97.6 % (98.4 %); 0 with CTRL bit 5 set | none given | `make test TESTS=gate_stats` |
| BLER gap of the fixed-point model to floating-point min-sum CA-SCL at 1 % BLER, L = 8 | -0.015 dB (N = 512), +0.002 dB (N = 1,024); with SPC -0.017 dB and +0.001 dB; each known to about 0.05 dB | 0.25 dB | `make bler` (89,200 frames) and `make bler BLER_SPC=1` (88,200 frames), at least 100 frame errors at each point bracketing 1 % |
| The same gap at L = 16 | +0.008 dB (N = 512), +0.006 dB (N = 1,024); with SPC +0.007 dB and +0.007 dB; no path metric clipped (largest live metric 391 of 4,095) | 0.25 dB | `make bler BLER_L=16` and `make bler BLER_L=16 BLER_SPC=1` (137,800 frames each) |
| The same gap with a_0 to a_7 known, L = 8 (gain of the known bits over a zero mask in parentheses) | DCI (A = 100, N = 512) +0.001 dB (0.071 dB); UCI (A = 501, N = 1,024) +0.001 dB (0.016 dB); PBCH (A = 32, N = 512) +0.042 dB (0.296 dB); with SPC +0.000, +0.002 and +0.038 dB; at L = 16 +0.011, +0.008 and +0.044 dB | 0.25 dB (the gain has none) | `make bler BLER_KNOWN=8 BLER_NOISE=1000000 BLER_MINUTES=50` (216,800 frames), with `BLER_SPC=1` and `BLER_L=16` |
| False passes on 1,000,000 noise frames per code, L = 8: no known bits / with the host's check of a_0 to a_7 / a_0 to a_7 known / known and screened on a zero mismatch count | CRC-6 UCI 119,909 / 435 / 122,244 / 470; CRC-11 UCI 3,828 / 15 / 3,904 / 9; CRC-24 DCI 0 / 0 / 1 / 0 | none given | the same `make bler BLER_KNOWN=8` run |
| Shortcuts against the full-tree walk (wide, non-saturating model), L = 1 to 16 | 0 mismatches on 301 tie-free random codes (Rate-0, Rate-1, repetition); SPC: 0 on 283 tie-free codes and 2,875 tie-free single nodes | 0 | `make test TESTS=model_equivalence` and `make test TESTS=model_spc` |
| Rate recovery throughput | 8.0 to 16.0 LLRs per cycle in every tested mode, 8.4 to 11.9 for repetition with the channel deinterleaver at N = 32 and 64; the sweep of every E up to 4 N still finds 7.4 to 7.85 at N = 32 for E = 34 (one start offset) and E = 37 to 39 | 8 LLRs per cycle | `make test TESTS=recovery_rate` |
| Records taken ahead of a ready record under long write holds, against the bound of 2 NUM_CORES + 5 (11 with three cores, 9 with two) | small-cell unit test: decode 7, encode 7, reject 10; handset unit test: 5, 6 and 9; top level, three cores: decode 5, encode 7, reject 4 (rejects alone on a ring: 7, 7 and 7); top level, handset: 5, 3 and 1 | the bound | `make test TESTS=result_writer_hold`, `TESTS=writer_order` |
| Completion entries of other records written ahead of a ready record, against 2 NUM_CORES + 5 + RES_SLOTS (19 and 13) | 19 and 13 reached by the worst-case unit tests; 10 and 11 at the top level with three cores, 7 with two | the bound | `make test TESTS=result_writer_res_bound`, `TESTS=writer_order` |
| Seed sweep of the random tests, seeds 101 to 120 | release 1.5 (229 tests): 4,556 runs, 4,532 passed, seeds 101 to 108 on the tree before the sign-off changes; the seeds that still fail are listed in doc/verification.rst, section 6. The sweep of release 1.6 (268 tests marked random) was stopped unfinished (section 6) | 20 seeds per test | `make seeds` |
| Deliberate test bugs | 87 rows killed, 2 waived with an equivalence proof (29, 34), 5 listed survivors (41, 89, 91, 93, 96) | every one killed or proved equivalent, at most two waived | `make mutants` |
| Proofs | 80 SymbiYosys tasks pass (1,382 s at three jobs, the longest 205 s, beside three synthesis runs), among them the age order of the result writer at 11 and 9 sources (k-induction), the scheduler's job slots, halves, binding, record queue and core queue pushes at two and three cores (14 tasks, k-induction), the gate-enable rule of every gated bank of gw_scl (handset and layout parameters), gw_path (LMAX 2, 8 and 16) and gw_select by k-induction, the attempt unit's sequencing by k-induction at LMAX 8 and 16 and the core start queue at both start leads, every property of section 4 of doc/verification.rst by k-induction except the path manager with the sorter in place for L above 2 (bounded); at L = 16 the slot bookkeeping and metric properties are proven with the sorter's contract assumed, and the 32-to-16 sorter in 16 parts, each a range of slots or candidates | pass | `make formal` |
| Line, branch and cover-point coverage of rtl/ | release 1.5 (commit 584e8b9): 99.5 % of lines (5,191 of 5,215) and 98.7 % of branches (3,436 of 3,480) over the merged builds, every unit at 90 % or more, the changed ones gw_sched 99.9 % and 99.8 %, gw_result 100 % and 100 %, gw_recovery 99.0 % and 98.8 %, gw_host 100 % and 99.6 %, gw_top 100 % and 100 %, and the gated files of gw_scl 98.1 % and 93.7 %, gw_path 99.5 % and 95.9 %, gw_select 99.1 % and 96.9 %; 199 of 199 plan points, the 28 of list sizes 9 to 16 among them; 381 tests, the two failing ones listed known issues; release 1.6 has not run | 90 % of lines and branches per unit, every plan point | `make coverage COV_JOBS=4` (84.3 minutes on a shared machine) |
| Worst setup slack of gw_top, hierarchical, ASAP7 slow corner, 2.604 ns, before placement | release 1.6 with the reset timed (this tree): handset +349.9 ps, TNS 0, worst path inside gw_recovery, gw_construct +717.1 ps inside the unit; reset recovery +2,139.8 ps (WC) and +2,176.2 ps (BC) and removal +41.8 ps (WC) and +18.1 ps (BC) over 25,776 reset pins outside the modelled units; the small-cell and L=16 builds did not finish (section 6); release 1.6 (commit 9979a85, with the SDC that cut the reset, and RTL that differs from this tree in the release number, the bit count of the encoder's output chunks and the TAG_LEN range of an arm): handset +357.6 ps, TNS 0, worst path inside gw_recovery (2,046,784 cells), gw_construct with the known pass +728.7 ps inside the unit, gw_sched alone +466.0 ps; release 1.5: handset +329.5 ps, TNS 0, worst path inside gw_recovery (1,992,028 cells); L=16 +420.7 ps, TNS 0, worst path inside gw_recovery (5,010,951 cells); small-cell with three cores +380.5 ps, TNS 0, worst path inside gw_recovery (2,881,571 cells); gw_result with its age order +1,164.2 ps (handset), +1,000.1 ps (small-cell) and +1,138.1 ps (L=16) inside the unit; gw_sched alone +251.0 ps (handset), +401.8 ps (small-cell) and +424.4 ps (L=16), each on an input port under the 30 % input delay | 0 ps or more | `make synth-top SYN_BUILD=handset`, `smallcell`, `l16` |
| Worst setup slack of gw_core in its own run | release 1.6 with the reset timed (RTL and synthesis scripts of this tree): handset +807.5 ps, small-cell +525.2 ps, TNS 0; in the same runs gw_enc +490.7 ps and +375.1 ps, gw_sched +385.1 ps and +324.7 ps (an input port under the 30 % input delay); reset recovery +1,435.3 ps at WC and +1,429.8 ps at BC, removal +37.3 ps at WC and +18.1 ps at BC, in each of these six runs; release 1.5, with the clock gates: handset +790.1 ps (703,091 cells, 208 clock gates), small-cell +415.7 ps (765,736 cells), L=16 +548.9 ps (2,226,258 cells, 416 clock gates) | about 250 ps of margin | the unit runs of `make synth-top SYN_BUILD=handset` and `SYN_BUILD=smallcell` (`build/syn/gw_top_<build>/<unit>.rpt` and `<unit>_bc.rpt`) |
| Peak memory of synthesizing one gw_core | release 1.5 (commit 1db4694): handset 2.80 GB in 20 minutes, small-cell 2.86 GB in 32 minutes, L=16 6.11 GB in 84 minutes, with two synthesis runs at a time on a loaded machine, so no split was needed | one run on a 24 GB machine | `make synth SYN_TOP=gw_core SYNTH_ARGS=-noabc` (the flow's yosys log) |
| Layout of `gw_core`, reduced layout build (8 lanes, L up to 2, N up to 128) | Release 1.6 (commit 15e2069, whose gw_core sources equal this tree's), with the reset timed like every other port and a hold margin of 10 ps: routed with 0 router DRC violations and 0 unrouted nets (44,514 cells with 32 integrated clock gates and 1,158 asynchronous reset pins, 4 fakeram7_64x256, 2 fakeram7_256x256, 9 fakeregfile_32x46, 36 % utilization, 854 hold buffers); setup +779.8 ps and hold +33.6 ps at WC, setup +942.1 ps and hold +17.1 ps at BC, clock-gate enable checks +1,122.7 ps setup and +232.8 ps hold at WC, +1,459.2 ps and +110.3 ps at BC, reset recovery and removal +1,254.7 ps and +118.8 ps at WC, +1,537.2 ps and +66.0 ps at BC, so every criterion is met | no negative slack at either corner, no DRC violation, every net routed | `make pnr` (167 minutes, detailed routing 123 minutes at a peak of 23.4 GB with four threads, beside simulation builds for part of it) |
| Gate-level core test | On the routed netlist of commit 15e2069: the reset check from X (Icarus) passed, and a 4-job core case (N = 32, 64 and 128, L = 2) gave records and finish cycles equal to the RTL run; four activity runs (L = 1 and 2, gated and with the clocks held on) passed with records equal to the RTL | pass | `make gatesim` |
| Power of the routed layout build, slow corner, 4 jobs at N = 128 | On the routed netlist of commit 15e2069: L = 1: 30.872 mW gated against 32.541 mW with CTRL bit 5 set (clock network 2.051 against 3.160 mW); L = 2: 31.132 against 32.675 mW (2.122 against 3.160 mW); the macros are 26.738 mW in every run, because their Liberty charges every clock edge | none given | `make gatesim`, then `make power` |

## 5. Release 1.6

Release 1.6 adds known payload bits (interface specification, sections
3.4, 3.8, 3.10, 5.1 and 5.3; architecture, section 12; design review rows
SR-KB-1 to SR-KB-5). A descriptor with a zero mask gives the construction
time, node map, decode, cycle count and record of release 1.5 bit for bit.
Its main points are these.

- Descriptor word 10 is a mask over a_0 to a_31 and word 11 their values,
  in the CRC-input domain in which the payload is returned. A mask bit at
  or above A gives INVALID, and encode jobs ignore both words. Only
  payload bits are known, never a CRC, PC or filler bit, and in segment 1
  of a segmented UCI job with a filler bit a_i sits at CRC input i + 1
  (SR-KB-1). The pool entry keeps both words, and the scheduler hands
  each segment its share with the construction request.
- Construction marks the known leaves from the information set, the input
  interleaver and the mask in a pass before classification (SR-KB-2),
  which runs only for a nonzero mask and adds max(1, N/64) + 5 cycles of
  construction time (`make test TESTS=con_known_handset_step_time`). An
  inner node with a known leaf is ordinary, and a known leaf costs one
  cycle.
- A known leaf runs on the PC-leaf datapath of the core. Every path takes
  its value with the metric charge of a frozen bit, and the leaf then
  counts as a decided bit for the syndrome, the PC register, the
  information table and the path memory (SR-KB-3). Each path keeps a
  6-bit count of known leaves where the value differed from its hard
  decision, gated per slot, and record word 3 [30:25] and word 6 [30:25]
  give the count of the chosen path of each segment (SR-KB-5).
- D depends on the mask. It usually grows, because known bits break
  shortcut nodes, and can shrink slightly where a known leaf sits in an
  ordinary node. The specification gives the decode times of PBCH, one
  DCI and the rate-1/2 UCI code at N = 1,024 with 0, 8 and 32 known bits
  and the largest D of any mask (SR-KB-4), and the budgets hold there
  (section 4).

The sign-off of release 1.6 changed the following, with no change to a
cost-table entry, decode time or error-rate figure.

- The encoder counts the bits of each 64-bit output chunk at the width of
  E, so a DCI or PBCH encode at E = 8,192 is correct
  (`top_enc_dci_e8192`, `top_enc_dci_e8192_l16`).
- An arm with TAG_LEN of 0 or above 8,192 is refused like an arm with
  readers (interface specification, section 4.4), and the intake asserts
  the refusal (`top_arm_tag_len`, `top_arm_tag_len_smallcell`).
- The synchronized reset is timed as a data path. The layout takes
  `rst_ni` of gw_core with the port delays of the other inputs and reports
  recovery and removal at both corners, and the synthesis runs keep only
  the false path into the synchronizer (syn/README.md).
- `syn/summary.py` fails any synthesis run, and in `make synth-top` the
  own run of any modelled unit, on a negative slack or a missing figure.
  `scripts/pnr_report.py` takes the least slack over every path group.
- Every numbered coverage exclusion carries the text of its line, which
  `scripts/coverage.py` checks before any test runs.

### 5.1 Release 1.5

Release 1.5 adds a third decoder core to the small-cell build (interface
specification, sections 4.2, 5.3, 6.4, 6.5, 9 and 10; architecture,
section 11; design review rows SR-CORE3-1 to SR-CORE3-4). The handset and
L=16 builds keep two cores, and no cost-table entry, decode time or
error-rate figure changes. Its main points are these.

- NUM_CORES is 3 in the small-cell build and legal at 2 and 3 in
  `gw_top`. `make elab` elaborates both counts and refuses 1 and 4. The
  scheduler places jobs over six job slots and six recovered-LLR halves,
  and the result writer holds six result contexts. Core numbers are two
  bits wide everywhere, and assertions check every core number formed.
- Placement follows one rule in every build: a core that is free now,
  then cores without a bound job waiting by the predicted finish of their
  unfinished admitted job, then cores with a bound job waiting, ties to
  the lower core (SR-CORE3-1). In a two-core build this differs from
  release 1.4 only when core 0 has a bound job waiting and core 1 is busy
  without one, where core 1 is now taken.
- Result slots and live records are 8 with three cores and stay 4 with
  two (SR-CORE3-4). The result writer takes records in the order in which
  they became ready, and records ready in the same cycle lowest core
  first, then lower job slot, then the encoder's, then rejects, in every
  build (release 1.4 used a round robin).
- Each core's construction and recovery writes are registered at its
  boundary in `gw_top`. The last write still lands before the admission
  that it enables, so no cost-table entry changed (SR-CORE3-2). gw_core
  is unchanged from release 1.4.
- Record word 0 bits [15:14] hold the core number, and bit 8 keeps its
  bit 0. CNT_BUSY2 at 0x060 counts core 2's busy cycles and reads 0 in
  two-core builds. BUILD[15:12] reads the core count.
- The scheduler's job slots, halves, binding, record queue and core queue
  pushes are proven at two and three cores (formal/sched).

The sign-off of release 1.5 changed the following, with no change to a
cost-table entry, decode time or error-rate figure.

- The result writer takes records in the order in which they became ready
  (interface specification, sections 5.4 and 9; architecture, section
  11.6). An age matrix (`gw_result_age`) orders the result contexts, the
  encoder context and the four reject entries, which replace the reject
  FIFO. From its ready cycle a record has at most 2 NUM_CORES + 5 records
  taken ahead of it (11 with three cores, 9 with two), which an assertion
  checks, and at most 2 NUM_CORES + 5 + RES_SLOTS completion entries of
  other records written ahead of its own (19 and 13). The pick is formed
  in the same cycle as before, so no record is written later. Design
  review rows SR-RES-1 and SR-RES-2 hold the cases found in the plan.
- The half-error check of the scheduler skips encode jobs, whose pool
  entries never write a half binding, and the binding is reset, so an
  encode job never gets LLR_FETCH without a memory error
  (`sched_unit_stale_binding`).
- The specification gives when a fetched descriptor enters the pending
  pool and when a DEADLINE reject becomes ready at the result writer
  (sections 5.4, 6.2 and 7), which a top-level test of the record order
  needs.
- The model-generated cases of the recovery and construction unit tests
  reach every core of the build.
- Verification added at the sign-off: a proof of the age order, result
  unit tests with a reset while every reject entry, the offer register
  and the writer hold records, core testbench checks that no gate of
  gw_path or gw_select and no stage-memory column of an idle slot opens
  after an attempt's start, and an arm race test whose window is repeated
  so that every seed meets the arm's handshake cycle. The gate cover
  points are bound into the units that own the enables and are not named
  from gw_core, because Verilator 5.052 sizes such names in the
  parameters of a bind at the default LMAX of the submodule.

Release 1.4 added the gating of idle path lanes (interface specification,
section 3.9): a clock gate (`gw_clk_gate`) on every per-slot register bank
of gw_scl, gw_path and gw_select and on every 8-lane group of the gw_scl
crossbar operands, 208 per core, each enabled by the OR of its bank's
write enables; lane inputs of idle slots and lanes held at zero;
column-group enables in `gw_ram_1p` so that idle stage-memory columns get
no enable; all slots written at every start and restart (SR-GATE-1); and
CTRL bit 5 to hold every gated clock on.

Release 1.3 added the adaptive list size with CRC early stop (descriptor
word 0, bits 31:28, attempts at L_1, 2 L_1 and so on up to L on the same
core, admission on the worst case D_w = a D + 4 (a - 1), an exact finish
(a - k) (D + 4) cycles early when attempt k passes), the core start
registered at the gw_core boundary, placement of jobs posted together on
different cores, and the lane merge of rate recovery.

Release 1.2 added the L=16 build (`rtl/gw_l16.f`, BUILD[3:0] = 4), with an
exact 32-to-16 sorter and a fork period of 4. Release 1.1 added the
single-parity-check shortcut (CTRL bit 4), rate recovery in one pass for
codes below N = 256 with read-ahead of four jobs, the 16-row channel
interleaver of the UCI encoder and the reject credits between the scheduler
and the result writer.

## 6. Limits of this release

Only `gw_core` is placed and routed, and only in the reduced layout build
(8 lanes, L up to 2, N up to 128). A full core has many times the cells
of the reduced core, whose detailed routing already holds more than 20 GB
of the 24 GB build machine (section 4), so neither a full core nor the
front-end units (gw_host, gw_intake, gw_recovery, gw_construct, gw_sched,
gw_enc and gw_result) have a layout. They are timed after synthesis,
hierarchically and before placement, for setup at the slow corner and for
the recovery and removal of the synchronized reset against a budget for
its buffer tree (syn/README.md). Hold across unit boundaries is checked
only where a layout runs (design review SR-TIM-2). The open items are
these.

- `make synth-top` with the reset checks of this tree passed in the
  handset build. In the small-cell build only its unit runs finished, and
  the L=16 build did not finish, so their gw_top figures are of release
  1.5 RTL and of the SDC that cut the reset (doc/verification.rst,
  section 6).
- `make coverage` has not finished on release 1.6, and its seed sweep
  was stopped unfinished after it showed a stimulus limit of one
  known-bit generator (doc/verification.rst, section 6).
- `core_l16_gate_pairs_seed101` stays a listed known issue, because the
  specification does not time the traceback that frees a job slot.
- Mutant rows 41, 89, 91, 93 and 96 are listed survivors, and rows 32, 50,
  55 and 64 are killed only by assertions (doc/verification.rst,
  section 6).
- PBCH decoding with known bits is tested at the top level in the handset
  build only, the one build that decodes PBCH.
- A wrong known value can still end in a pass when the CRC is short
  (`make test TESTS=model_known_decode`), so a host must read the mismatch
  count and not only the status.
- An adaptive segmented job whose two segments ran on different cores is
  checked at the top level by a bound on its finish gap, not exactly,
  because the ports do not show each segment's start.
- The power figures of `make power` come from the reduced layout build at
  the slow corner with four-job activity files. The fakeram Liberty files
  charge every clock edge whatever the enables, so the stage-memory column
  enables save nothing in those figures.
- Gating checks: the gate-enable proofs hold by construction, and the
  attempt tags cannot see a stale value written earlier in the same
  attempt. The checks that idle-slot gates stay closed run in the SCL
  and core unit testbenches, not in the top-level testbench. The SCL
  testbench compares only the slots below the list size, because gated
  slots hold their last values.
- Adaptive list size: an adaptive job's predicted finish is its worst
  case, so predicted and actual finish agree exactly only through the
  relation word 2 = word 1 - (a - k) (D + 4). An adaptive blind search is
  slower than a fixed-list one, and the false-pass rate on noise rises
  (12.9 % against 12.1 % for CRC-6 UCI at L = 8, section 4).
- Rate recovery still reaches only 7.4 to 7.85 LLRs per cycle, against 8,
  for uplink repetition at N = 32 with E = 37 to 39 and for one start
  offset at E = 34.
- A fork period of 4 with a list size limit of 8 or less is legal but only
  elaborated, never simulated.
- CI takes longer than the 10-minute aim (doc/verification.rst, section 6).

The known-issues list in doc/verification.rst, section 6, gives these and
every other unmet target, skipped check and open item with its reason.
