==========================================
Guwahati-SCL Polar Codec: Verification
==========================================

1. Approach
===========

The block has one transaction-level reference model in Python with NumPy
(model/gwmodel). It is written from the interface specification and 3GPP
TS 38.212 by engineers who do not read the RTL, and it is the source of every
expected value, together with py3gpp where py3gpp covers a case. Where the
model and the RTL disagree, the specification decides which one is fixed.

Simulation runs in Verilator with assertions on, x-initial and x-assign
unique and a random initial state (+verilator+rand+reset+2). Every testbench
has a cycle watchdog, so a hang fails the test. Tests are declared in
tests.toml files under dv/ and run by ``make test``.

2. Test plan
============

The following table lists the test groups and what each one checks.

.. list-table::
   :header-rows: 1

   * - Group
     - Location
     - Checks
   * - Model
     - dv/model
     - py3gpp cross-check of the model encoder, encode and decode round
       trips, shortcut equivalence (design review DR-1), case generators
   * - Encoder unit
     - dv/unit/enc
     - Coded bits bit for bit against py3gpp (DCI and PBCH at N = 512) and
       the model, compute time equal to the specification's formula
   * - Core unit
     - dv/unit/core
     - Decisions, metrics, chosen path, payload and decode cycle count
       against the model, N 32 to NMAX, L 1 to 8, shortcuts off and on
   * - Sorter unit
     - dv/unit/path
     - 16-to-8 selection and the tie rule against a testbench reference
   * - Construction unit
     - dv/unit/construct
     - Node map, information table, parameters and cycle count against the
       model for every job type and rate-matching mode
   * - Recovery unit
     - dv/unit/recovery
     - Recovered groups against the model in every mode, memory errors
   * - Intake, host, scheduler and result units
     - dv/unit/*
     - Unit behaviour against testbench references written from the
       specification
   * - Top level
     - dv/top
     - End-to-end decodes and encodes, errors, backpressure, reset in
       mid-traffic, the design review cases

3. Cover points
===============

The following cover points must be hit by the test suite.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
   * - Every rate-matching mode, including E one below and one above the
       puncture/shorten boundary and E above N
     - recovery, construction, encoder, top level
   * - N = 32, 64, 128, 256, 512 and 1024
     - core, construction, top level
   * - L = 1, 2, 4 and 8
     - core, top level
   * - Each node type taken as a shortcut and walked
     - core
   * - Sorter ties on metric, on parent slot and on bit
     - sorter, core
   * - All paths failing CRC
     - core, top level
   * - DCI with each of four RNTI list entries matching
     - core, top level
   * - Segmented UCI and PC bits with and without the row-weight bit
     - construction, encoder, core (small-cell)
   * - Pool full, completion ring full, ring wrap-around
     - top level
   * - Memory error on each requester
     - top level
   * - Reset during a read burst, a write burst and a stream segment
     - top level

4. Mutants and proofs
=====================

The mutant table (dv/mutants/table.tsv) holds 30 deliberate test bugs, one
line each, drawn with shuf across the ten unit folders, 15 in control logic
and 15 in datapath logic, each with its catching test. ``make mutants``
applies each one to a copy of the tree and runs that test. In the run of
this landing 25 were killed. Two are waived as equivalent (a widened
part-select whose extra bits the assignment truncates, rows 21 and 29).
Three survive and are listed below (rows 11, 12 and 26). A mutant recorded as
killed that survives fails ``make mutants``.

The SymbiYosys proofs are listed in formal/path/README.md and in the
scheduler's proof files. They run as the tests ``formal_path`` and
``sched_formal``, which fail on any failed, undecided or timed-out proof.

5. Known issues
===============

Each line gives an item that is missing, failing or unmet, and the reason.

- gw_core misses 2.604 ns after synthesis (``make synth``, handset build,
  ASAP7 slow corner, before placement): worst setup slack -915 ps, total
  -353 ns, 702,040 cells. The worst path runs from the job port through the
  small-stage register crossbar of gw_scl into the Rate-0 and repetition
  adder tree of the node unit, which needs another pipeline stage. Counted
  from registers only (a query of the same netlist by hand, not part of
  the make target), the worst slack is -229 ps, from the walker's n_log2
  register to the same adder tree. This is
  the first of the two attempts at the clock. The scheduler, intake,
  recovery, host and result units have not been synthesized.
- The layout (``make pnr``), the gate-level test from X and the synthesized
  netlist test are not built yet.
- Coverage collection (``make coverage``) is not built, so the 90 % line and
  branch goal and the cover points of section 3 are not measured.
- The formal proofs run inside ``make test`` (``sched_formal``,
  ``formal_path``). ``make formal`` runs them alone but is not a CI step of
  its own yet.
- A clean CI run (``.ci/run``: lint, elab, test and mutants) took about
  17 minutes on 8 cores, over the 10-minute aim. Compiling the two top-level
  testbench images takes about 7 minutes of it.
- The 16-entry pool proof did not finish in 10 minutes. The pool is proven
  at 4 and 8 entries, and the scheduler's release logic only by assertions
  and simulation.
- The full 16-to-8 sorter is not formally proven (no engine closed it in
  10 minutes). gw_path is proven without bound for list sizes up to 2 and
  bounded at depth 8 for list size 8.
- Rate recovery misses its budget of 8 LLRs per cycle (design review DR-9)
  in some modes: 7.0 LLRs per cycle at N = 1,024 and E = 1,024, 6.8 at
  N = 512 and E = 864 and with the channel deinterleaver, because each job
  waits about 18 cycles for its first read (``recovery_rate_handset``).
- The encoder's uplink channel interleaver delivers one bit per cycle, so a
  UCI encode with E = 8,192 takes about 8,300 cycles.
- Only two jobs can share one recovered-LLR half at a time, because a job
  joins a half only when it gets a job slot on that core. Further jobs on
  the same key recover again.
- The descriptor fetch hands one descriptor to the pool every two cycles and
  keeps at most two fetches in flight per ring.
- The BLER sweep ran at one input scale against a min-sum floating-point
  reference, on 6,000 to 10,000 frames. The full 1 % BLER measurement is not
  done.
- Reduced layout configurations (fewer lanes or paths, smaller N) pass lint
  but have not been simulated, because the case generators assume 64 lanes
  and 8 paths.
- The intake's one-cycle settle after a generation change is not exercised by
  any test; removing it went undetected in a probe.
- A scheduler probe fault (joining a loading half that has no sharers left)
  was not caught by any test.
- Mutants 11, 12 and 26 survive. Row 11 removes a guard of gw_result that the
  single-task writer makes redundant, row 12 widens a payload mask that
  repeats the core's own zeroing, and row 26 changes a reset value that is
  overwritten at every job start. Each needs an equivalence proof with eqy
  or a test before sign-off.
- In the generated core cases the L = 2 tie of design review DR-1 does not
  change the reported path, so only the L = 1 tie shows a difference
  between the walks in the RTL tests.
- The SR-4 test jumps the cycle count by more than 2^31 while the block is
  idle instead of simulating that many cycles.
