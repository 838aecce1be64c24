# Coverage

## 1. Collection

`make coverage` builds every simulation test of the `tests.toml` lists with
Verilator line, toggle and user coverage, runs it, merges the data files
with `verilator_coverage` and writes the per-unit figures, the cover points
and the largest uncovered regions to `build/coverage/summary.txt`. Images,
case files, logs and data stay under `build/coverage/`. Script tests (model
checks, proofs, header checks) have no simulation image and are listed as
skipped. `make coverage TESTS=name` runs a subset, and
`scripts/coverage.py --report` makes the summary again from the stored data.
`scripts/coverage.py --expr` adds Verilator's expression coverage, which
makes the top-level images much larger.

Only files under `rtl/` count. The testbench folders are switched off in
`coverage.vlt`, and the report drops any point outside `rtl/`. A point is
counted once per source location, summed over both builds, all instances
and all testbenches. The target fails on a failing test, a missing data file
or a data line that does not parse.

The following table gives the figures of the summary.

| Figure   | Meaning                                                                      |
|----------|------------------------------------------------------------------------------|
| lines    | Statement lines in the spans of Verilator block and branch points, hit when every point spanning the line was hit |
| branches | Verilator branch points: each arm of an if/else (an absent else included), each case item, each arm of ?: |
| toggles  | Each bit of each signal in each direction, within Verilator's width limit   |
| expr     | Expression terms, with `--expr` only, not part of the goal                  |

A continuous assignment without ?: has no line or branch point, so it counts
through its toggles only. The goal is 90 % of lines and of branches over
`rtl/`.

## 2. Exclusions

`exclusions.txt` holds one rule a line: the file, the lines (`N`, `N-M`, or
`ifndef-SYNTHESIS` for every `` `ifndef SYNTHESIS `` block of the file), the
kinds it applies to and the reason. The script applies the rules and lists
each with the number of points it removed. The RTL is never edited for
coverage.

## 3. Cover points

The cover points of the verification plan, section 3, are cover properties
in `gw_cover.sv`, bound to module ports in `gw_cover_bind.sv`. The following
table gives the modules and what their points observe.

| Module               | Bound to        | Points                                                                 |
|----------------------|-----------------|------------------------------------------------------------------------|
| `gw_cover_construct` | `gw_construct`  | Rate-matching mode, E next to the boundary, N, segmentation and PC bits of each request |
| `gw_cover_enc`       | `gw_enc`        | Rate-matching mode, E next to the boundary, segmentation and PC bits of each job |
| `gw_cover_recovery`  | `gw_recovery`   | Rate-matching mode and E against N of each request, channel deinterleaver |
| `gw_cover_core`      | `gw_core`       | List size at start, CRC failure, matching RNTI entry of DCI results, segmentation and PC bits from the slot parameters |
| `gw_cover_walk`      | `gw_scl_walk`   | N at start, each node type as a shortcut and walked                     |
| `gw_cover_sort`      | `gw_path_sort`  | Metric ties, and ties decided by parent slot or by bit                  |
| `gw_cover_sched`     | `gw_sched`      | Pool full                                                               |
| `gw_cover_result`    | `gw_result`     | Completion ring full and wrap-around                                    |
| `gw_cover_fetch`     | `gw_host_fetch` | Descriptor ring wrap-around                                             |
| `gw_cover_top`       | `gw_top`        | Memory error per requester and channel, reset in mid-transfer           |

The following definitions apply where the plan leaves room.

- E next to the boundary: a shortened code whose E plus one would puncture
  (16 K <= 7 (E + 1)), and a punctured code whose E minus one would shorten
  (16 K > 7 (E - 1)). Both use the segment values of K and E. The recovery
  request carries no K, so these two points exist at construction and the
  encoder only.
- Walked node: an aligned block of 2 to 64 leaves whose leaves all leave the
  walker as single leaf operations. Its type follows from the leaf types
  (all frozen, all information, or frozen with a last information leaf).
- Sorter ties: two live finite candidates with the same metric. The tie is
  decided by parent slot or by bit when one of the two survives and the
  other does not.
- Reset in mid-transfer: the first clock with rst_ni low, while a read burst
  has delivered a beat but not its last, a write burst has sent a beat but
  not its last, or a stream segment has sent a beat but not TLAST.

The summary reports each point as hit, with its count and the tests that hit
it at the place the plan names, or as missed. Verilator reports cover
properties only through the data files, so the script reads them there.
