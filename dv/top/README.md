# Top-level testbench

## 1. Design

The testbench `tb_top` drives `gw_top` from a scenario file and checks every
completion entry and result record against values that the reference model
(`model/gwmodel`) computed when the scenario was written. No expected value
comes from the design. The testbench contains the following models, all
reset by `rst_ni` in the same cycle as the block.

| Model | File | Behaviour |
|---|---|---|
| Host | `tb_top.sv` | AXI4-Lite driver (AW and W together or in either order, random BREADY and RREADY), descriptor rings, completion ring consumer driven by `irq_o` |
| Memory | `tb_axi_mem.sv` | Sparse byte memory, random latency per ID, random READY and VALID gaps on all five channels, windows in which AWREADY and WREADY are held low (and no new B is given if asked), read data interleaved across IDs and in order per ID, SLVERR or DECERR by address range or by burst number, first and last read beat of one ID into a watched range |
| Demodulator | `tb_llr_source.sv` | Queued segments with tag and TLAST, random TVALID gaps, hold time and handshake cycle of each first beat, a gate that keeps the next first beat back |
| Slot timer | `tb_slot_timer.sv` | Free-running cycle count from a chosen start value, slot strobe every 48,000 cycles by default |

The memory model flags any burst that is not INCR with 16-byte beats, that
crosses a 4 KB boundary, or whose WLAST is misplaced. A monitor in `tb_top`
counts the bursts of each ID from the address handshake to the last read
beat or the write response, and can check every burst against address
windows given per ID and direction. A second monitor records TREADY in the
first cycle that each segment's first beat is offered. Assertions in `tb_top`
check that VALID and payload stay stable until READY on the memory and
register ports, and that every READY and VALID output of the block is low
during reset and for two cycles after it. The first clock edge after
power-on is left out, because the outputs there follow the random initial
state with some seeds.

## 2. Checks

Each completion entry is matched to its job by job_id. A completion for an
unknown job, a second completion for one job, and a job still missing at
the end of the scenario are errors. For every entry the testbench checks
the status, type, ring, descriptor index and result address, then the
32-byte record. A job that ran must have its predicted finish equal to its
actual finish, no later than its deadline. A rejected job must have both
finish cycles zero. Where the model decoded the job, the RNTI index,
metric, gap, decode cycle count and payload must match bit for bit, and
for an encode job the cycle count and the coded bits at out_addr. A record
or completion entry that the memory never received is an error, because
the testbench forgets each line after checking it.

A decode job may ask for adaptive list size with a first list size L_1
in descriptor word 0, bits [31:28]. It then runs a attempts at L_1,
min(2 L_1, L) and so on up to L, and stops at the first attempt k that
passes CRC, or at k = a. Its record carries the predicted finish S + D_w,
with D_w = a D + 4 (a - 1), and the actual finish S + k D + 4 (k - 1), so
the testbench checks

    predicted - actual = (a - k) (D + 4)

with k from the model and D from record word 5, which the model checks as
well. The testbench counts a itself from the descriptor's first list size
and list field and fails when the scenario's count differs. The list size
of the last attempt (record word 3, bits [24:20], and word 6, bits [24:20],
for segment 2) must match the model, and it is L for a fixed-list job. A
rejected job must have both list size fields zero, and no job may be
admitted with a predicted finish after its deadline. A job whose deadline
D_w misses and D meets runs once at L, which the scenario states with an
attempt count of 1. The two segments of a segmented UCI job can run one
after the other on one core, so its finish is accepted when it fits the
attempt of either segment, each with its own D. Segments on two cores
start independently, and the record's predicted and actual finish can then
come from different segments, whose starts the ports do not show. Such a
record is accepted when its predicted finish exceeds its actual finish by
no more than the larger early finish of its segments, and the summary
counts these records apart. When the scenario has placed the segments
behind two known jobs, `segtime` checks both finish cycles exactly in
place of this rule. These checks apply to jobs that the
scenario gives an `adapt` line. Every other job keeps the rule that its
predicted finish equals its actual finish, and its list size fields must
read L (word 6 only for a segmented job) for a decode that ran and 0 for
any other record.

Every record is also checked for its mismatch counts, word 3 bits [30:25]
for segment 1 and word 6 bits [30:25] for segment 2. A decode that ran
with a nonzero known mask (descriptor word 10) must report the counts that
the scenario gives in its `known` line, which come from the model. Every
other record must read 0 there, which covers jobs without known bits,
rejected jobs and encode jobs whatever their words 10 and 11 hold. A
decode that ran with a nonzero mask and no `known` line fails, and bit 31
of both words must read 0.

The consumer waits for `irq_o`. Completion entries that are found after a
wait longer than one slot period plus 5,000 cycles without an interrupt
are an error. At the end, any ERR_STATUS bit outside the scenario's allowed
set fails the test, and so does a non-zero CNT_MISS.

A scenario that gives address windows (`idwin`) fails on any burst outside
the windows of its ID and direction, which is how a burst routed to the
wrong requester shows. `quiet` waits until no burst is open and the memory
model holds nothing, then fails if the bursts issued and answered differ
for any ID. A first beat that finds TREADY high in the first cycle it is
offered is an error, unless a scenario turns the check off with `cfg
streamrule 0`.

`util` reads CNT_BUSY0 to CNT_BUSY2. Every core's figures are taken over
the jobs of the given range that ran on it, from its first start to its
last finish, where a job's start is its predicted finish less D_w from its
record (the actual finish less D for a fixed-list job). The busy share is
the core's CNT_BUSY value over that span, and the whole-span figure is the
sum over all cores divided by the core count times the span from the
first start to the last finish of any core. CNT_BUSY of each core must
equal the sum of its jobs' start-to-finish cycles to within one cycle per
job, and CNT_BUSY2 must read 0 in a two-core build. The figure from `mark`
to the last completion, as in release 1.4, is reported as well.

A scenario that turns on `cfg writerorder` also checks the order in which
the result writer (ID 4) writes its records. A record is placed in write
order by its first AW at its result address, and the k-th completion entry
in the ring must belong to the k-th record. The ready cycle of a record at
the writer is not visible at the ports, so each record gets a window
around an anchor that the ports do show. The scenario gives the lags from
the anchor with `rdywin`, and the model (`gwmodel.writer`) supplies them as
shown in the following table, where N is the code length.

| Record | Anchor | Earliest ready | Latest ready |
|---|---|---|---|
| Decode | Actual finish (record word 2) | Anchor + 1 | Anchor + 2 N + 200 |
| Encode | Last coded-bit response (ID 3) | Anchor + 1 | Anchor + 16 |
| Rejected job | Last beat of the descriptor fetch (ID 0) | Anchor + 10 | Room cycle + 64 |

The earliest ready cycles follow from the interface specification
(sections 5.4 and 6.2). A rejected job's descriptor enters the pool in the
second cycle after its last beat at the earliest, and the record is ready
in the eighth cycle after the entry at the earliest. The lags of the
latest ready cycles are assumed upper bounds.

