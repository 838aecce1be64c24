# Result Writer Proofs

## 1. Design

The proofs cover the age order of the result writer (`gw_result_age`)
alone. Its ready vector is a free input in every cycle after reset, so every
way that contexts, the encoder and the reject entries can turn ready and
leave is included. The small-cell writer has 11 sources (six contexts, the
encoder and four reject entries) and the handset writer has 9.

The harness keeps its own reference order. It counts for each source the
cycles it has been ready without a break, saturating at 7. A longer run is
the older one, and equal runs go to the lower index. Two saturated runs keep
the order they had when the later one saturated. The reference never reads
the registers of the module.

The following files are placed in this folder.

| File                      | Contents                                      |
|---------------------------|-----------------------------------------------|
| `gw_result_age_formal.sv` | Harness, reference order and induction lemmas |
| `gw_result_age.sby`       | Proofs at 11 and 9 sources                    |

## 2. Properties

The properties below are checked in every cycle after reset.

| Property   | Statement                                                                     |
|------------|-------------------------------------------------------------------------------|
| One pick   | At most one source is picked                                                  |
| Progress   | A source is picked whenever one is ready                                      |
| Oldest     | The pick is ready and older than every other ready source by the reference    |
| Transitive | Over the sources ready in the last cycle, the stored pair order is transitive |

Two lemmas tie the module to the reference. A source is present exactly when
its run count is not zero, and the stored order of two present sources equals
the reference order of the last cycle. With these lemmas k-induction closes
at depth 2. It does not close at depth 1.

## 3. Proofs

The proofs are listed below with the time of one run on the shared machine.

| Proof                   | Size       | Engine       | Kind                 | Time |
|-------------------------|------------|--------------|----------------------|------|
| `gw_result_age prove11` | 11 sources | smtbmc yices | k-induction, depth 2 | 38 s |
| `gw_result_age prove9`  | 9 sources  | smtbmc yices | k-induction, depth 2 | 10 s |

A copy of the module whose pair order drops the term for an upper source that
was not ready in the last cycle fails `prove11` in the base case at step 1.
Two sources that turn ready together are then picked upper first. A copy that
drops the term for a lower source that was ready fails the induction step
only, because its first wrong pick needs three steps. A bounded run of 5
steps on the same copy fails at step 2.
