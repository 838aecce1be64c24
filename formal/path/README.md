# Path Manager Proofs

## 1. Design

The proofs cover the slot bookkeeping of the path manager: the rank select of
the candidate sorter (`gw_path_sort`) and the survivor map, slot flags and
normalization of `gw_path`. They also cover the clock gate enables of the
per-slot banks of `gw_path` and `gw_select` (section 6). Each property is
written twice. The harness holds
an immediate assertion for Yosys, and the same check is written as a
concurrent SVA for Verilator in the branch compiled without `FORMAL`. Both
forms read the same check signals computed in the harness.

The following files are placed in this folder.

| File                       | Contents                                                   |
|----------------------------|------------------------------------------------------------|
| `gw_path_sort_spec.sv`     | Sorter contract against a delayed copy of the sorter input |
| `gw_path_sort_formal.sv`   | Sorter harness with the rank lemmas of the full-size proof |
| `gw_path_check.sv`         | Survivor map and slot checker, bindable into `gw_path`     |
| `gw_path_formal.sv`        | `gw_path` harness with the walker rules and lemmas         |
| `gw_path_bind.sv`          | Binds `gw_path_check` into every `gw_path` instance        |
| `gw_path_sort.sby`         | Sorter proofs                                              |
| `gw_path.sby`              | `gw_path` proofs                                           |
| `gw_path_gate_formal.sv`   | `gw_path` harness with free inputs for the gate proofs     |
| `gw_select_gate_formal.sv` | `gw_select` harness with free inputs for the gate proofs   |
| `gw_select.sby`            | `gw_select` gate proofs                                    |

Every harness reads the RTL with `SYNTHESIS` and `FORMAL` defined, so the
concurrent assertions inside the RTL itself are not part of the proofs. They
still run in every simulation. The L = 8 proofs read the handset
configuration package (fork cost 3), and the L = 16 proofs, whose task names
contain 16, read the L = 16 package (fork cost 4). The fork cost
sets the sorter pipeline, two register stages at 3 and three at 4, and the
harnesses follow it. The gate proofs whose task names end in 2 read the
layout package.

## 2. Properties

The sorter key is the tuple (infinite flag, metric, candidate index), compared
in that order, and L is the list size of the sort. The sorter properties below
are checked on every sorter output.

| Property        | Statement                                                                                   |
|-----------------|---------------------------------------------------------------------------------------------|
| `sort_latency`  | A result appears exactly COST_FORK - 1 cycles after its input and never otherwise           |
| `sort_distinct` | Slots 0 to L - 1 hold distinct candidates                                                   |
| `sort_order`    | Slot r sorts strictly before slot s for r < s < L                                           |
| `sort_best`     | Every candidate not selected sorts after slot L - 1                                         |
| `sort_fields`   | The flag and metric of slot r are those of its candidate                                    |
| `sort_idle`     | Slot r at or above L takes candidate 2r, infinite, with its own metric                      |
| `sort_finite`   | Slot r below L is infinite exactly when r is at least the number of finite candidates       |
| `sort_tail`     | If every candidate from 2L up is infinite with the largest metric, none of them is selected |

Order and best together mean that slot r holds the candidate of rank r, so
each slot below L receives exactly one candidate and the set is the L best.

The `gw_path` properties are listed in the next table. A fork is an event of
kind `DEC_FORK`, and the slot state after a fork is read one cycle after the
survivor map.

| Property            | Statement                                                                                                                             |
|---------------------|---------------------------------------------------------------------------------------------------------------------------------------|
| `path_fork_latency` | The survivor map appears exactly COST_FORK - 1 cycles after its fork, never otherwise                                                 |
| `path_map_once`     | The (parent, bit) pairs of all LMAX slots are distinct, slots below L take parents below L and slots at or above L keep (own slot, 0) |
| `path_parent_live`  | After a fork every finite slot has a parent that was finite at the fork                                                               |
| `path_finite_count` | After a fork exactly min(L, 2F) slots are finite, F being the finite slots at the fork                                                |
| `path_norm_zero`    | After a fork slot 0 is finite with metric 0                                                                                           |
| `path_metric`       | After a fork every finite metric is its candidate metric less the best one                                                            |
| `path_sorted`       | After a fork the finite metrics do not decrease with slot number                                                                      |
| `path_inf_order`    | Slot 0 is always finite and no finite slot sits above an infinite one                                                                 |
| `path_inf_list`     | Slots at or above the list size are always infinite                                                                                   |

