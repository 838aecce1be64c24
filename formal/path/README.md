# Path Manager Proofs

## 1. Design

The proofs cover the slot bookkeeping of the path manager: the rank select of
the candidate sorter (`gw_path_sort`) and the survivor map, slot flags and
normalization of `gw_path`. Each property is written twice. The harness holds
an immediate assertion for Yosys, and the same check is written as a
concurrent SVA for Verilator in the branch compiled without `FORMAL`. Both
forms read the same check signals computed in the harness.

The following files are placed in this folder.

| File                     | Contents                                               |
|--------------------------|--------------------------------------------------------|
| `gw_path_sort_formal.sv` | Sorter harness with its reference order and properties |
| `gw_path_check.sv`       | Survivor map and slot checker, bindable into `gw_path` |
| `gw_path_formal.sv`      | `gw_path` harness with the walker rules and lemmas     |
| `gw_path_bind.sv`        | Binds `gw_path_check` into every `gw_path` instance    |
| `gw_path_sort.sby`       | Sorter proofs                                          |
| `gw_path.sby`            | `gw_path` proofs                                       |

Both harnesses read the RTL with `SYNTHESIS` and `FORMAL` defined, so the
concurrent assertions inside the RTL itself are not part of the proofs. They
still run in every simulation.

## 2. Properties

The sorter key is the tuple (infinite flag, metric, candidate index), compared
in that order, and L is the list size of the sort. The sorter properties below
are checked on every sorter output.

| Property          | Statement                                                              |
|-------------------|------------------------------------------------------------------------|
| `sort_latency`    | A result appears exactly 2 cycles after its input and never otherwise  |
| `sort_distinct`   | Slots 0 to L - 1 hold distinct candidates                              |
| `sort_order`      | Slot r sorts strictly before slot r + 1 for r + 1 < L                  |
| `sort_best`       | Every candidate not selected sorts after slot L - 1                    |
| `sort_fields`     | The flag and metric of slot r are those of its candidate               |
| `sort_idle`       | Slot r at or above L takes candidate 2r, infinite, with its own metric |

Order and best together mean that slot r holds the candidate of rank r, so
each slot below L receives exactly one candidate and the set is the L best.

The `gw_path` properties are listed in the next table. A fork is an event of
kind `DEC_FORK`, and the slot state after a fork is read one cycle after the
survivor map.

| Property            | Statement                                                                |
|---------------------|--------------------------------------------------------------------------|
| `path_fork_latency` | The survivor map appears exactly 2 cycles after its fork, never otherwise |
| `path_map_once`     | The (parent, bit) pairs of all LMAX slots are distinct, slots below L take parents below L and slots at or above L keep (own slot, 0) |
| `path_parent_live`  | After a fork every finite slot has a parent that was finite at the fork  |
| `path_finite_count` | After a fork exactly min(L, 2F) slots are finite, F being the finite slots at the fork |
| `path_norm_zero`    | After a fork slot 0 is finite with metric 0                              |
| `path_metric`       | After a fork every finite metric is its candidate metric less the best one |
| `path_sorted`       | After a fork the finite metrics do not decrease with slot number        |
| `path_inf_order`    | Slot 0 is always finite and no finite slot sits above an infinite one    |
| `path_inf_list`     | Slots at or above the list size are always infinite                      |

The `gw_path` harness assumes the walker rules that `gw_path` asserts on its
own inputs. No event or job start arrives in the two cycles after a fork, a
start never coincides with an event, and the list size of a job is 1 to LMAX.
The traceback port is held idle because the path memory is outside these
proofs.

## 3. Proofs

`PM_W` is a package constant, so the metric width is reduced by an assumption
instead. With a penalty bound of w, every penalty of `gw_path` is below 2^w.
`gw_path` only builds with LMAX = 8, so its proofs bound the list size of a job
instead. The proofs in the suite are listed below, with the time of one run
on a shared machine. Under heavy load the times were up to four times longer.

| Proof                  | Size                               | Engine       | Kind                 | Time |
|------------------------|------------------------------------|--------------|----------------------|------|
| `gw_path_sort prove2`  | LMAX 2, full metric                | smtbmc yices | k-induction, depth 5 | 2 s  |
| `gw_path_sort bmc4`    | LMAX 4, full metric                | abc bmc3     | bounded, depth 5     | 28 s |
| `gw_path_sort cover4`  | LMAX 4, full metric                | smtbmc yices | cover, depth 6       | 2 s  |
| `gw_path bmc2`         | L up to 2, full metric             | smtbmc yices | bounded, depth 12    | 13 s |
| `gw_path prove2`       | L up to 2, full metric             | smtbmc yices | k-induction, depth 6 | 5 s  |
| `gw_path bmc4`         | L up to 4, penalty bound 2         | abc bmc3     | bounded, depth 9     | 18 s |
| `gw_path bmc8`         | L up to 8, penalty bound 1         | abc bmc3     | bounded, depth 8     | 60 s |
| `gw_path cover2`       | L up to 2, full metric             | smtbmc yices | cover, depth 12      | 6 s  |

The sorter holds no state beyond its two pipeline stages, and its harness
ties both stages to the input copy by lemmas. A bounded depth of 5 therefore
checks a result computed from an arbitrary input vector, which is every
behaviour the sorter has. In `gw_path`, depth 8 reaches the state after one
fork that follows a job start, depth 9 the survivor map of a second fork and
depth 12 the state after three forks from reset.

Note that the rank select is a counting argument, and SAT solvers scale badly
on it. At 8-to-4 only abc bmc3 closed, while smtbmc with yices, boolector or
bitwuzla, btormc and abc pdr ran out of 4 to 5 minutes. The 16-to-8 sorter
did not finish with smtbmc yices in 5 minutes, nor with abc bmc3 in 10 minutes
with metrics limited to 0, 1 and 4095. It is covered by the random test
`formal_path_sort_random`, which runs the harness and its concurrent
assertions at LMAX 8, 4 and 2 against an independent selection reference.
For the same reason the unbounded `gw_path` proof is limited to list sizes up
to 2. abc pdr with list sizes up to 4 did not finish in 8 minutes.

## 4. Running

The script `formal/run_formal.py` runs every task of every `.sby` file in
`formal/<unit>` and fails on any result other than PASS, including a time-out
(300 s per proof by default) or a crashed tool. Logs and work folders are
placed under `$GW_BUILD_DIR/formal/<unit>`.

```
python3 formal/run_formal.py path
python3 formal/run_formal.py path --only gw_path_sort:bmc4
```

The suite entries in `dv/formal/tests.toml` are shown below.

| Test                      | Kind                                                                |
|---------------------------|---------------------------------------------------------------------|
| `formal_path`             | Script, every proof of this folder                                  |
| `formal_path_sort_random` | Verilator, 20,000 random sorts per lane at LMAX 8, 4 and 2          |
| `formal_path_check_list`  | Verilator, the `gw_path` unit testbench with `gw_path_check` bound  |
