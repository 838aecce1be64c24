# Scheduler Proofs

## 1. Design

The proofs cover the pending pool (`gw_sched_pool`) and one core start queue
(`gw_sched_core_queue`). Each harness drives the module from free inputs
under the rules that the scheduler keeps, and follows one freely chosen
descriptor or job through it.

The following files are placed in this folder.

| File                       | Contents                                         |
|----------------------------|--------------------------------------------------|
| `gw_sched_pool_formal.sv`  | Pool harness with the watched descriptor         |
| `gw_sched_queue_formal.sv` | Queue harness with its reference order           |
| `gw_sched_pool_check.sv`   | Pool checker with concurrent assertions          |
| `gw_sched_pool_bind.sv`    | Binds `gw_sched_pool_check` into `gw_sched_pool` |
| `gw_sched_pool.sby`        | Pool proofs at 4, 8 and 16 entries               |
| `gw_sched_queue.sby`       | Queue proofs                                     |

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

The 16-entry proof therefore assumes two counting facts and proves the rest.
A ring count moves by its allocation less the releases of that ring, and the
ring counts add up to the occupancy. Both follow from `ring_count` being a
population count over the valid entries, each entry carrying exactly one
ring, so the assumptions admit every state sequence of the real pool. The
4-entry proof (`prove4`) proves the two facts instead of assuming them, and
`cover16` shows that the 16-entry assumptions still allow a full pool and a
watched descriptor that leaves. At the real size the facts are checked in
simulation. `gw_sched_pool_check` states them, with the occupancy, room,
shared bound and reservation properties, as concurrent assertions, and the
test `formal_sched_pool_check` runs it bound into the scheduler unit
testbench. The watched descriptor has no simulation form.

## 4. Proofs

The proofs are listed below, with the time of one run under `make formal`
on a shared machine. The whole target (24 proofs in three folders) took
328 s with three solver processes.

| Proof                   | Size                                | Engine           | Kind                  | Time |
|-------------------------|-------------------------------------|------------------|-----------------------|------|
| `gw_sched_pool prove4`  | 4 entries, 2 rings, counts proven   | smtbmc boolector | k-induction, depth 8  | 1 s  |
| `gw_sched_pool prove8`  | 8 entries, 4 rings                  | smtbmc boolector | k-induction, depth 8  | 43 s |
| `gw_sched_pool prove16` | 16 entries, 4 rings, counts assumed | smtbmc yices     | k-induction, depth 3  | 13 s |
| `gw_sched_pool cover16` | 16 entries, 4 rings, counts assumed | smtbmc yices     | cover, depth 20       | 3 s  |
| `gw_sched_queue prove`  | depth 2, 6-bit cycle count          | smtbmc boolector | k-induction, depth 12 | 11 s |
| `gw_sched_queue cover`  | depth 2, 6-bit cycle count          | smtbmc boolector | cover, depth 24       | 1 s  |

Two attempts to close 16 entries without the counting facts did not finish.
The harness with a lemma that ties `active_q` to the reset ran out of
5 minutes by k-induction at depth 3 (smtbmc yices) and of 4 minutes by abc
pdr, and the shared bound alone ran out of 8 minutes. The count step alone (the ring
counts of the next state against those of the current one) ran out of
2 minutes by k-induction.
