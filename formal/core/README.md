# Attempt Unit Proofs

## 1. Design

The proofs cover the attempt unit of the decoder core (`gw_core_attempt`)
alone. The harness plays the scheduler and selection. The scheduler starts a
job only while no job is open, with a list size L of 1 to LMAX and a first
list size that is 0 or below L. An attempt may end in any cycle after its
start. It ends with done when a slot passes or the unit reports the attempt
as the last one, and with retry otherwise, as `gw_select` does. Reset may be
asserted in any cycle. An attempt of one cycle is far shorter than any real
decode, which only widens the set of traces.

The following files are placed in this folder.

| File                         | Contents                                              |
|------------------------------|-------------------------------------------------------|
| `gw_core_attempt_check.sv`   | Reference attempt sequence and its checks             |
| `gw_core_attempt_formal.sv`  | Harness, induction lemmas and cover points            |
| `gw_core_attempt_bind.sv`    | Binds the checker into every `gw_core_attempt`        |
| `gw_core_attempt.sby`        | Proofs at LMAX 8 and 16                               |

The checker keeps its own copy of the job, the list size and number of the
running attempt, and the retries of the last 4 cycles. Its checks use
`next_list` and `attempt_count` of `gw_pkg`, never the registers of the unit.

## 2. Properties

The properties below are checked in every cycle after reset.

| Check                 | Statement                                                                                 |
|-----------------------|-------------------------------------------------------------------------------------------|
| `attempt_start`       | An attempt starts on a scheduler start, or exactly 4 cycles after a retry, and never else |
| `attempt_first`       | The first attempt carries the scheduler job at the first list size, or at L when it is 0  |
| `attempt_restart`     | A restart carries the latched job at `next_list` of the previous size, above it, up to L  |
| `attempt_count_bound` | A job runs at least one and at most `attempt_count(first, L)` attempts                    |
| `attempt_last`        | The unit reports the last attempt exactly when the running list size is L                 |
| `attempt_final`       | The attempt numbered `attempt_count(first, L)` is reported as the last                    |
| `attempt_busy`        | busy is high from the scheduler start to the final done, restart gaps included            |
| `attempt_end`         | An attempt ends only while it runs, with done or retry but not both                       |

Because a retry is only given below the last attempt, every restart follows
a retry and the attempt count is bounded, so each scheduler start ends in
exactly one done. The checker state and the unit are both cleared by reset,
so `attempt_start` also shows that no attempt starts after reset until the
scheduler starts a job.

## 3. Proofs

The harness ties the registers of the unit to the checker state (open job,
restart gap, running and next list size, last flag, latched job) and the
running list size to the attempt number. With these lemmas k-induction
closes at depth 4.

The proofs are listed below with the time of one run on the shared machine.

| Proof                           | Size                        | Engine       | Kind                 | Time  |
|---------------------------------|-----------------------------|--------------|----------------------|-------|
| `gw_core_attempt prove`         | handset package, LMAX = 8   | smtbmc yices | k-induction, depth 4 | 1 s   |
| `gw_core_attempt prove_l16`     | L=16 package, LMAX = 16     | smtbmc yices | k-induction, depth 4 | 1 s   |
| `gw_core_attempt bmc_l16`       | L=16 package, LMAX = 16     | smtbmc yices | bounded, depth 40    | 13 s  |
| `gw_core_attempt cover_l16`     | L=16 package, LMAX = 16     | smtbmc yices | cover, depth 32      | 1 s   |

The covers reach a job of five attempts (first list size 1, L = 16) at
step 23, a pass at the third attempt and a restart at list size 16. Copies
of the unit with a restart gap of 3 cycles, an uncapped doubling, a last
flag that stays low after a restart or a busy flag that never falls fail
`bmc_l16` within the first steps.

The checker also runs bound into the core testbench in
`formal_core_attempt_check` (handset, adaptive cases with mixed start
spacing and a reset inside a restart gap).
