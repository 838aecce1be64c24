# Scheduler Proofs

## 1. Design

The proofs cover the pending pool (`gw_sched_pool`) and one core start queue
(`gw_sched_core_queue`). Each harness drives the module from free inputs
under the rules that the scheduler keeps, and follows one freely chosen
descriptor or job through it.

The following files are placed in this folder.

| File                       | Contents                                       |
|----------------------------|------------------------------------------------|
| `gw_sched_pool_formal.sv`  | Pool harness with the watched descriptor       |
| `gw_sched_queue_formal.sv` | Queue harness with its reference order         |
| `gw_sched_pool_check.sv`   | Pool checker with concurrent assertions        |
| `gw_sched_queue_check.sv`  | Start queue checker with concurrent assertions |
| `gw_sched_pool.sby`        | Pool proofs at 4, 8 and 16 entries             |
| `gw_sched_queue.sby`       | Queue proofs                                   |

Both checkers are bound into every `gw_sched_pool` and
`gw_sched_core_queue` instance by `dv/unit/sched/tb_sched_bind.sv`, which is
part of the scheduler unit testbench file list. They run in
`sched_unit_handset`, `sched_unit_smallcell` and `formal_sched_pool_check`
(the handset unit testbench with another seed).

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
them as `prove4` does, also closes (smtbmc bitwuzla, k-induction at depth 3).
It took 225 s on the shared machine against the 420 s limit of `make formal`,
so it is not part of the target.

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

## 5. Proofs

The proofs are listed below, with the time of one run under `make formal`
on a shared machine (two solver processes).

| Proof                          | Size                                  | Engine           | Kind                  | Time |
|--------------------------------|---------------------------------------|------------------|-----------------------|------|
| `gw_sched_pool prove4`         | 4 entries, 2 rings, counts proven     | smtbmc boolector | k-induction, depth 8  | 2 s  |
| `gw_sched_pool prove8`         | 8 entries, 4 rings                    | smtbmc boolector | k-induction, depth 8  | 17 s |
| `gw_sched_pool groups16`       | 16 entries, 4 rings, group counts     | smtbmc yices     | k-induction, depth 2  | 2 s  |
| `gw_sched_pool counts16`       | 16 entries, 4 rings, counts by groups | smtbmc bitwuzla  | k-induction, depth 2  | 42 s |
| `gw_sched_pool prove16`        | 16 entries, 4 rings, counts assumed   | smtbmc yices     | k-induction, depth 3  | 6 s  |
| `gw_sched_pool cover16`        | 16 entries, 4 rings, counts assumed   | smtbmc yices     | cover, depth 20       | 3 s  |
| `gw_sched_queue prove`         | depth 2, 6-bit cycle count, lead 1    | smtbmc boolector | k-induction, depth 12 | 5 s  |
| `gw_sched_queue prove_encoder` | depth 2, 6-bit cycle count, lead 0    | smtbmc boolector | k-induction, depth 12 | 5 s  |
| `gw_sched_queue cover`         | depth 2, 6-bit cycle count            | smtbmc boolector | cover, depth 24       | 1 s  |

Earlier attempts to close 16 entries in one step did not finish. The harness
with a lemma that ties `active_q` to the reset ran out of 5 minutes by
k-induction at depth 3 (smtbmc yices) and of 4 minutes by abc pdr, and the
shared bound alone ran out of 8 minutes. The whole-pool count facts without
the group step ran out of 10 minutes by k-induction with smtbmc yices and by
abc pdr. `counts16` ran out of 4 minutes with smtbmc yices and of 2 minutes
with boolector, which is why it uses bitwuzla.
