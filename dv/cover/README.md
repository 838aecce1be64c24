# Coverage

## 1. Collection

`make coverage` builds every simulation test of the `tests.toml` lists with
Verilator line and user coverage (`--coverage-line --coverage-user`), runs
it with its own data file and merges the files with `verilator_coverage
--write`. The figures are read from the outputs of `verilator_coverage`
itself: the lcov data that `--write-info` writes from the merged file
(`--filter-type line` and `--filter-type branch`), and for the cover points
the listing that `--annotate-points` writes from each test's file
(`--filter-type user`). `scripts/coverage.py` runs the tests, calls the tool
and adds up its records per unit, the folder under `rtl/`. Script tests
(model checks, proofs, header checks) have no simulation image and are
listed as skipped. An image is built again only when a file in its
Verilator dependency list (sources, include files, file lists and the
Verilator binary) is newer than the image. `make coverage TESTS=name` runs
a subset, and `scripts/coverage.py --report` makes the summary again from
the stored data files.

Every compile process and every test run holds one of the `-j` job tokens
(`COV_JOBS` in make). Top-level images compile one at a time, each with two
processes unless `--build-jobs` gives another count, for every build (`1`)
or per build (`handset=1,l16=2`). A full run of release 1.5 with
`COV_JOBS=4` took 84.3 minutes (verification plan, section 5.2). Where the
machine is short of time or memory, the `--reduced` run takes only the
tests that `unit_tests.toml` lists for each unit, 16 tests in 13 images
that ran in 10.2 minutes and 5.8 GB with `COV_JOBS=3`.
`scripts/coverage.py --report --choose` writes that file from the data
files of a full run. It picks tests by their run and compile times until
the merged data of the chosen tests gives every unit and every group of
gated files 92 %, or all that the full run reached where that is less.
Extra options reach the script through `COV_ARGS`, for example `make
coverage COV_JOBS=2 COV_ARGS="--reduced --build-jobs 1"`.

Only files under `rtl/` count. The testbench folders are switched off in
`coverage.vlt`. Records of every instance, build and testbench are merged by
source line. The tests of every build run, the L=16 build (`l16`)
included, each in the image of its own build. The target fails on a failing
test, a missing data file or a record of the lcov data that does not parse. A failing test that its list
marks as a known issue is listed with its reason and does not fail the
target. A full run and a reduced run also fail when the goal is not met for
rtl/ or for any unit, or when one of the units that `scripts/coverage.py`
lists as changed or gated (`CHANGED_UNITS` and `GATED_UNITS`) or the files
with clock gates of scl, path and select have no line or no branch records.
A full run also fails when a plan cover point is missed at its place or an
exclusion matches no record. A run of a few named tests is held to none of
these. Toggle and expression coverage are not
collected, since the goal names lines and branches only.

The following table gives the figures of the summary and the records they
are counted from.

| Figure       | Records                                              | Meaning                                                                 |
|--------------|------------------------------------------------------|-------------------------------------------------------------------------|
| lines        | DA of the line and branch data                       | A source line with a block, case item or branch point, hit when any point on it was hit |
| branches     | BRDA of the branch data                              | An if/else or ?: arm, counted once for each line and arm name           |
| cover points | `point: type=user` lines of the annotated sources    | A cover property, by module and label, hit when any test hit it         |

Note that `verilator_coverage` writes a BRDA record only for a line that
holds more than one point, and repeats an arm on the lines of its body
where other points fall, so an arm with a long body weighs more than one
with a single statement. The goal is 90 % of lines and of branches, both
over `rtl/` and for each unit, taken over the tests of all builds together.
It also holds for the files with clock gates of scl, path and select,
which the summary counts again in rows of their own (`scl gated`).
The summary also gives the lines and branches of each build from the tests
of that build alone, for information, since a build leaves the logic of the
others unused (list sizes above 8 run only in the L=16 build). The annotated
sources of the merged file are written to `build/coverage/annotated`, where
a line that was never hit starts with `%`.

## 2. Exclusions

