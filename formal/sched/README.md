# Scheduler Proofs

## 1. Design

The proofs cover the pending pool (`gw_sched_pool`), one core start queue
(`gw_sched_core_queue`), and the allocation of job slots, buffer halves and
result records at three cores. Each harness drives its module from free
inputs under the rules that the rest of the scheduler keeps, and checks it
against a reference of its own (a watched descriptor, job or record, or a
count per slot or half).

The pool size, ring count and start queue depth do not depend on
NUM_CORES, so the pool and queue tasks hold for both builds unchanged. The
allocation harnesses take NUM_CORES as a parameter. Their `prove3` tasks
read the small-cell package (NUM_CORES = 3, RES_DEPTH = 8) and their
`prove2` tasks the handset package (NUM_CORES = 2, RES_DEPTH = 4).

The following files are placed in this folder.

| File                          | Contents                                          |
|-------------------------------|---------------------------------------------------|
| `gw_sched_pool_formal.sv`     | Pool harness with the watched descriptor          |
| `gw_sched_queue_formal.sv`    | Queue harness with its reference order            |
| `gw_sched_slots_formal.sv`    | Job slot harness with a construction unit model   |
| `gw_sched_halves_formal.sv`   | Half harness with a rate recovery model           |
| `gw_sched_dispatch_formal.sv` | Binding harness over free pool and resource state |
| `gw_sched_records_formal.sv`  | Record queue harness with the admission pick      |
| `gw_sched_cores_formal.sv`    | Whole scheduler, per-core queue pushes            |
| `gw_sched_pool_check.sv`      | Pool checker with concurrent assertions           |
| `gw_sched_queue_check.sv`     | Start queue checker with concurrent assertions    |
| `gw_sched_slots_check.sv`     | Job slot checker                                  |
| `gw_sched_halves_check.sv`    | Half checker                                      |
| `gw_sched_dispatch_check.sv`  | Binding checker                                   |
| `gw_sched_records_check.sv`   | Record queue and reject credit checker            |
| `gw_sched_cores_check.sv`     | Per-core queue push checker                       |
| `gw_sched_alloc_bind.sv`      | Bind statements of the five allocation checkers   |
| `*.sby`                       | One SymbiYosys file per harness                   |

The pool and start queue checkers are bound into every `gw_sched_pool` and
`gw_sched_core_queue` instance by `dv/unit/sched/tb_sched_bind.sv`, which is
part of the scheduler unit testbench file list. They run in
`sched_unit_handset`, `sched_unit_smallcell` and `formal_sched_pool_check`
(the handset unit testbench with another seed). The allocation checkers are
bound by `gw_sched_alloc_bind.sv`, which the scheduler unit testbench file
list also names, so they run in every scheduler unit test.

## 2. Pool properties

A descriptor is only handed over with credit for its ring, and only live
entries are released. The properties below are checked in every cycle after
reset.

| Property        | Statement                                                                            |
|-----------------|--------------------------------------------------------------------------------------|
| Nothing lost    | An accepted descriptor never lands on a live entry                                   |
| Nothing doubled | The watched descriptor is held by exactly one entry until it leaves, and leaves once |
| Occupancy       | The count equals the live entries, and the ring counts add up to it                  |
| Room            | A ring with credit implies a free entry                                              |
| Shared bound    | The entries above the ring reservations never exceed the shared part                 |
| Reservation     | A ring below its reservation always has credit                                       |

## 3. Pool at 16 entries

The 16-entry pool (4 rings, 2 reserved entries each) does not close by
k-induction while the solver has to derive the ring counts of the next
state from those of the current one. Every step of that argument is a
population count over 16 entries, and SAT solvers scale badly on it.

The 16-entry proof is therefore split into three tasks that share one
harness. `prove16` assumes two counting facts and proves the properties of
section 2. A ring count moves by its allocation less the releases of that
ring, and the ring counts add up to the occupancy. `counts16` proves both
facts for the whole pool from the same facts for each group of four entries,
which `groups16` proves. The group counts are added in the order of the
pool's own adder tree, so that the group sums are nodes of the pool's count.
`groups16` assumes no fact, `counts16` only the group facts and `prove16`
only the whole-pool facts, so the assumptions form no cycle.

A step of the counts is only stated for an allocation onto a free entry. The
facts of one cycle do not depend on the allocation in that cycle, and
"nothing lost" in every earlier cycle is proven by `prove16` from the facts
of the cycles up to then, so the chain holds in every cycle. `cover16` shows
that the assumptions of `prove16` still allow a full pool and a watched
descriptor that leaves, and `prove4` proves the facts directly at 4 entries.