The event and the SPC code words are free inputs, so the forks include SPC
forks and the charge at SPC entry. The `gw_path` harness assumes the walker
rules that `gw_path` asserts on its own inputs. No event or job start
arrives in the COST_FORK - 1 cycles after a fork, a start never coincides
with an event, and the list size of a job is 1 to LMAX.
The traceback port is held idle because the path memory is outside these
proofs.

## 3. Sorter at full size

The 16-to-8 sorter is proven in three parts that meet at the comparison
matrix `ahead` and the rank vector `rank` of `gw_path_sort`. A direct
k-induction of the whole sorter at this size (depth 2, smtbmc bitwuzla) did
not finish in 7 minutes, while the 8-to-4 sorter closes that way (`prove4`). The sby script
cuts the signal between two parts with `cutpoint`, so that the later part
sees it as a free input.

| Part       | Cut     | Statement                                                        |
|------------|---------|------------------------------------------------------------------|
| `compare8` | none    | `ahead[i][j]` is the key order for every pair, full metric width |
| `count8`   | `ahead` | `rank[i]` is the number of candidates j with `ahead[j][i]`       |
| select     | `rank`  | With the rank facts below assumed, every sorter property holds   |

The rank facts assumed by the select part are that every value 0 to 15 is
the rank of exactly one candidate, that for i below j candidate i sorts
before candidate j exactly when `rank[i]` is below `rank[j]`, that a
candidate is finite exactly when its rank is below the number of finite
candidates, and that a candidate from 2L up is ranked
at 2L or later when all those candidates are infinite with the largest
metric. By the first two parts `rank[i]` is the number of candidates ahead of
i in the key order, which is a strict total order, and each fact is an
elementary property of such ranks. The pairs with j below i follow from the
others, because the key order is strict and total and the ranks are
distinct, and the induction step takes about half as long without them. The comparison matrix is the only place
where metric values meet the rank select, so the select part narrows the
metric to the values 0 to 30 and the largest one (`PM_MAX`). The 16 metrics of one
sort take at most 16 values, and an order-preserving map onto those 32 values
that keeps `PM_MAX` keeps every comparison, equality and `PM_MAX` test that
the properties make.

The select part closes by k-induction at depth 1 (smtbmc bitwuzla), with the
lemmas that tie both pipeline stages to the input copy. Its checks are
combinational assertions, which read the cycle they are checked in, so the
induction step unrolls the rank select once less than with clocked checks.
It is split into three tasks over the same harness, `select8` (latency,
distinct, fields, idle, finite and tail), `order8` and `best8`, because the
induction step of all properties together took about 3.5 minutes on the
shared machine. smtbmc yices and boolector did not finish the whole step in
6 minutes.

The 32-to-16 sorter of the L = 16 build is proven by the same three parts.
Its rank count reads the registered comparison matrix, and the harness
states the rank lemmas and the pipeline lemmas on the register stage that
feeds the rank count (`rank_ahead`, `rank_inf`, `rank_pm`, `rank_list` of
`gw_path_sort`). The 32 metrics of one sort take at most 32 values, so the
select part narrows the metric to the values 0 to 62 and `PM_MAX`.

At this size the select part is split by the harness parameters `FIRST` and
`LAST` into tasks that each check a range of slots, or of candidates for
best. Every check is computed per slot or per candidate, and each output of
`gw_path_sort_spec` is the AND of its vector. Order is checked between
neighbouring slots. A task of 8 neighbouring pairs took about 10 minutes
with three proofs at once on the loaded machine, and a single pair still
took one to two minutes, so the ranges are sized to keep every task near
3 minutes there. The tasks are listed below.

| Tasks                        | Check of slot r or candidate c                                 | Ranges                                     |
|------------------------------|----------------------------------------------------------------|--------------------------------------------|
| `select16_1` to `select16_4` | Latency, and distinct, fields, idle, finite and tail of slot r | r in 0-1, 2-4, 5-9, 10-15                  |
| `order16_1` to `order16_7`   | Slot r sorts strictly before slot r + 1, if r + 1 < L          | r in 0-1, 2-3, 4-5, 6-7, 8-9, 10-11, 12-15 |
| `best16_1` to `best16_3`     | Candidate c is selected or sorts after slot L - 1              | c in 0-10, 11-21, 22-31                    |

The ranges of each row cover every slot or candidate, and the key order is
strict and total, so the tasks of a row together prove its properties
(neighbour order gives `sort_order`) exactly as one task over every lane.
The whole three-stage pipeline is also proven directly at LMAX 4
(`prove4_l16`).

The sorter properties are also checked in simulation by
`formal_path_sort_random` and `formal_path_sort_random_l16`, together with
the rank lemmas and the neighbour order check as concurrent assertions.

## 4. Path manager at L = 8