`exclusions.txt` holds one rule a line: the file, the lines (`N`, `N-M`,
`function:NAME` for the lines of one or more functions named with commas,
or `ifndef-SYNTHESIS` for every `` `ifndef SYNTHESIS `` block of the file),
the kinds it applies to (`line`, `branch` or `all`) and the reason. A
numbered rule also gives, before its reason, the source text of its line,
or of the first and last line of its range, each in double quotes. Before
any image is built, the script compares that text with the source, ignoring
white space, and stops with the line the rule names, the text it holds and
where the expected text is now. `scripts/coverage.py
--check-exclusions` runs that check alone in under a second. The script
drops the DA and BRDA records that a rule matches and lists every rule with
its reason, the number of records it removed and the source text of the
first line of each range. Functions are named rather than numbered, so they
follow their code. The RTL is never edited for coverage.

## 3. Cover points

The cover points of the verification plan, section 3, are cover properties
in `gw_cover.sv`, bound to module ports in `gw_cover_bind.sv`. The following
table gives the modules and what their points observe.

| Module               | Bound to        | Points                                                                 |
|----------------------|-----------------|------------------------------------------------------------------------|
| `gw_cover_construct` | `gw_construct`  | Rate-matching mode, E next to the boundary, N, segmentation and PC bits of each request |
| `gw_cover_enc`       | `gw_enc`        | Rate-matching mode, E next to the boundary, segmentation and PC bits of each job |
| `gw_cover_recovery`  | `gw_recovery`   | Rate-matching mode and E against N of each request, channel deinterleaver |
| `gw_cover_core`      | `gw_core`       | List size at start (9 to 16 in the L=16 build only), CRC failure, matching RNTI entry of DCI results, segmentation and PC bits from the slot parameters |
| `gw_cover_walk`      | `gw_scl_walk`   | N at start, each node type as a shortcut and walked                     |
| `gw_cover_path`      | `gw_path`       | SPC nodes by list size class, x_p flipped at entry, by a fork and before a fork |
| `gw_cover_sort`      | `gw_path_sort`  | Metric ties, and ties decided by parent slot or by bit, and at LMAX = 16 the same at L = 16, infinite candidates of the 32-to-16 sort and list sizes 9 to 15 |
| `gw_cover_sched`     | `gw_sched`      | Pool full, list field 0 of a decode descriptor taken, and at LMAX = 16 a core started at L = 16 |
| `gw_cover_place`     | `gw_sched_dispatch` | Placement of a new job at three cores decided by each rank, and each kind of tie |
| `gw_cover_result`    | `gw_result`     | Completion ring full and wrap-around                                    |
| `gw_cover_result_meet` | `gw_result`   | Results of three cores ready at the writer in one cycle                 |
| `gw_cover_result_age` | `gw_result`    | Age order of the writer: a record taken before a younger, lower-numbered one, encoder and reject records before later core records, a wait count at half its bound |
| `gw_cover_fetch`     | `gw_host_fetch` | Descriptor ring wrap-around                                             |
| `gw_cover_gate`      | `gw_scl` (in `gw_cover_gate_scl`), `gw_scl_node`, `gw_scl_psum`, `gw_scl_spc`, `gw_path`, `gw_select` | Gate enables of each kind rising during a decode, and one staying low through it |
| `gw_cover_clk_on`    | `gw_top`        | CTRL bit 5 set and cleared while a core is busy                         |
| `gw_cover_top`       | `gw_top`        | Memory error per requester and channel, reset in mid-transfer           |

Every image compiles `gw_cover.sv`, the layout build included, whose file
list has no scheduler or result package. A cover module therefore uses
only the packages of every build (gw_pkg, gw_scl_pkg and gw_path_pkg) and
takes the state codes of other units as parameters from its bind, as
`gw_cover_place` does.

The following definitions apply where the plan leaves room.

- E next to the boundary: a shortened code whose E plus one would puncture
  (16 K <= 7 (E + 1)), and a punctured code whose E minus one would shorten
  (16 K > 7 (E - 1)). Both use the segment values of K and E. The recovery
  request carries no K, so these two points exist at construction and the
  encoder only.
- Walked node: an aligned block of 2 to 64 leaves whose leaves all leave the
  walker as single leaf operations. Its type follows from the leaf types
  (all frozen, all information, or frozen with a last information leaf).
- Walked SPC node: an aligned block of 4 to 64 leaves, walked as above,
  whose first leaf is frozen and whose other leaves are information bits.
- SPC points: the SPC entry is the Rate-0 event without rotation that the
  core sends to the path manager, with the parity charge of each slot in
  pen0. The list size classes are 1, 2, 3 to 4 and 5 to 8, taken at the
  first fork of an SPC node. x_p is flipped at entry when a finite slot is
  charged, by a fork when a finite survivor of an SPC fork took bit 1, and
  before a fork when a finite slot forks while its x_p differs from its hard
  decision, so that candidate 1 takes the penalty abs(alpha_j) -
  abs(alpha_p). That state is tracked from the entry charge through the
  survivor maps, so a node whose alpha_p is zero is never counted as
  flipped.
- Sorter ties: two live finite candidates with the same metric. The tie is
  decided by parent slot or by bit when one of the two survives and the
  other does not. A candidate is live when it is finite and its slot is
  below the list size. The L = 16 tie points are the same ties at a list
  size of 16, among 32 candidates.
- Infinite candidates of the 32-to-16 sort, at a list size of 16: kept when
  fewer than 16 candidates are live, so infinite ones survive; dropped when
  some are infinite and at least 16 are live; none when all 32 are finite.
  An infinite candidate is not above a finite one when its metric is less
  than or equal to that of a live candidate, so only its flag orders them.
- List field 0 read as 16: a core job started with a list size of 16 in the
  L=16 build. The descriptor field is 4 bits wide, so only the field 0 gives
  that size at the top level.
- SPC list size class 9 to 16: as the other classes, in the L=16 build.
- Reset in mid-transfer: the first clock with rst_ni low, while a read burst
  has delivered a beat but not its last, a write burst has sent a beat but
  not its last, or a stream segment has sent a beat but not TLAST.

- Placement rank: a new job is placed (a half allocated, not joined) in
  the three-core build, and the first rank in which the chosen core
  differs from another usable core (a free half and a free job slot) is
  the one named. The ranks are free now (no unfinished job and no bound
  job waiting), no bound job waiting, and then the predicted finish, which
  must be later on the other core. The ranks are computed in the cover
  module from the dispatch inputs, not taken from the scheduler.
- Placement tie: the chosen core and a usable core above it are both free
  now, or both busy without a bound job waiting with equal predicted
  finishes.
- Three results in one cycle: each of the three cores has a result
  context ready at the result writer (record, payload and finish all in)
  in the same cycle. It is taken from the writer's own ready vector, since
  the ports show only the arrival of each part.
- Age order: the cover module keeps for every pair of ready sources which
  one turned ready first, from the writer's ready vector alone. A record is
  taken before a lower-numbered one when the writer loads a source while a
  lower-numbered source that turned ready later is still waiting. The
  encoder and reject points are the same with the encoder or a reject
  entry loaded and a later core context waiting. The wait point is a ready
  source for which the writer's own reference count of records taken ahead
  of it (`queued`) has reached half of WAIT_BOUND (2 NUM_CORES + 5).
- Gate enable kinds: the per-slot banks of gw_scl (pointers, node LLRs,
  node sums, partial sums, SPC trees and the stage registers), the 8-lane
  groups of the crossbar operands, the slot and stage banks of gw_path and
  the syndrome banks of gw_select. Every unit that owns enables holds an
  instance of `gw_cover_gate` connected to its own signals, and a point is
  hit when any instance hits it. The enables are not named hierarchically
  from `gw_core`, because with such names inside `$bits` in the bind
  parameters Verilator 5.052 declares the enables of gw_scl_node,
  gw_scl_psum, gw_scl_spc and gw_scl_regs at their default LMAX of 8 in the
  L=16 build, and the gate assertions fire. gw_scl_regs has no start
  input, so its enables are formed again in the instance of gw_scl from
  the write port of gw_scl_regs. A decode runs from the cycle after an
  attempt start to the fall of the busy output of gw_scl or gw_select.
  gw_scl_node, gw_scl_psum, gw_scl_spc and gw_path have no busy output,
  so there a decode runs to the next attempt start, and the last decode of
  a test gives no low point. Their enables are write enables of the walk
  and stay low between attempts. A rise is an enable bit that goes high
  during a decode, and a bank stays low when one of its enable bits never
  goes high from the cycle after the start to the end. The start cycle is
  left out, because the start writes every slot.
- CTRL bit 5 during a job: the bit as held in `gw_top` changes while any
  core is busy.

The summary reports each point of each plan row as hit, with its count and
the tests that hit it at the place the plan names, as missed, or as absent
when its module was in no image that ran. A point counts at a place only
when a test of that place hit it (for example `top_` tests for the top
level). A place can also name builds, so that the L = 16 points count only
for tests of the `l16` build and the list field 0 at the top level of the
builds of LMAX 8 only for `handset` and `smallcell` tests. Points that
exist only at LMAX = 16 are in generate blocks, so the images of the other
builds do not hold them.