A direct proof at 16 entries, which asserts the facts instead of assuming
them as `prove4` does, also closes (smtbmc bitwuzla, k-induction at depth 3),
but it takes about 225 s against about 60 s for the split tasks together, so
it has no task here.

In simulation `gw_sched_pool_check` states the facts, the occupancy, room,
shared bound and reservation properties and the watched descriptor as
concurrent assertions. The checker follows one accepted descriptor at a time
and picks the next one with a free-running LFSR once the last one has left.
It also checks that the live entries change only by allocation and release.

## 4. Core start queue in simulation

`gw_sched_queue_check` keeps the admitted jobs in a reference list with four
times the queue depth, so that an overfilled queue shows as a count mismatch.
It states the queue properties of `gw_sched_queue_formal` as concurrent
assertions. A start is the oldest waiting job and leaves the queue exactly
`START_LEAD` cycles before its start cycle, a waiting job never falls behind
that cycle, jobs finish in order, and the count and running flag follow the
reference. The core queues use a lead of 1, because gw_core registers its
start, and the encoder queue uses 0. A planted fault that
takes the start data from the wrong slot, applied to a copy of the tree, fails
`sched_unit_handset` on `queue_start_oldest_a`.

## 5. Allocation properties

The small-cell scheduler places jobs over six job slots and six buffer
halves, two of each per core, and holds eight result records. Slot s and
half h belong to core s / 2 and h / 2, and the encoder slot is the seventh
slot. The properties below are proven at NUM_CORES = 3 and again at 2.

| Harness  | Property       | Statement                                                                                                                         |
|----------|----------------|-----------------------------------------------------------------------------------------------------------------------------------|
| slots    | Core range     | A construction request names a core below NUM_CORES or the encoder                                                                |
| slots    | Own slot       | A construction request carries the target and slot bit of the slot that raised it                                                 |
| slots    | Never twice    | A slot that is held or whose construction is in flight is never free, so never bound again                                        |
| slots    | Done once      | Every construction done lands on exactly one slot, the one that asked for it                                                      |
| halves   | Core range     | A recovery request names a core below NUM_CORES                                                                                   |
| halves   | Own half       | A recovery request carries the core and half of the half that raised it                                                           |
| halves   | Never twice    | A half with sharers or with a load in flight is never free                                                                        |
| halves   | Done once      | Every recovery done lands on exactly one half, which is loading                                                                   |
| halves   | Sharers        | The sharer count of every half equals the joins less the leaves since it was taken                                                |
| dispatch | Core range     | A decode grant binds a core below NUM_CORES                                                                                       |
| dispatch | One half       | A decode grant takes exactly one half, a free one or a live shared one, and the binding names it                                  |
| dispatch | One slot       | A decode grant takes exactly one free job slot, on the core of its half, owned by the grant                                       |
| dispatch | Encoder slot   | The encoder slot is taken only with an encoder grant and only when free                                                           |
| records  | Count          | The records held never exceed RES_DEPTH and the room is RES_DEPTH less the count                                                  |
| records  | Reservation    | An admission keeps its two records from pick to commit, and a rejection needs three free                                          |
| records  | Once, in order | A watched record leaves exactly once, at its turn and unchanged                                                                   |
| records  | Credits        | Reject credits never exceed their number and are never taken at zero                                                              |
| records  | Give-back      | A rejected or late decode job gives back the slot and half of every bound segment                                                 |
| cores    | Queue push     | An admission pushes each segment once, into the start queue of its own core                                                       |
| cores    | Queue entry    | The pushed entry carries its segment start, half and slot, lane 1 only behind lane 0                                              |
| cores    | Pick           | An admission pick holds two free records and the free result context of every segment (index below 2 NUM_CORES), or the encoder's |
| cores    | Half return    | A finished job gives back exactly one half of its own core                                                                        |

The start queue of each core is the module of section 4 with DEPTH =
JOB_SLOTS. Together with the queue push property this shows that every
admitted segment starts once, on its bound core, in admission order.

## 6. Harness rules

Each allocation harness assumes only what its neighbours guarantee. The
slot and half harnesses bind a slot or half only when it is free, give back
only held resources and never more sharers than a half holds. Their
construction and recovery models accept any request and return dones in
any order, each once. The binding harness assumes a strict order between
any two pool entries and no sharers on a free half, as the order module and
the half proof keep them. The record harness picks an admission only with
two free records, no pick in flight and a reject credit, and commits it two
cycles later, as `gw_sched_admit` and `gw_sched_predict` do. It assumes
that every binding names a core below NUM_CORES, which the binding proof
shows.