The `gw_path` proofs at L = 8 cut the sorter outputs and assume the contract
of `gw_path_sort_spec` in their place, which is exactly what the sorter
proofs establish for any input. The slot properties (`path_map_once`,
`path_parent_live`, `path_finite_count`, `path_inf_order`, `path_inf_list`)
then close by k-induction at depth 6 (`slots8`). The lemmas tie the copies
kept by the checker to those of the contract, and the harness keeps the
walker rules of section 2.

The metric properties (`path_norm_zero`, `path_metric`, `path_sorted`) close
at L = 8 and the full metric width by k-induction at depth 3 (`metric8`, smtbmc
bitwuzla). The induction needs three lemmas on the slots that the checker
copies at a fork, which hold because the slot flags obey `path_inf_order` and
`path_inf_list` at the fork. Slot 0 is finite, the finite slots form a prefix,
and no finite slot lies at or above the list size. Without these lemmas the
induction fails at depth 3 on `path_norm_zero` and `path_inf_order`, and at
depth 6 it ran out of 10 minutes (smtbmc yices). With the lemmas, smtbmc
yices did not finish depth 3 in the 90 s it was given. The metric properties
were earlier checked by bounded model checking only, to depth 12 with
penalties below 2. With the sorter itself in place of its contract, and
further lemmas that tie the sorter's stage metrics to the checker's copies,
k-induction at depth 3 (smtbmc bitwuzla) did not finish in 10 minutes, so
`bmc4` and `bmc8` stay bounded.

## 5. Path manager at L = 16

At L = 16 the slot properties close by k-induction at depth 7 (`slots16`)
and the metric properties at depth 4 (`metric16`, smtbmc bitwuzla), both with
the sorter contract in place of the sorter and the full metric width. The
fork history of the checker is one entry longer than at L = 8, because the
survivor map comes one cycle later, and the lemmas of section 4 hold for
every entry. The contract parts that `slots16` assumes (latency, distinct,
fields, idle, finite and tail) are those of `select16_1` to `select16_4`, and
`metric16` adds order and best.

A bounded run of `gw_path` with the whole 32-to-16 sorter (abc bmc3, penalty
bound 1) did not get past step 5 in 7 minutes, which is short of the first
survivor map after a job start. No such run is kept, so the slot and metric
properties at L = 16 rest on the sorter contract and on the sorter proofs of
section 3.

## 6. Clock gates

The per-slot banks of `gw_path` and `gw_select` are clocked through
`gw_clk_gate`, which is transparent when `FORMAL` is defined. Each bank keeps
its data enable in its own `always_ff`, so the proofs of sections 4 and 5
hold for the gated banks as they behave with the clock forced on. They do
not see a gate enable that misses a data enable, because such a write would
be lost only on a real gate. That rule (design review row SR-GATE-2) is
written in the RTL under `FORMAL` as one immediate assertion per bank, and
the `gate` tasks prove it by k-induction at depth 1. Their harnesses leave
every input of the unit free and assume no walker rule, so the rule holds
for any input sequence. The assertions are also part of every other proof
that reads `gw_path`.

The banks and their data enables are listed below. Slot p is live when p is
below the list size registered at the last start.

| Unit        | Bank                       | Data enable of slot p                                            | Gate            |
|-------------|----------------------------|------------------------------------------------------------------|-----------------|
| `gw_path`   | `pm_q`, `inf_q`, `pc_q`    | `metric_we`: start, or p live with a survivor map or a step      | `u_slot_gate`   |
| `gw_path`   | `count_q`                  | `count_we`: start, or p live with a survivor map or a known leaf | `u_slot_gate`   |
| `gw_path`   | `u_q`, `entry_q`, `ubit_q` | `node_we`: p live with a survivor map                            | `u_slot_gate`   |
| `gw_path`   | `ustage_q`                 | `ustage_we`: p live with the last survivor map of a node         | `u_ustage_gate` |
| `gw_select` | `syn_q`                    | `syn_we`: start, or p live with a survivor map or a known leaf   | `u_syn_gate`    |
| `gw_select` | `col_p_q`                  | `col_p_we`: p live with a survivor map of an SPC node            | `u_syn_gate`    |

Each gate enable is the OR of the data enables of its banks.

## 7. Proofs

`PM_W` is a package constant, so the metric width is reduced by an assumption
instead. With a penalty bound of w, every penalty of `gw_path` is below 2^w.
`gw_path` builds only with the LMAX of its configuration package, so the
L = 8 proofs bound the list size of a job instead. The proofs are listed
below, with the time of each in one run of `make formal` (three proofs at
once) while three synthesis runs loaded the shared machine.