The latest ready cycle of a rejected job counts from its pool leave, and
the descriptor can wait outside the pool for room on its ring. The
testbench therefore walks the jobs of every ring in ring order and bounds
the pool entry of each descriptor. A ring has room once every job two or
more places ahead on it has left the pool, which is by the latest ready
cycle of that job's record. The room cycle of a descriptor is the latest
of its last descriptor beat, the entry bound of the descriptor ahead and
the latest ready cycles of the jobs two or more places ahead. The entry
bound is 2 cycles after the room cycle, so a reject is ready at most 62
cycles after its entry bound. On a ring that never waits, the room cycle
is the last descriptor beat. Every job ahead of a reject on its ring must
be in the check, or the run fails.

Descriptors of higher-priority rings that enter first delay the entry by
2 cycles each. The ports do not show pool entries, so the bound cannot
count them. The lag of 64 cycles is assumed to cover them, which the
writer order tests bear out but the ports cannot prove. The latest ready
cycle is also bounded by the queues in front of the writer and by the
record's own AW. An encoder record waits for the one before it and a
reject for the one three places ahead, so their latest ready cycle moves
behind the AW of that record plus the lag. A record never becomes ready
later than two cycles before its own AW. The walk of a ring uses these
final values for the jobs ahead.

The rule of the interface specification (section 9) is then checked on
every pair of records. Records are written in the order in which they
became ready, and records ready in the same cycle go by core, job slot,
encoder and reject queue. A pair whose windows overlap cannot be judged
and is counted as undecided. Decodes of one code are assumed to have the
same lag from the finish, because the length of the traceback depends on
the code alone. They share a group, whose order follows from the finishes,
and from the cores when the finishes are equal. The job
slot is not visible, so two records of one core that finish in the same
cycle stay undecided.

Two waits are counted for every record, each twice. The first is the
number of records taken ahead of it after it became ready, the one in the
writer included. A record whose first AW came after the latest ready cycle
surely counts, and the upper count adds every record whose AW came after
the earliest ready cycle and one that may have been held with its AW
already out. The second is the number of completion entries of other
records written from the ready cycle up to its own, where 4 cycles are
taken off each entry for the register slices. The test fails when a sure
count exceeds its bound. The bounds are the values of `cfg writerorder`
and `cfg writerentries`, which the model (`gwmodel.writer`) gives from the
interface specification (section 9) as shown in the following table.

| Wait | Bound | Three cores | Two cores |
|---|---|---|---|
| Records taken ahead | 2 NUM_CORES + 5 | 11 | 9 |
| Completion entries of other records | 2 NUM_CORES + 5 + RES_SLOTS | 19 | 13 |

The longest waits of each source are reported beside the bounds, together
with the largest distance from the last descriptor beat to the room cycle
of a reject. Every record is printed on a `WRITER` line with its anchor,
lags, AW cycles, ring, place on the ring and last descriptor beat, and
`python3 -m gwmodel.writer LOG CORES` walks the rings and checks the
order again with the model.

A monitor counts the cycles in which two and three cores raise their done
pulse together, from `u_dut.core_done` inside `gw_top`. It is the only
internal signal that the testbench reads.

The run ends with `TEST PASSED` or `TEST FAILED`. A cycle watchdog fails a
run that hangs.

## 3. Scenario files

`gen_scenarios.py` writes `scenario.txt` into `build/cases/<test>/`. It
imports the reference model for every payload, codeword, LLR buffer,
expected record and expected encoder output, and it cross-checks the
model's DCI and PBCH encoder against py3gpp wherever py3gpp applies (N =
512 with repetition). py3gpp has no UCI channel interleaver, PC bits,
puncturing or shortening, so UCI codewords come from the model alone.

The build is given with `--build` (`handset`, `smallcell` or `l16`). The
generator takes the build's list size limit and fork cost from the model's
build table, and it passes the fork cost to every model decode, so the
expected decode cycles and finish predictions are those of the build.
Random list sizes are drawn from 1 to the limit. A descriptor carries L in
its 4-bit list field as L mod 16, so L = 16 is written as 0. `--list` gives
one list size to the jobs of `uci`, `n1024` and `deadline_unreachable` that
would otherwise draw or fix theirs.

In a build whose fork cost is above 3, every model decode time is checked
to exceed the time at fork cost 3 by K cycles per segment for each added
fork cycle, because every information bit takes one fork. A model whose
cost table drifted from the specification would otherwise be matched by
the block and go unseen.

A scenario file is a sequence of whitespace-separated tokens, read with
`$fscanf`. Every command is a keyword followed by hexadecimal numbers. A
`#` token makes the rest of its line a comment. The commands are listed in
the following table.