The cores harness instantiates the whole scheduler with free inputs and
proves its properties from an arbitrary state in one step. Bindings are
written only from the dispatch binding of a grant, so the harness assumes
that every held binding names a core below NUM_CORES. The binding proof
discharges that assumption, in the same way as the pool counts of section 3.

## 7. Proofs

The proofs are listed below, with the time of one run under `make formal`
on a shared machine (one proof at a time). Every `prove` task closes by
k-induction at the depth given. The dispatch and cores tasks have
properties of one cycle over a free state, so depth 1 is a full proof.

| Proof                          | Size                                  | Engine           | Kind                  | Time |
|--------------------------------|---------------------------------------|------------------|-----------------------|------|
| `gw_sched_pool prove4`         | 4 entries, 2 rings, counts proven     | smtbmc boolector | k-induction, depth 8  | 1 s  |
| `gw_sched_pool prove8`         | 8 entries, 4 rings                    | smtbmc boolector | k-induction, depth 8  | 24 s |
| `gw_sched_pool groups16`       | 16 entries, 4 rings, group counts     | smtbmc yices     | k-induction, depth 2  | 3 s  |
| `gw_sched_pool counts16`       | 16 entries, 4 rings, counts by groups | smtbmc bitwuzla  | k-induction, depth 2  | 47 s |
| `gw_sched_pool prove16`        | 16 entries, 4 rings, counts assumed   | smtbmc yices     | k-induction, depth 3  | 6 s  |
| `gw_sched_pool cover16`        | 16 entries, 4 rings, counts assumed   | smtbmc yices     | cover, depth 20       | 3 s  |
| `gw_sched_queue prove`         | depth 2, 6-bit cycle count, lead 1    | smtbmc boolector | k-induction, depth 12 | 15 s |
| `gw_sched_queue prove_encoder` | depth 2, 6-bit cycle count, lead 0    | smtbmc boolector | k-induction, depth 12 | 14 s |
| `gw_sched_queue cover`         | depth 2, 6-bit cycle count            | smtbmc boolector | cover, depth 24       | 1 s  |
| `gw_sched_slots prove3`        | 3 cores, 7 slots                      | smtbmc boolector | k-induction, depth 8  | 2 s  |
| `gw_sched_slots prove2`        | 2 cores, 5 slots                      | smtbmc boolector | k-induction, depth 8  | 2 s  |
| `gw_sched_slots cover3`        | 3 cores, 7 slots                      | smtbmc boolector | cover, depth 12       | 2 s  |
| `gw_sched_halves prove3`       | 3 cores, 6 halves                     | smtbmc boolector | k-induction, depth 8  | 2 s  |
| `gw_sched_halves prove2`       | 2 cores, 4 halves                     | smtbmc boolector | k-induction, depth 8  | 3 s  |
| `gw_sched_halves cover3`       | 3 cores, 6 halves                     | smtbmc boolector | cover, depth 12       | 2 s  |
| `gw_sched_dispatch prove3`     | 3 cores, 16 entries                   | smtbmc boolector | k-induction, depth 1  | 5 s  |
| `gw_sched_dispatch prove2`     | 2 cores, 16 entries                   | smtbmc boolector | k-induction, depth 1  | 4 s  |
| `gw_sched_dispatch cover3`     | 3 cores, 16 entries                   | smtbmc boolector | cover, depth 1        | 4 s  |
| `gw_sched_records prove3`      | 3 cores, RES_DEPTH 8, 4 credits       | smtbmc boolector | k-induction, depth 4  | 5 s  |
| `gw_sched_records prove2`      | 2 cores, RES_DEPTH 4, 4 credits       | smtbmc boolector | k-induction, depth 4  | 4 s  |
| `gw_sched_records cover3`      | 3 cores, RES_DEPTH 8                  | smtbmc boolector | cover, depth 16       | 3 s  |
| `gw_sched_cores prove3`        | whole scheduler, 3 cores              | smtbmc boolector | k-induction, depth 1  | 20 s |
| `gw_sched_cores prove2`        | whole scheduler, 2 cores              | smtbmc boolector | k-induction, depth 1  | 18 s |

The cover tasks show that the properties are not vacuous. `gw_sched_slots
cover3` admits a job on the last slot of core 2 and orphans a slot,
`gw_sched_halves cover3` fills a half of core 2 with two sharers and ends
the load of a half whose sharers have all left, `gw_sched_dispatch cover3`
places a new half on each core, and `gw_sched_records cover3` fills all
eight records and passes a core 2 admission record through the queue.

`counts16` uses bitwuzla, because smtbmc yices and boolector did not close
it in 4 and 2 minutes.