| Proof                     | Size                                                                 | Engine          | Kind                 | Time  |
|---------------------------|----------------------------------------------------------------------|-----------------|----------------------|-------|
| `gw_path_sort prove2`     | LMAX 2, full metric                                                  | smtbmc yices    | k-induction, depth 5 | 4 s   |
| `gw_path_sort prove4`     | LMAX 4, full metric                                                  | smtbmc bitwuzla | k-induction, depth 2 | 15 s  |
| `gw_path_sort cover4`     | LMAX 4, full metric                                                  | smtbmc yices    | cover, depth 6       | 3 s   |
| `gw_path_sort compare8`   | LMAX 8, full metric                                                  | smtbmc yices    | k-induction, depth 2 | 12 s  |
| `gw_path_sort count8`     | LMAX 8, `ahead` cut                                                  | smtbmc yices    | k-induction, depth 2 | 7 s   |
| `gw_path_sort select8`    | LMAX 8, `rank` cut, 32 metric values, no order or best               | smtbmc bitwuzla | k-induction, depth 1 | 18 s  |
| `gw_path_sort order8`     | LMAX 8, `rank` cut, 32 metric values, order                          | smtbmc bitwuzla | k-induction, depth 1 | 52 s  |
| `gw_path_sort best8`      | LMAX 8, `rank` cut, 32 metric values, best                           | smtbmc bitwuzla | k-induction, depth 1 | 21 s  |
| `gw_path bmc2`            | L up to 2, full metric                                               | smtbmc yices    | bounded, depth 12    | 15 s  |
| `gw_path prove2`          | L up to 2, full metric                                               | smtbmc yices    | k-induction, depth 6 | 9 s   |
| `gw_path bmc4`            | L up to 4, penalty bound 2                                           | abc bmc3        | bounded, depth 9     | 27 s  |
| `gw_path bmc8`            | L up to 8, penalty bound 1                                           | abc bmc3        | bounded, depth 8     | 84 s  |
| `gw_path cover2`          | L up to 2, full metric                                               | smtbmc yices    | cover, depth 12      | 10 s  |
| `gw_path slots8`          | L up to 8, sorter contract, slot properties                          | smtbmc yices    | k-induction, depth 6 | 9 s   |
| `gw_path metric8`         | L up to 8, sorter contract, full metric                              | smtbmc bitwuzla | k-induction, depth 3 | 26 s  |
| `gw_path cover8`          | L up to 8, sorter contract                                           | smtbmc yices    | cover, depth 12      | 11 s  |
| `gw_path_sort prove4_l16` | LMAX 4, fork cost 4, full metric                                     | smtbmc bitwuzla | k-induction, depth 3 | 20 s  |
| `gw_path_sort compare16`  | LMAX 16, full metric                                                 | smtbmc bitwuzla | k-induction, depth 2 | 48 s  |
| `gw_path_sort count16`    | LMAX 16, `ahead` cut                                                 | smtbmc bitwuzla | k-induction, depth 1 | 194 s |
| `gw_path_sort select16_1` | LMAX 16, `rank` cut, 64 metric values, no order or best, slots 0-1   | smtbmc bitwuzla | k-induction, depth 1 | 205 s |
| `gw_path_sort select16_2` | LMAX 16, `rank` cut, 64 metric values, no order or best, slots 2-4   | smtbmc bitwuzla | k-induction, depth 1 | 103 s |
| `gw_path_sort select16_3` | LMAX 16, `rank` cut, 64 metric values, no order or best, slots 5-9   | smtbmc bitwuzla | k-induction, depth 1 | 152 s |
| `gw_path_sort select16_4` | LMAX 16, `rank` cut, 64 metric values, no order or best, slots 10-15 | smtbmc bitwuzla | k-induction, depth 1 | 96 s  |
| `gw_path_sort order16_1`  | LMAX 16, `rank` cut, 64 metric values, neighbour order, slots 0-1    | smtbmc bitwuzla | k-induction, depth 1 | 131 s |
| `gw_path_sort order16_2`  | LMAX 16, `rank` cut, 64 metric values, neighbour order, slots 2-3    | smtbmc bitwuzla | k-induction, depth 1 | 184 s |
| `gw_path_sort order16_3`  | LMAX 16, `rank` cut, 64 metric values, neighbour order, slots 4-5    | smtbmc bitwuzla | k-induction, depth 1 | 178 s |
| `gw_path_sort order16_4`  | LMAX 16, `rank` cut, 64 metric values, neighbour order, slots 6-7    | smtbmc bitwuzla | k-induction, depth 1 | 143 s |
| `gw_path_sort order16_5`  | LMAX 16, `rank` cut, 64 metric values, neighbour order, slots 8-9    | smtbmc bitwuzla | k-induction, depth 1 | 135 s |
| `gw_path_sort order16_6`  | LMAX 16, `rank` cut, 64 metric values, neighbour order, slots 10-11  | smtbmc bitwuzla | k-induction, depth 1 | 194 s |
| `gw_path_sort order16_7`  | LMAX 16, `rank` cut, 64 metric values, neighbour order, slots 12-15  | smtbmc bitwuzla | k-induction, depth 1 | 183 s |
| `gw_path_sort best16_1`   | LMAX 16, `rank` cut, 64 metric values, best, candidates 0-10         | smtbmc bitwuzla | k-induction, depth 1 | 79 s  |
| `gw_path_sort best16_2`   | LMAX 16, `rank` cut, 64 metric values, best, candidates 11-21        | smtbmc bitwuzla | k-induction, depth 1 | 184 s |
| `gw_path_sort best16_3`   | LMAX 16, `rank` cut, 64 metric values, best, candidates 22-31        | smtbmc bitwuzla | k-induction, depth 1 | 190 s |
| `gw_path slots16`         | L up to 16, sorter contract, slot properties                         | smtbmc bitwuzla | k-induction, depth 7 | 43 s  |
| `gw_path metric16`        | L up to 16, sorter contract, full metric                             | smtbmc bitwuzla | k-induction, depth 4 | 162 s |
| `gw_path cover16`         | L up to 16, sorter contract                                          | smtbmc yices    | cover, depth 14      | 38 s  |
| `gw_path gate2`           | LMAX 2 (layout), free inputs                                         | smtbmc yices    | k-induction, depth 1 | 1 s   |
| `gw_path gate8`           | LMAX 8, free inputs                                                  | smtbmc yices    | k-induction, depth 1 | 2 s   |
| `gw_path gate16`          | LMAX 16, free inputs                                                 | smtbmc yices    | k-induction, depth 1 | 6 s   |
| `gw_select gate2`         | LMAX 2 (layout), free inputs                                         | smtbmc yices    | k-induction, depth 1 | 2 s   |
| `gw_select gate8`         | LMAX 8, free inputs                                                  | smtbmc yices    | k-induction, depth 1 | 2 s   |
| `gw_select gate16`        | LMAX 16, free inputs                                                 | smtbmc yices    | k-induction, depth 1 | 2 s   |