| Command | Arguments | Action |
|---|---|---|
| `cfg` | name value | Set a knob: `watchdog`, `timer` (start value and slot period), `irq`, `irqwait`, `poll`, `litebp`, `interleave`, `errallow`, `streamrule`, `seed` (restart the testbench's random numbers), `writerorder` (start the writer order check with the bound of records taken ahead), `writerentries` (bound of completion entries of other records) |
| `mem` | addr count words | Write `count` 32-bit words into memory |
| `zero` | addr bytes | Clear memory |
| `wr` | addr data strb resp | Register write, check the response |
| `rd` | addr value mask resp | Register read, check `data & mask` and the response |
| `poll` | addr op value mask timeout | Read until `data & mask` equals (op 0) or differs from (op 1) `value` |
| `rdsave` | index addr | Read a register and keep its value under `index` |
| `rdsame` | index addr | Read a register and check it against the value kept under `index` |
| `irq` | level | Check `irq_o` |
| `ring` | ring addr size | Program a descriptor ring and reset the host's producer index |
| `cpl` | addr size | Program the completion ring and start the consumer |
| `exp` | id status flags rnti metric gap cycles metric2 gap2 cycles2 bound nbits words | Expected result of a job, given before it is posted |
| `post` | ring relative kick 16 words | Place a descriptor at the producer index, add the current cycle to the deadline when `relative` is set, write RING_PROD when `kick` is set |
| `kick` | ring | Write RING_PROD |
| `stream` | segment tag gap llrs words | Queue a segment, four LLRs per word, `gap` percent idle cycles |
| `swait` | timeout | Wait until the stream is idle |
| `hold` | segment min max | Check the cycles the segment was held at its first beat |
| `beat` | segment | Report the cycles the segment's first beat was offered and taken, its hold and TREADY when it was first offered |
| `firstbeats` | count | Report the first beats seen and check how many found TREADY high in their first offered cycle |
| `wait` | cycles | Wait |
| `done` | timeout | Wait until every posted job has completed |
| `cpause` | flag | Stop or restart the completion consumer |
| `inject` | write id nth lo hi resp | Error response on the nth burst of the ID (all ones for any ID) that touches [lo, hi) |
| `range` | write lo hi resp | Error response on every burst that touches [lo, hi), resp 0 clears all ranges |
| `lat` | id min max | Latency of one ID (all ones for every ID) |
| `bp` | aw w ar r b | Percent of cycles with READY or VALID withheld on each memory channel |
| `wrhold` | delay length count gap b | Hold AWREADY and WREADY low for `length` cycles from `delay` cycles after the command, `count` times, `gap` cycles apart, and give no new B while held when `b` is set. Windows are given in time order |
| `rdywin` | id source low high group | Ready window of a job's record for the writer order check: source 0 (core), 1 (encoder) or 2 (reject queue), lag range from the anchor (the high lag of a reject counts from its room cycle), and a nonzero group for records that share their lag. Given after the job's `post` |
| `writerorder` | | Check every record against the order rule and report the longest waits of each source |
| `reset` | event nth hold | Assert reset after the nth beat of AW, W, AR, R, B or the stream (event 1 to 6, 0 at once), or after the nth beat that is not the last of its read burst, write burst or segment (7 to 9), hold it, then read ID in the first cycle after release |
| `jump` | delta | Advance the cycle count while the block is idle |
| `mark` | | Remember the cycle and clear CNT_BUSY0, CNT_BUSY1 and, with three cores, CNT_BUSY2 |
| `latency` | segment first last target | Report cycles from the segment's last beat to the last completion of jobs first to last |
| `util` | first last | Report the utilization of every core over jobs first to last (section 2) and check it against the figures of `utilmin` |
| `utilmin` | minimum expected whole | Minimum and model figure of each core's busy share for the next `util`, and the model's figure over the whole span, in units of 0.1 % (0 leaves the minimum unchecked) |
| `corejobs` | first last core low high | Check how many of jobs first to last ran on the core |
| `slotjobs` | first last window three two | Count the jobs first to last whose actual finish lies within `window` cycles of `mark`, and fail below the model's count for the build's cores (`three` or `two`, both reported) |
| `donemeet` | count | Fail at the end unless some cycle had at least `count` core done pulses together |
| `samerel` | first second offset | As `same`, with the finish cycles and the completion cycle of job second later by exactly `offset` (zero finish cycles stay zero) |
| `order` | first second | Check that job first completed before job second |
| `gate` | closed | Close the stream gate (1) or open it (0) |
| `wrgate` | addr data strb resp delay | Register write that opens the stream gate `delay` cycles after its AW and W handshake |
| `watch` | slot id lo hi | Record the first and last read beat of the ID into [lo, hi) |
| `watchdesc` | slot job | Watch the descriptor fetch (ID 0) of a posted job |
| `at` | job offset | Wait until the cycle count reaches the job's deadline plus offset |
| `entered` | job timeout | Read RING_CONS until the job has entered the pool, and keep that cycle as the latest possible entry |
| `after` | segment slot | Check that the segment's first beat was taken after the last watched read beat |
| `armrule` | job segment slot | Check a job against the arm before it: LLR_TAG only with ERR_STATUS bit 4 set, a decode only without it and with the segment taken after the job's last watched read beat |
| `tagrule` | job segment slot | Check the outcome of a job against the first beat of a segment on its tag: LLR_TAG only if the segment started no later than the job's entry, a decode only if it started after the job's descriptor arrived |
| `wrmark` | addr data strb resp | Register write whose handshake cycle (the later of AW and W) is kept for `armrace` |
| `armrace` | segment | Check an arm written with `wrmark` against the segment's first offer: refused if the beat was offered in the arm's handshake cycle or earlier (and then held exactly one cycle), taken if it was offered later |
| `armsummary` | | Report the arm race rounds and fail if none offered the first beat in the arm's handshake cycle |
| `kickgate` | ring delay | Write RING_PROD and open the stream gate `delay` cycles after its AW and W handshake |
| `racerule` | job segment descslot readslot | Check a job that became a reader while the segment's first beat was offered: LLR_TAG only if the segment was held exactly one cycle and taken no later than the job's entry, a decode only with the segment taken after the job's last watched LLR read |
| `racesummary` | | Report the race rounds and check that one offer distance from the descriptor separates the LLR_TAG rounds from the decodes |
| `cplfail` | | Make the write of the next completion entry fail and expect no entry there |
| `cplerr` | | Check ERR_RESULT against the failed entry and that CPL_PROD moved past it |
| `cycmax` | id limit | Report a job's decode cycle count and check it against a limit |
| `idwin` | id write lo hi | Allow bursts of the ID and direction into [lo, hi) |
| `quiet` | timeout | Wait until no burst is open, then check bursts issued against bursts answered per ID |
| `memchk` | addr count words | Check `count` 32-bit words of memory |
| `concur` | kind min | Report the cycles with all five requesters in flight and with intake and recovery reads in flight together, check kind 0 (all five) or 1 (the pair) against a minimum |
| `alt` | id status rnti metric gap cycles metric2 gap2 cycles2 nbits words | Another result that the job may give in place of its `exp` (same fields without flags and bound). The first one that the record fits is checked |
| `altsummary` | | Report how many jobs took each alternative (0 is the `exp` result) |
| `postrel` | ring ref delta 16 words | Post like `post`, with the deadline at the reference job's post-to-finish time plus `delta` cycles after the post |
| `slack` | id low high | Check deadline minus predicted finish of a job that ran against a range |
| `areset` | hold | Stop the clock low, pull rst_ni low, check that every READY and VALID output of the block is low before the next edge, restart the clock and release reset as `reset` does |
| `resetw` | event nth hold addr data | As `reset`, with a register write to `addr` (all strobes) as the first access after release |
| `known` | id mismatches mismatches2 | Mismatch counts of a job with known bits, given after its `exp` |
| `adapt` | id list list2 attempt attempt2 count | Attempts of a job given after its `exp`: list size of the last attempt of each segment, the attempt that ended each segment and the attempt count a (1 for a single attempt at L, all zero for a job expected to be rejected) |
| `segtime` | id first second | Check the finish cycles of segmented job id, whose segments were admitted behind jobs first and second on different cores, so that each segment starts 4 cycles after the predicted finish of the job on its core (the record's core names the core of segment 1) |
| `core` | first second same | Check that two jobs ran on the same core (1) or on different cores (0) |
| `oncore` | id core | Check the core field of a job's record |
| `same` | first second | Check that job second wrote the record of job first, job_id aside, and its completion entry in the same cycle |
| `startgap` | first second mark low high | Check the predicted start of job second (its predicted finish less D_w) against the predicted finish (mark 0), the actual finish (1) or the predicted start (2) of job first, as a signed range |
| `end` | | Final checks |

The `exp` flags are: 1 check the model fields and payload, 2 no record
(misaligned result address), 4 check that a DEADLINE rejection came no
earlier than `bound` cycles before the deadline, 8 completion optional,
16 check the encoder cycle count, 32 segmented record, 64 no completion
allowed (record write failed), 128 LLR_TAG accepted in place of the
decode (checked as a rejection, and the timing rule of `tagrule` decides
whether it was allowed), 256 finish cycles of a segmented adaptive job
left to `segtime`.

A decode with a first list size is decoded by the model attempt by
attempt. The generator decodes the job again at each attempt's list size
with a fixed list and fails unless every segment stops at the same
attempt with the same status, RNTI index, metric and gap, and unless the
model's D_w equals a D + 4 (a - 1). LLRs that end a job at a given attempt
are found by drawing noisy codewords at random SNR until the model
reports that attempt.

A decode with known bits passes descriptor words 10 and 11 to the model,
which forces the known leaves and counts the mismatches of the chosen
path. With a first list size the fixed-list decodes of each attempt carry
the same words and must give the same count. The generator fails when the
model reports a nonzero count for a job without known bits. In the L=16
build the fork cost check counts K less the number of known bits per
segment, because a known leaf costs one cycle in every build.

The cycle count jump stands in for more than 2^31 idle cycles, which no
simulation can afford. It is used only while STATUS reports idle.

## 4. Tests

The tests are declared in `tests.toml`, those of three cores in
`place/tests.toml`, and run with `python3 scripts/run_tests.py top_`. Their scenarios are listed in the
following table, where "both" stands for the handset and small-cell builds
and "all" for these and the L=16 build.

| Test | Build | Scenario |
|---|---|---|
| `top_registers`, `top_registers_smallcell`, `top_registers_l16` | all | ID, BUILD, reset values, SLVERR on unmapped offsets, read-only writes, WSTRB (CTRL bit 5 among the checked bits), ERR_REG and the interrupt mask, counters cleared by writes |
| `top_decode_full`, `top_decode_shortcuts` | handset | DCI at N = 64 to 512 and L = 1 to 8, PBCH, shortcuts off and on, random RNTI lists and SNR |
| `top_py3gpp_handset`, `top_py3gpp_smallcell` | both | py3gpp codewords decoded by the block, block encoder output against the model |
| `top_backpressure`, `top_backpressure_smallcell` | both | 40 % gaps on every channel and the register port, stream gaps |
| `top_ring_wrap` | handset | Rings of 4 and 2 entries, completion ring of 4 |
| `top_priorities`, `top_pool_full` | handset | All four rings loaded at once |
| `top_cpl_full` | handset | Completion ring full, writer stalls, nothing dropped |
| `top_desc_slverr` | handset | SLVERR and DECERR on descriptor fetches, ring halt and retry |
| `top_invalid`, `top_invalid_smallcell` | both | Every descriptor field out of range, job types outside the build |
| `top_mem_errors`, `top_mem_errors_smallcell` | both | SLVERR on encoder reads and writes, intake writes and result writes |
| `top_deadline_admit`, `top_deadline_unreachable` | handset | DEADLINE at admission and at once |
| `top_dr2_long_short`, `top_dr2_long_short_smallcell` | both | Longest job followed by the shortest code |
| `top_dr3_pbch_combine` | handset | SS block 2 held while a job on SS block 1 waits, single and combined decodes |
| `top_dr3_stale_generation`, `top_dr3_rearm_refused` | handset | LLR_TAG on a passed generation, re-arm refused under a reader |
| `top_dr4_shared_slverr` | handset | SLVERR on the second burst of a shared recovery with both cores busy |
| `top_dr5_reset_midtraffic`, `top_dr5_reset_midtraffic_smallcell` | both | Reset at a random beat of each channel and of the stream |
| `top_dr6_pool_reserve`, `top_dr6_tag_expiry` | handset | Ring 3 full of waiting jobs, expiry of jobs whose tag never arrives |
| `top_dr7_uci_utilization` | small-cell | Core utilization for 40 short UCI jobs |
| `top_dr8_short_codes`, `top_dr8_short_codes_smallcell` | both | N = 64 (handset) and N = 32 and 64 (small-cell) |
| `top_dr9_pdcch48` | handset | 48 PDCCH candidates with PBCH combining in parallel, target 48,000 cycles from the last LLR, cycles with intake and recovery reads in flight together |
| `top_sr1_uci_encode_n1024` | handset | UCI encode at N = 1,024 |
| `top_sr2_overwrite_retires_generation` | handset | Job on a generation being overwritten gets LLR_TAG |
| `top_sr3_segment_hold` | handset | Segment held until the previous one on its tag has all its responses |
| `top_sr4_idle_core_wrap` | handset | New jobs after more than 2^31 idle cycles |
| `top_sr5_segmented_deadline` | small-cell | Segmented UCI rejected as a whole before either segment runs |
| `top_uci_smallcell` | small-cell | PC payloads, CRC-11, segmentation with and without filler |
| `top_n1024_latency` | small-cell | N = 1,024 rate 1/2 at L = 8, target 3,500 cycles |
| `top_intake_generation_settle`, `top_intake_generation_settle_smallcell` | both | Segments g+1 and g+2 back to back while a job waits for g+1, overwrite and accumulate, idle and busy cores, four intake latencies, and a re-arm to a new buffer and mode with TVALID first high two to four cycles after the arm's register handshake |
| `top_intake_rearm_next_cycle`, `top_intake_rearm_next_cycle_smallcell` | both | The same re-arm with TVALID first high in the cycle right after the arm's register handshake (known issue: the arm is refused) |
| `top_intake_first_arm_waiting`, `top_intake_first_arm_waiting_smallcell` | both | First arm of a tag after reset while a job on generation 0 waits, segment 2 to 4 cycles after the arm: either the arm is refused and the job gets LLR_TAG, or the arm is taken and the job decodes the buffer before the segment starts |
| `top_sched_orphan_loading_half`, `top_sched_orphan_loading_half_smallcell` | both | Job A rejected with DEADLINE while its half loads, job B on the same key arriving 300 cycles before to 600 cycles after, swept in steps of two cycles where the outcome changes, the next segment waiting on the stream |
| `top_cover_rate_match`, `top_cover_rate_match_smallcell` | both | Decodes and encodes one below, at and one above the puncture/shorten edge and the E = N edge, E far above N, UCI encode at N = 32 |
| `top_cover_crc_rnti`, `top_cover_crc_rnti_smallcell` | both | Each of four RNTI entries matching at L = 1 and 8 (handset), every path failing CRC |
| `top_cover_mem_errors`, `top_cover_mem_errors_smallcell` | both | Memory error on the descriptor fetch, LLR fetch, intake read and write, payload fetch, coded-bit write, record payload and completion entry |
| `top_cover_reset_bursts`, `top_cover_reset_bursts_smallcell` | both | Reset inside a read burst, a write burst and a segment, register read in the first cycle after it |
| `top_cover_pool_exact` | handset | Pool at 16 entries (ring 0 with ten, the others with two), a further job kept in its ring |
| `top_decode_spc`, `top_decode_spc_smallcell` | both | Decodes of `top_decode_shortcuts` with every shortcut on, SPC included (CTRL bit 4) |
| `top_sr_spc1_dci` | handset | DCI A = 140, E = 864 (K = 164, N = 512) with SPC on, L = 1 to 8 at high and low SNR (design review SR-SPC-1) |
| `top_py3gpp_handset_spc`, `top_py3gpp_smallcell_spc` | both | The py3gpp scenario with SPC on |
| `top_dr9_pdcch48_spc` | handset | The 48-candidate scenario with SPC on, same target |
| `top_n1024_latency_spc` | small-cell | The N = 1,024 decode with SPC on, same target |
| `top_tim_arbiter_all`, `top_tim_arbiter_all_smallcell` | both | Descriptor fetch, accumulating intake, recovery, encoder and result writer in flight together under latency and backpressure, address windows per ID, bursts answered per ID, accumulated buffer and counters |
| `top_tim_stream_two_tags`, `top_tim_stream_two_tags_smallcell` | both | Back-to-back segments on two open tags, then a segment on an open tag followed at once by one on a tag with a reader: one cycle of hold on an idle open tag, the second held past the reader's last LLR read, both buffers and the decodes of both generations against the model |
| `top_tim_stream_arm_next_cycle`, `top_tim_stream_arm_next_cycle_smallcell` | both | First arm and re-arm to a new buffer and mode with the first beat offered in the cycle after the arm's register handshake (and one cycle later): arm taken, beat held at least two cycles, segment in the new buffer, old buffer unchanged, decode against the model. Then the first beat offered from three cycles before to ten after the arm's handshake: refused up to the handshake cycle, taken after it |
| `top_tim_stream_reader_race`, `top_tim_stream_reader_race_smallcell` | both | A reader of the current generation enters the pool while the next first beat of its tag is offered, the offer swept in one-cycle steps from 9 cycles before to 39 cycles after the descriptor arrives: LLR_TAG or a decode held past the reader's reads, one threshold between them |
| `top_tim_cpl_full_mixed`, `top_tim_cpl_full_mixed_smallcell` | both | Completion ring of 4 held full three times with decodes, encodes, INVALID, DEADLINE and LLR_TAG results (and a segmented UCI in the small-cell build) queued behind it, counters at the end |
| `top_spc_ctrl_switch`, `top_spc_ctrl_switch_smallcell`, and `_s2` of both | both | CTRL bits 1 to 4 rewritten while jobs are in flight, all 16 settings in Gray order and then shuffled, every third write with byte lane 0 alone. Jobs posted before a write are checked against the model under the old and the new setting (for segmented UCI, each segment under either), jobs posted after its response under the new one alone |
| `top_spc_ctrl_storm`, `top_spc_ctrl_storm_smallcell` | both | 24 rounds of six jobs followed by three CTRL writes 0 to 40 cycles apart with random shortcut settings (a quarter of them preceded by the same setting with CTRL.enable clear for 0 to 200 cycles), the first write 0 to 600 cycles after the last post: every job must match the model under one of the round's four settings (each segment on its own) |
| `top_spc_features`, `top_spc_features_smallcell` | both | SPC on: codes with SPC shortcuts at every N and L = 1 to 8, a 32-leaf (handset) and 64-leaf (small-cell) SPC node, PC payloads with SPC shortcuts after the last PC bit and SPC-form nodes before it, segmented UCI, every path failing CRC, soft combining over three accumulated blocks (PBCH in the handset build, UCI in the small-cell build) |
| `top_spc_deadline`, `top_spc_deadline_smallcell` | both | Idle block with fixed memory latency, deadlines set from a reference job's post-to-finish time with SPC on and off: 4 cycles past it admitted with at most 8 cycles of slack, 0 to 2 past it admitted or DEADLINE, 5 before it DEADLINE. With SPC off, a deadline that the SPC decode meets with 4 cycles to spare, and one 9 cycles short of the decode-time difference, give DEADLINE |
| `top_spc_reset`, `top_spc_reset_smallcell` | both | Reset with SPC decodes in the cores, at once or at a later beat of a memory channel, or at a stream beat. Alternate rounds read ID, or write CTRL (shortcut enables, block disabled) and read it back, in the first cycle after reset. After a read CTRL must be zero and the next jobs run with CTRL bits 1 to 4 clear, after the write with SPC on |
| `top_reset_clock_stopped`, `top_reset_clock_stopped_smallcell` | both | Six resets in mid-traffic with SPC decodes running, rst_ni pulled low while the clock is stopped: the outputs must fall without a clock edge |
| `top_spc_random_s11` to `_s13`, `top_spc_random_smallcell_s11` to `_s13` | both | Random traffic with SPC on and the other enables drawn per seed, segmented and PC payloads, encodes, a tag stream, backpressure and register-port gaps |
| `top_sr_l16_list_field`, `_smallcell`, `_l16` | all | BUILD build number, list size limit (0 for 16) and release. Descriptor list field 0 and 9 to 15 decoded against the model in the L=16 build and rejected with INVALID in the others, fields 1 to 8 decoded in every build. Encode jobs with list fields 0, 3, 9 and 15, accepted in every build. Release 1.1 descriptors with tag_en set (word 0 bit 8) and L = 1, 2, 5 and 8 decoding a streamed tag generation, and fields 0 and 9 (and 15 in the L=16 build) with tag_en. DCI in the handset build, UCI in the others (design review SR-L16-1) |
| `top_n1024_latency_l16`, `top_n1024_latency_l16_spc` | L=16 | The N = 1,024 rate-1/2 decode at L = 16 and then at L = 8, each within 3,500 cycles, SPC off and on |
| `top_list_sweep_l16` | L=16 | Every L from 1 to 16 at two code lengths each, N = 32 to 1,024, random SNR and LLR shift |
| `top_list_discriminate`, `_smallcell`, `_l16` | all | One decode at each L from 2 to the build's limit, chosen from low-SNR codewords so that the model's record (status, RNTI index, metric, gap, payload) differs at L - 1, at L + 1 and at L = 8. Random decodes rarely tell neighbouring list sizes apart, so these jobs catch a list size that is off by one or clamped to 8 |
| `top_list_ties`, `_smallcell`, `_l16` | all | The top eight list sizes of the build (L = 1 to 8, or 9 to 16) at every decode N, SNR -1 to 3 dB and an LLR shift of 3 to 7, which leaves many equal magnitudes and so many tied path metrics |
| `top_uci_l16` | L=16 | The `top_uci_smallcell` scenario with every job at L = 16 |
| `top_cover_crc_rnti_l16` | L=16 | Every path failing CRC at L = 1, 8, 13 and 16 |
| `top_deadline_unreachable_l16` | L=16 | The DEADLINE-at-once scenario at L = 16 |
| `top_dr4_shared_slverr_l16` | L=16 | The DR-4 scenario with L = 16 core loads and jobs at L = 16, 9 and 2, then 16 and 1 |
| `top_dr5_reset_midtraffic_l16` | L=16 | The DR-5 scenario with random L from 1 to 16 |
| `top_invalid_l16` | L=16 | The invalid-field scenario without the list cases, since every list field is legal in the build |
| `top_decode_spc_l16` | L=16 | The `top_decode_spc` decodes at every N from 32 to 1,024 and every L from 1 to 16 |
| `top_spc_features_l16` | L=16 | The `top_spc_features_smallcell` scenario with L from 1 to 16 |
| `top_spc_deadline_l16` | L=16 | The `top_spc_deadline` scenario, whose deadlines come from reference jobs timed at fork cost 4 |
| `top_cover_result_backpressure_l16` | L=16 | The result backpressure scenario, with A = 11 in place of list field 0 for the rejected jobs |
| `top_adapt_first`, `_smallcell`, `_l16` | all | Clean LLRs at every (L, L_1) pair with a = 2 to 5 (to L = 16 and L_1 = 15 in the L=16 build), two jobs each, and fixed-list jobs at each L reporting L |
| `top_adapt_later`, `_smallcell`, `_l16` | all | Noisy LLRs chosen with the model so that each attempt from 2 to a is the first to pass, two jobs each, for L_1 = 1, 3 and 4 at L = 4 and 8 (and L_1 = 1, 3 and 5 at L = 12 and 16) |
| `top_adapt_fail`, `_smallcell`, `_l16` | all | Every attempt failing at every (L, L_1) pair (pure noise, or a foreign RNTI for DCI, and DCI candidates on noise in the handset build): CRC_FAIL from the attempt at L, list size L. Then failing and passing jobs back to back on one ring (design review SR-ADL-1) |
| `top_adapt_dci` | handset | Two to four RNTI entries, each entry sent and passing at attempts 1 to 4, and an RNTI outside the list failing every attempt |
| `top_adapt_pbch` | handset | PBCH passing at each attempt for L_1 = 1 and 2 at L = 8 and L_1 = 1 at L = 4, and failing every attempt |
| `top_adapt_pdcch48` | handset | 48 PDCCH candidates with L_1 = 1 and L = 8 over four CORESETs in memory, 40 on noise due a budget after their post and two sent per CORESET with far deadlines, first with a budget of 48,000 cycles and then of 20,000. A noise candidate may run adaptively, once at L or get DEADLINE, and the number of DEADLINE records is reported (design review SR-ADL-1) |
| `top_adapt_segmented_smallcell`, `_l16` | small-cell, L=16 | Segmented UCI (A = 360, E = 1,088) with the two segments ending at different attempts, one or both segments failing every attempt, on an idle block. Then the segments behind two long fixed-list jobs posted 500 cycles apart, one per core, ending at attempts a and 1 in both orders and with one segment failing every attempt, so that the predicted and the actual finish can come from different segments (design review SR-ADL-6). Last, two long jobs on the same LLRs fill both job slots of core 0, so both segments run on core 1, and segment 2 must keep its start after segment 1 passes at its first attempt |
| `top_adapt_deadline`, `_smallcell`, `_l16` | all | Fixed memory latency, deadlines from a fixed-list reference job of the same code: D_w with 4 cycles to spare admitted, deadlines between D and D_w run once at L, the fixed-list job admitted at the middle one, and a deadline 5 cycles short of D rejected. Then the longest code of the build with L_1 = 1 and a budget after S (2,000 cycles in the handset build, 3,500 in the others) that only one attempt meets (design review SR-ADL-3) |
| `top_adapt_early_admit`, `_smallcell`, `_l16` | all | A long job failing every attempt holds one core while job A passes its first attempt on the other. A job posted after A's completion starts at least 8 cycles after A's actual finish and before its predicted finish, and meets a deadline 4 cycles past the reference time. A job queued behind one that runs every attempt starts 4 cycles after its predicted finish |
| `top_adapt_hold`, `_smallcell`, `_l16` | all | Two adaptive jobs on the same LLRs, which share a half and so a core, both passing at their first attempt, twice for each L_1 of 1, 2 and 4: the second starts 8 to 20 cycles after the actual finish of the first (design review SR-ADL-2) |
| `top_adapt_mixed_s1`, `_s2`, `_smallcell_s1`, `_smallcell_s2`, `_l16_s1`, `_l16_s2` | all | Adaptive and fixed-list decodes of random L, L_1, SNR and LLR shift on all rings, PBCH or segmented UCI among them, encodes with a random first list field, random latency and backpressure on every channel and the register port |
| `top_adapt_reset`, `_smallcell`, `_l16` | all | Nine resets while adaptive jobs run, four at a random cycle of a running decode and the others at an early beat of AR, R, B or inside a read or write burst, with a read of ID or a write of IRQ_COALESCE in the first cycle after release. Then resets on an idle block timed from half a decode before to half a decode after the end of a failed first attempt, each followed by the same job decoding against the model |
| `top_adapt_invalid`, `_smallcell`, `_l16` | all | L_1 equal to L, above L and above the build's limit give INVALID with list size fields zero. L_1 = 15 with list field 0 decodes in the L=16 build, and list field 0 is INVALID in the others. L_1 = L - 1 decodes, encode jobs with the field at 1, 8 and 15 complete OK, CNT_REJECT at the end |
| `top_place_burst_smallcell` | small-cell | Pairs of long decodes posted back to back on an idle block, every order of three codes: the two must run on different cores and start within 300 cycles of each other |
| `top_gate_pairs`, `_smallcell`, `_l16` | all | Pairs of jobs on one core, the first at L = 8 on the longest code of the build with every slot finite at its end: L = 1, L = 2 on noise (CRC_FAIL) and adaptive from L_1 = 1 to 8, passing at attempt 2 or failing every attempt. In the L=16 build also L = 16 followed by L = 1, L = 2 on noise and adaptive to 16. Each pair runs once on an idle block (both jobs on core 0, one after the other) and once on shared LLRs, with two pairs posted together so that each core runs one and each second job starts 4 cycles after its first. The L = 1 and L = 2 pairs are repeated with SPC on (design review SR-GATE-1) |
| `top_gate_replay`, `_smallcell`, `_l16` | all | One job mix in three passes, with CTRL bit 5 clear, set and clear, each after a reset and from the same timer start and testbench seed: pairs on shared LLRs, adaptive and fixed-list decodes, encodes, SPC on, random latency and backpressure. Every job is checked against the model, and each job of passes 2 and 3 must repeat the record and completion cycle of its job in pass 1. CNT_DONE and CNT_CRC_FAIL are checked against the model after each pass, and CNT_BUSY0, CNT_BUSY1, CNT_SLOT, CNT_REJECT and CNT_DEADLINE against pass 1 |
| `top_gate_ctrl`, `_smallcell`, `_l16` | all | CTRL bit 5 set and cleared between jobs, each time followed by a pair on core 0. Then six rounds of eight jobs on both cores, with twelve writes of bit 5 each, 0 to 120 cycles apart, while both cores decode, with byte lane 0 strobed or not. CTRL is read back after every write, and STATUS must show the block busy after the sixth write |
| `top_gate_reset`, `_smallcell`, `_l16` | all | Nine resets while core 0 runs the longest code at the build's list size, at a random cycle of the decode or at an early beat of R, B or inside a burst, most of them with bit 5 clear. The first access after release reads ID, or writes CTRL with the shortcut enables and in every other round bit 5, and CTRL is read back. Then L = 2 on noise on core 0, a pair on shared LLRs at the build's list size and L = 1, and random jobs |
| `top_core3_burst` | small-cell | Three jobs posted together on an idle block, in three code orders, must run on three different cores and start within 400 cycles of the model's start gap. Three more posted 1,200 cycles later go one per core, each to the core that the model gives. Last, a segmented job on an idle block must raise the done pulses of two cores in one cycle |
| `top_core3_stale` | small-cell | Design review SR-CORE3-1 with real jobs. Two long jobs run on cores 0 and 1 and a short one on core 2 finishes early. Then B goes to core 2, which is free now, and C, posted in the next cycle with a deadline that only core 0 meets, must run on core 0, start 4 cycles after the predicted finish of its first job and not be rejected. A later job goes to core 1, whose running job finishes first |
| `top_core3_place_base` | small-cell | Two burst rounds and the SR-CORE3-1 sequence, once with the cycle count from 0 and once from 0x9000_0000, each after a reset with the same seeds. Every job must run on the model's core, and each record and completion of the second pass must be that of the first, later by exactly 0x9000_0000 |
| `top_core3_users` | small-cell | 60 UCI jobs of many users (N = 32 to 1,024, random L, SNR and LLR shift) posted together over four rings, with deadlines in a random order beyond the model's last finish. Twelve of them read their LLRs from their own tags, streamed after the posts. Every record is checked against the model, none may be rejected, and every core must run jobs |
| `top_core3_util60` | small-cell | 60 short UCI jobs (A = 40, E = 120, N = 128, L = 8) posted together over four rings. Each core must run 20 of them and be at least 90 % busy from its first start to its last finish. The model's figures are reported beside the measured ones |
| `top_core3_util40` | small-cell | The same with 40 jobs, 14, 13 and 13 per core. The minimum is the model's per-core figure less 3 points |
| `top_core3_slot1024` | small-cell | 69 N = 1,024 rate-1/2 jobs at L = 8 posted together. The jobs whose actual finish lies within 48,000 cycles of the mark must reach the model's count for three cores, and the count for two cores is reported beside it. Every decode must take at most 3,500 cycles |
| `top_core3_busy2`, `_smallcell`, `_l16` | all | Three long jobs posted together on an idle block. CNT_BUSY0 to CNT_BUSY2 must match the jobs on each core, CNT_BUSY2 reads 0 in the two-core builds and a write clears it |
| `top_core3_adapt` | small-cell | Adaptive jobs on all three cores ending at every attempt k, every core at every k, groups failing every attempt and rounds of six jobs for the admission hold; CNT_MISS read as 0 (SR-CORE3-2) |
| `top_core3_segmented` | small-cell | Segmented UCI jobs with PC bits, segments on pairs of cores behind blockers (`segtime`) and both segments on core 2 |
| `top_core3_crc_fail` | small-cell | Noise on CRC-11, CRC-6 and segmented codes and adaptive jobs failing every attempt, one per core, counters at the end |
| `top_core3_deadline` | small-cell | Deadlines just met and just missed on each core, from an idle reference job, then unreachable deadlines while both job slots of all three cores are taken |
| `top_core3_llr_error` | small-cell | Memory errors on LLR fetches while all three cores are busy, one owner per core with sharers and later jobs in read-ahead |
| `top_core3_cpl_full` | small-cell | Completion ring full while three cores raise done in one cycle (`donemeet 3`): anchor jobs hold core 0, segmented jobs fill cores 1 and 2, and a chain of short jobs is moved one cycle per round, in two walks at a memory latency of 6 and 7 cycles |
| `top_core3_reset` | small-cell | Eight resets while all three cores decode, each with a register access in the first cycle after it |
| `top_core3_writer_order`, `top_writer_order_handset` | small-cell, handset | 900 short decodes (UCI A = 12, E = 32 in the small-cell build, DCI A = 12, E = 64 in the handset build, L = 8) posted three per round over rings 0 to 2 for 300 rounds, an encode on ring 3 every fourth round and a job rejected with DEADLINE at pool entry every sixteenth. The write channels have 95 % gaps, so the writer is slower than the cores, and they are held for 3,000, 5,000, 2,500, 6,000 and 4,000 cycles, the second and the last with B held as well. Every record and completion entry is checked against the order rule and the two wait bounds. Rings 0 and 2 fill the shared pool entries and the encodes hold the two entries of ring 3, so the room cycle of a reject lies up to 3,865 cycles (small-cell) and 758 cycles (handset) after its last descriptor beat (seed 1) |
| `top_core3_writer_order_reject_ring` | small-cell | The same with the decodes on rings 0 and 2 only and the rejects alone on ring 1, so no reject waits for room and every reject window is 54 cycles wide (seed 1) |

The handset build has no decode code with N = 32, because a DCI payload of
12 bits already gives K = 36. DR-8 is therefore run at N = 64 in that
build.

The scenarios with known payload bits are written by `gen_known.py` and
listed in the following table. PBCH decodes exist only in the handset
build, and UCI decodes only in the small-cell and L=16 builds, so each
case runs on the job types of its build.

| Test | Build | Scenario |
|---|---|---|
| `top_known_pbch` | handset | Three py3gpp BCH codewords (random MIB, SFN, half-frame bit and cell ID), each received as three SS blocks at -12 dB and accumulated in a tag of its own. Every generation is decoded at L = 8 and 2 with a zero mask, with the SFN and half-frame bits known and with every bit but the SSB index known, and for the first codeword (half-frame bit 1) with a_0 = 1 known alone. The blocks are drawn until the model fails the zero-mask decode and passes the SFN mask on the third generation |
| `top_known_pbch_smallcell`, `_l16` | small-cell, L=16 | The same combining with model UCI codewords (A = 40, E = 160) at -7.5 dB, with a_0 to a_23, a_0 to a_31 and a_0 = 1 known. Then py3gpp BCH payloads encoded by the block with words 10 and 11 set |
| `top_known_fields`, `_smallcell`, `_l16` | all | a_0 = 1 known alone on PBCH and DCI (handset) or UCI, short, long and segmented (others), at L = 1, 2, 8 and the build's limit. Every payload bit known, and a_(A-1) alone. Value bits set outside the mask. In the small-cell and L=16 builds, A = 12 to 19 with PC bits at two E each with random and full masks, and segmented UCI with A of 360, 361, 401, 500 and 1,013, with a_0 and a_31 known and with all 32. Masks with a bit at or above A (INVALID), and encode jobs with words 10 and 11 nonzero |
| `top_known_adapt`, `_smallcell`, `_l16` | all | Adaptive jobs with random masks for L = 8 with L_1 = 1 and 3, L = 4 with L_1 = 1 (and L = 16 with L_1 = 1 and 5 in the L=16 build) on two codes, ending at every attempt, and failing every attempt. PBCH with the SFN and half-frame bits known passing at attempt 2 (handset), segmented UCI with a_0 to a_31 known (others) |
| `top_known_wrong`, `_smallcell`, `_l16` | all | Wrong known values (design review SR-KB-5): 1, 2 and 5 values inverted under a random mask, and every value inverted (under the full mask where A is at least 32), at 8 dB and 1 dB, on DCI and PBCH (handset) or short, PC, long and segmented UCI (others). Status and mismatch counts against the model. All-zero LLRs with every payload bit up to a_31 known, valued 1 (a count of 32, or A below it) and 0 (a count of 0), because alpha = 0 has the hard decision 0. a_0 = 1 known on a PBCH payload with a_0 = 0, and a_31 wrong in a segmented job with a filler bit |
| `top_known_sweep`, `_smallcell`, `_l16` | all | Six random codes at every decode N of the build with random masks, list sizes, SNR and LLR shift, two in five of them with one or three wrong values |
| `top_known_pdcch48`, `top_known_pdcch48_spc` | handset | The 48-candidate blind search of DR-9 with every candidate and PBCH job at the worst mask of its code (SPC off, and on), known values taken from the payload of the format on each CORESET. The candidates must be reported within 48,000 cycles of the last LLR |
| `top_known_n1024_smallcell`, `_l16` | small-cell, L=16 | The rate-1/2 N = 1,024 decode (A = 501, E = 1,024) with the worst mask, SPC off and on, at L = 8 (and 16 in the L=16 build), each within 3,500 cycles |

## 5. Generation rules

The worst mask of a code is the mask of a_0 to a_31 with the largest D. It
comes from the model's search (`gwmodel.known`), which the generator
checks by building the code with that mask and with 64 random masks, none
of which may give a larger D. A frame for the combining scenarios is kept
only when the model fails the zero-mask decode of the accumulated blocks
and passes the known-bit decode with the sent payload, and the number of
draws is written into the scenario as a comment. The py3gpp BCH codewords
are decoded by the model on clean LLRs, and the payload must re-encode to
the same codeword and carry the half-frame bit at a_0. The known values are
then taken from that payload, which is the CRC input after the payload
interleaving and scrambling.

The placement and utilization scenarios of three cores are written by
`gen_place.py`, which registers them with `gen_scenarios.py`. Their expected
cores come from the placement rule of the specification, applied by the
schedule model (`gwmodel.schedule`) to the jobs as posted. The model times
each job with D from the cost table, a start at least 8 cycles after
admission and 4 cycles after the previous predicted finish on the core.
The front end cannot be seen at the ports, so the model assumes the times
in the following table, which follow the rates of the architecture plan.

| Step | Assumed time (cycles) |
|---|---|
| First descriptor in the pool | memory latency + 8, then one every 8 |
| Rate recovery, one job at a time | max(N/8, E/16) + 4, plus the memory latency when the unit was idle |
| Construction, one job at a time, beside recovery | N/8 + log2 N + 16 |
| Job slot and half free again | 16 after the finish |
| Completion entry written, after the traceback of K decisions | K + 220 after the finish |

The generator runs the model again with every time halved, doubled and
tripled and with a memory latency of 40 cycles, and it refuses a scenario
whose cores or rejections change over these runs. Only placements that
follow from the rule, not from the front-end timing, are therefore
checked. The utilization and slot figures are those of the nominal times.

The interface specification (section 5.4) defines the ready cycles on
signals inside `gw_top`, and it gives no latency from a port event to them.
The lags of the writer order check are therefore upper bounds assumed by
the model, listed in the following table.

| Source | Anchor | Lag (cycles) |
|---|---|---|
| Core | Actual finish | 1 to 2 N + 200 |
| Encoder | Last coded-bit response | 1 to 16 |
| Reject queue | Last beat of the descriptor fetch | 1 to 64 |

Two rules of the tag generations need more than a comparison with the
model. A job that waits for generation g+1 is a reader from the cycle in
which g+1 is complete, so segment g+2 may start only after the last LLR
beat that the job's recovery reads (`after`). A job that arrives while the
next segment may already be writing its tag can end in two ways, and which
one is allowed depends on the order of two events. LLR_TAG is allowed only
when the segment's first beat was taken no later than the cycle in which
RING_CONS showed the job in the pool, and a decode only when that beat was
taken after the job's descriptor arrived. A decode must match the model on
the data of the generation the job named.

The race between a new reader and a first beat is decided inside the block
(interface specification, section 6.3): a segment decided no later than
the cycle after the job enters the pool goes ahead and the job gets
LLR_TAG, and a later one waits for the job's recovery. The pool entry
cycle is not visible at the ports, so `top_tim_stream_reader_race` sweeps
the offer past the descriptor's arrival one cycle at a time. It checks each
round against the outcome it had and checks that the outcomes change once,
from LLR_TAG to decodes, as the offer moves later. Before each round the
tag's previous segment must have every response and its generation must
show in TAG_STATE, so that no round is held by the writes of the one
before.

A pair of the gating tests needs two jobs on one core, one after the
other. A job posted alone on an idle block is placed on core 0
(interface specification, section 6.4), and a job whose LLRs match the
recovered half of a running job joins that half and runs on its core.
The first job of every pair must end with every slot finite and with
a nonzero metric in at least one of slots 1 and above, which the
generator checks on the model's list, so that the second job starts on
slots that hold a finished list.

The replay passes of `top_gate_replay` must be alike cycle for cycle,
except in CTRL bit 5 and in the job ids. Each pass therefore begins with
a reset, restarts the timer at one start value and the testbench's random
numbers at one seed in the same cycle, and posts the same descriptors,
LLRs and result addresses, drawn again from one generator seed. The
memory and register port settings outlast a reset and are given again
before it. The seed restarts the random choices of the memory model, the
stream source and the register driver as well, because Verilator draws
`$urandom` from one generator per thread. A simulator with a generator
per process would make the passes differ and fail the test. A job without
a record fails `same`, so a pass that loses a job cannot pass.

CTRL bits 1 to 4 apply to jobs constructed after the write (interface
specification, section 4.3), and construction is not visible at the
ports. A job that may be constructed on either side of a write is
therefore given one `alt` per setting it may see, and for a segmented UCI
job one per pair of settings, because each segment is constructed on its
own. A job posted after the write's response has none. Every record still
has to match one setting exactly, with the predicted finish equal to the
actual one.