`compare16`, `count16` and `slots16` use bitwuzla because smtbmc yices
took about twice as long when both ran side by side (80 s against 35 s,
119 s against 60 s and 30 s against 13 s). abc pdr did not get past frame 3
of the whole select part or of `count16` in 7 minutes. On the select part
of the 32-to-16 sorter, smtbmc yices and boolector did not prove the order
of one neighbouring pair in 11 minutes, nor yices the best rule of one
candidate, while bitwuzla took 3.5 to 4.5 minutes for either, so every
select task uses bitwuzla. The smtbmc options `--nopresat`, `--nounroll`
and `--stbv` gave bitwuzla no gain.

In the bounded `gw_path` runs, depth 8 reaches the state after one fork that
follows a job start, depth 9 the survivor map of a second fork and depth 12
the state after three forks from reset. Each of these steps is one cycle
later per fork at a fork cost of 4. `gw_path_sort prove4` was a bounded
run of depth 5 (abc bmc3) before.

## 8. Running

`make formal` runs every task of every `.sby` file under `formal/` through
`formal/run_formal.py`, three proofs at once and the longest first. It prints one
line per proof (name, mode and depth, engine, result, seconds) and fails on
any result other than PASS, including a time-out (the per-proof limit
of `make formal`, `FORMAL_LIMIT`) or a crashed tool. Logs and work folders are placed under
`$GW_BUILD_DIR/formal/<unit>`.

```
make formal
python3 formal/run_formal.py path --only gw_path_sort:select8
```

The simulation entries in `dv/formal/tests.toml` are shown below.

| Test                          | Kind                                                                      |
|-------------------------------|---------------------------------------------------------------------------|
| `formal_path_sort_random`     | Verilator, 20,000 random sorts per lane at LMAX 8, 4 and 2                |
| `formal_path_sort_random_l16` | Verilator, L = 16 build, 20,000 random sorts per lane at LMAX 16, 4 and 2 |
| `formal_path_check_list`      | Verilator, the `gw_path` unit testbench with `gw_path_check` bound        |
| `formal_path_check_list_l16`  | Verilator, the same in the L = 16 build                                   |
| `formal_scl_page_list8`       | Verilator, the `gw_scl` unit testbench with `gw_scl_page_check` bound     |
