==========================================
Guwahati-SCL Polar Codec: Architecture
==========================================

1. Block design
===============

The block is built around identical decoder cores, two in the handset and
L=16 builds and three in the small-cell build (section 11). Everything else
exists to keep them busy on jobs whose decode time is known before they
start. A job is admitted to a core only after its recovered LLRs sit in
that core's own buffer and its code tables sit in one of the core's job
slots, so a decode never waits on memory and its cycle count is a function
of the code alone. The scheduler computes that count, adds it to the
predicted start and rejects the job if the result is past the deadline.

The following figure shows the units and the main data paths.

::

   LLR stream --> gw_intake ----------+                 +--> gw_core 0 --+
                    (tags, combining) |                 |   (scl, path,  |
                                      v                 |    select)     |
   host memory <==> gw_host arbiter <==> gw_recovery ---+--> gw_core 1 --+--> gw_result --> host memory
                    (rings, regs)     |                 |                |   (records,
                         |            |   gw_construct -+--> gw_core 2 --+    completions,
                         v            |                 |   (small-cell) |    interrupt)
                     gw_sched --------+                 +--> gw_enc -----+
                    (pool, halves,
                     prediction)

The ten units and their functions are listed in the following table. Each
unit is a directory under rtl/ with its own tests.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Function
   * - Registers and host ports
     - gw_host
     - AXI4-Lite register file, four descriptor rings and their fetch
       engine, memory-port arbiter, status and error registers
   * - Exact-time scheduler
     - gw_sched
     - Pending pool, tag eligibility, selection, recovery sharing, core
       and buffer allocation, cycle prediction, deadline admission
   * - LLR intake and soft combiner
     - gw_intake
     - Stream to memory by tag, overwrite or saturating accumulate, tag
       generations and reader hold
   * - Rate recovery
     - gw_recovery
     - LLR fetch, channel deinterleaving, circular-buffer de-mapping,
       repetition combining, puncture and shortening fill, sub-block
       deinterleaving, writes into a core buffer half
   * - Frozen-set and node-schedule generator
     - gw_construct
     - N and rate-matching mode, frozen and PC sets, node-type map,
       information table with CRC columns, decode cycle count
   * - SCL datapath
     - gw_scl
     - 64 F/G lanes for each of LMAX paths, LLR memories and pointers,
       partial sums, node units, tree walker
   * - Path manager
     - gw_path
     - Candidate metrics, sorter of 2 LMAX candidates to LMAX,
       normalization, survivor map, PC registers, path memory
   * - CRC and selection
     - gw_select
     - Per-path CRC syndromes, RNTI check, best-path choice, reliability
       figure, traceback
   * - Encoder and rate matcher
     - gw_enc
     - CRC attach with RNTI mask, input interleaver, PC bits,
       segmentation, polar transform, sub-block interleaver, bit
       selection, channel interleaver
   * - Result writer and interrupts
     - gw_result
     - Result records, payloads, completion ring, interrupt causes and
       coalescing

A decoder core (gw_core) contains one gw_scl, one gw_path and one
gw_select. Shared types live in gw_pkg and the build values in gw_cfg_pkg,
of which each build compiles its own copy. Memories are instantiated through
gw_ram_1p and gw_ram_1r1w, and the reset passes through gw_rst_sync.

2. Job flow
===========

A decode job moves through the following steps. Every hand-off between
units is a valid/ready interface, and nothing after admission can stall.

1. The fetch engine copies a descriptor from one of four rings into the
   16-entry pending pool, where each ring is guaranteed two entries.
2. The job becomes eligible when its LLR tag reaches the generation it
   names. Among eligible jobs the scheduler picks by ring priority, then
   deadline, then age, in one parallel comparison.
3. The recovery key decides whether the job shares a buffer half that is
   already loading or full on some core. Otherwise the placement rule of
   section 11.2 picks a core with a free job slot and a free half, and rate
   recovery fills the half.
4. Code construction fills a free job slot of that core and returns the
   decode cycle count.
5. With the half full, the slot built and a result slot reserved, the
   scheduler predicts start and finish and either admits the job or rejects
   it with DEADLINE.
6. The core starts on the predicted cycle and ends selection on the
   predicted finish cycle. The traceback runs from the job's own path-memory
   bank while the next job decodes in the other bank, and the result writer
   writes the record, the payload and the completion entry.

Segmented UCI jobs become two decode jobs that are admitted together and
merged into one record. Encode jobs take the same rings and pool. The
encoder fetches the whole payload before admission, so its compute time
also depends on the parameters alone.

3. Decoder core
===============

3.1 Walk and node operations
----------------------------

The walker reads the job's node map and visits the tree in SC order. F and
G run on 64 lanes per path. Their operands come from the channel buffer
(stage n), from single-port SRAM (stages 7 to n - 1) or from registers
(stages 0 to 6), and an operation is charged the read latency of the
storage it reads. Rate-0, Rate-1, repetition and single-parity-check (SPC)
nodes of at most 64 leaves are handled as single node operations. Larger
special nodes are walked, which gives the same list because their halves
are special nodes again. Node operations use the hardware-friendly metric,
and each fork ranks 2 LMAX candidates in a sorter that compares all pairs
and then selects by rank, so forks repeat every 3 cycles (every 4 in the
L=16 build, section 8).

An SPC node of m leaves (m = 4 to 64) is decided in the code-bit domain on
the node LLRs of each path's ancestor at node entry, which a fork shares
through a per-slot page pointer as in a Rate-1 node. Its four entry cycles
reduce the m magnitudes of every path in a four-to-one minimum tree per
cycle, so the parity position p and abs(alpha_p) are registered after the
third cycle, and the fourth charges the parity flip. Each of the m - 1 forks
then decides one code bit j other than p. The cycle before its survivor
map forms, for every slot as a parent, the penalties of the next fork for
both bits a child can take, so the survivor cycle only selects them and
the fork loop is not lengthened at either fork period. The code bits go to the partial sums at the last survivor
map, and the path memory stores x and writes u = x G_m on its way out.

3.2 Slots and pointers
----------------------

The core always holds LMAX path slots, each index exactly once. The survivor
map of a fork names the parent and the decided bit of every slot, and every
per-path state holder applies it in the same cycle. LLR pages follow
copy-on-write: a fork copies pointers, not vectors, and a slot writes only
its own pages. Because all slots write a stage in the same cycles, no page
that a live slot still needs is overwritten. In simulation every page is
tagged with the node it holds and every read is checked against it.

One stage-memory word holds the same row of all LMAX slot pages (64 LLRs
each, 4,096 bits at LMAX = 8), so every F or G output row is one whole-word write and
no write mask is needed, and a crossbar per slot after the read picks the
slot's page. An F or G reads one lower and one upper row per cycle, so
lower rows sit in one memory and upper rows in the other, with stage k at
address 2^(k-7) plus the row.

In the handset build the largest memory stage has two rows per half. Its
reads are over before the first output row leaves the two-cycle lane
pipeline, and the next operation starts after the last write, so a read
and a write never meet in one single-port memory. All stages therefore
share one pair of memories, 4 rows deep, tiled from 32 fakeram7_64x256
macros. Reading two 4,096-bit rows per cycle needs 32 macros of 256 bits in
any organization, so no arrangement uses less macro area. Where the
largest stage has four or more rows per half (small-cell and layout
builds), reads overlap the first writes, and the memories are split by
stage parity as well, so the stage being read and the stage being written
are never in one macro (64 macros in the small-cell build).

3.3 Partial sums, PC, CRC and path memory
-----------------------------------------

Partial sums of the left children on the current branch are held per slot
and copied with the survivor map. Each slot has a 5-bit PC register, a CRC
syndrome and a metric. The syndrome is updated with one column of the job's
information table per decided bit, which makes the downlink input
interleaver and the uplink natural order look the same to the core. Fork k
of an SPC node reads the fixed entries of code bits k and k + 1. A slot adds
the column of its decided bit, picks up the column of its parity position
when k or k + 1 equals p, and adds it at the last fork when x_p is 1. A
known leaf (section 12) updates the syndrome and the PC register as a
decided bit does. The path memory has one row per decision node and per
known leaf, and two banks, one per job slot.
Traceback reads the finished job's bank in reverse after selection.

4. Front end and code construction
==================================

The intake writes each stream segment to the tag's buffer, or adds it to
the old contents, and advances the tag's generation when every write has
been acknowledged. It holds a new segment at its first beat while any pool
job still needs the current data. The first beat is decided on its own tag
from registered state in the cycle it is offered, and TREADY, a flop,
rises in the next cycle, so every segment costs one cycle. The reader
counts and the tag state are registered where they enter the intake and
the scheduler, and the intake keeps a tag closed for three cycles after
its writes finish, until the counts have caught up. Rate recovery reads E LLRs in bursts
with several reads outstanding, at a budget of 8 LLRs per cycle, which is its
guaranteed share of the read channel when the intake also reads. It undoes
the channel interleaver, the circular buffer and the sub-block interleaver
and writes 8-LLR groups into the core buffer half. It takes up to one read
beat (16 LLRs) per cycle, as far as the 64 staging banks allow, and with the
channel deinterleaver a take can run on from one column of the interleaver
triangle into the next. Up to four jobs wait behind the one that loads, and
the reads of each are issued as soon as the reads of the one before it are
out, so the read latency is hidden behind short jobs and a job starts in the
cycle after the last chunk of the one before. Three sets of staging banks
are used in turn, one filling and two waiting for or in their write-out.
Every code is written out in one pass of N/8 cycles, also below N = 256,
where the sub-block pattern puts the eight code bits of each output group in
eight different banks. A set starts its write-out in the cycle of its last
fill write and takes the next job from the cycle of its last read, so
write-outs follow each other without a gap. Construction streams the
stored reliability sequence for the job's N at 8 entries per cycle, applies
the pre-frozen set, marks information and PC positions, classifies the
tree bottom-up one stage per cycle while summing the cost table, and writes
the node map, the information table and the parameters.

5. Memories
===========

The following table gives the memories per core in the small-cell build.
With GW_MACROS defined (synthesis and layout), a single-port array above the
build's MACRO_MIN_BITS (4,096 bits in the handset and small-cell builds)
is tiled from fakeram7 macros, and a one-read one-write array becomes
fakeregfile macros where they take less than half the area of flops.
Smaller arrays become flops.

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Size
   * - Recovered LLR buffer
     - 2 halves, paired rows of 128 LLRs
     - 2 x 1024 x 6 bits
   * - Stage LLR SRAM
     - 2 parities x 2 banks, word = 8 slots x 64 LLRs
     - 7 rows x 8 slots x 128 x 8 bits
   * - Small-stage registers
     - per slot, stages 0 to 6
     - 8 x 127 x 8 bits
   * - Node map
     - 2 job slots, 3 bits per tree node
     - 2 x 2047 x 3 bits
   * - Information table
     - 2 job slots, one 40-bit entry per decided bit
     - 2 x 1024 x 40 bits
   * - Path memory
     - 2 banks, one row per decision node
     - unit design

6. Budgets
==========

The decode cycle count follows the cost table of the interface
specification, section 3.8. The architecture plan estimated about 1,000
cycles for N = 512 with K = 164 at L = 8 and about 2,400 for N = 1,024 with
K = 512, against the targets of 48 decodes on two cores in 48,000 cycles
(handset) and 3,500 cycles for the N = 1,024 rate-1/2 decode (small-cell).
Measured figures are given in the README with the make target that
produced them.

Rate recovery is budgeted at 8 LLRs per cycle. The following table gives the
rates measured by the recovery rate tests (``make test
TESTS=recovery_rate``), runs of four equal jobs with an 8-cycle memory
latency and no stalls, taken over the last three jobs of each run. A job
counts the larger of E and N, because it reads E LLRs and writes N, and the
core buffer takes one 8-LLR group per cycle. The downlink rows are the same
in both builds (N = 512 in place of 1,024 in the handset build). The uplink
rows use the channel deinterleaver (small-cell build). A rate above 8 holds
only while the intake leaves the read channel to recovery.

.. list-table::
   :header-rows: 1

   * - Mode
     - Cycles per job
     - LLRs per cycle
   * - Downlink, N = 1,024 or 256, E = 8,192
     - 512 to 513
     - 16.0
   * - Downlink, N = 1,024, E = 1,024
     - 128
     - 8.0
   * - Downlink, N = 512, E = 864
     - 64
     - 13.5
   * - Downlink, N = 256, E = 256
     - 32
     - 8.0
   * - Downlink, N = 512, E = 400 punctured or E = 480 shortened
     - 64
     - 8.0
   * - Uplink, N = 1,024 or 256, E = 8,192
     - 591
     - 13.9
   * - Uplink, N = 1,024, E = 1,024
     - 128
     - 8.0
   * - Uplink, N = 512, E = 864
     - 64
     - 13.5
   * - Uplink, N = 256, E = 256
     - 32
     - 8.0
   * - Uplink, N = 512, E = 400 punctured or E = 480 shortened
     - 64
     - 8.0
   * - N = 32, E = 32, both directions
     - 4
     - 8.0
   * - N = 64, E = 54 punctured, both directions
     - 8
     - 8.0
   * - N = 128, E = 108 shortened, both directions
     - 16
     - 8.0
   * - Uplink, N = 32, E = 34
     - 4
     - 8.5
   * - Uplink, N = 32, E = 67
     - 6
     - 11.2
   * - Uplink, N = 64, E = 67
     - 8
     - 8.4
   * - Uplink, N = 64, E = 95
     - 8
     - 11.9

With the channel deinterleaver and repetition at N = 32 or 64, a column of
the interleaver triangle spans more than N circular-buffer positions, so
lanes of one take fold onto one position. A merge stage (gw_recovery_merge)
sums the lanes of a take that share a position, in lane order and with the
saturation of the fold, before the staging write, and the staging has 64
banks, so up to N = 64 a take never stops on a bank. Above N = 64 a take
still stops at the first lane whose bank is taken, because comparing whole
positions there would lengthen the take path. Two cases stay below the
budget (``recovery_rate_uplink_sweep_smallcell``, a known issue). At
N = 32 with E of 37 to 39 a take spans at most two columns, so these jobs
need five takes against four write-out cycles and reach 7.4 to 7.8 LLRs per
cycle. At N = 32 and E = 34 a job whose LLRs start at byte 15 of a beat
gets a first take of one LLR and reaches 7.85.

7. Unit boundaries
==================

The block is signed off by synthesis timing per unit, and gw_top is timed
with `gw_core`, `gw_enc` and `gw_sched` replaced by Liberty models of their
netlists (``make synth-top``). For such a run
to close, a signal that leaves a unit is driven by a flop or by a few gates
after flops. The memory port, the result port and the recovered LLR writes
are cut as follows.

.. list-table::
   :header-rows: 1

   * - Boundary
     - Cut
     - Added latency
   * - Requester AR, AW and W requests into the arbiter of gw_host
     - Two-entry register slice per requester and channel, whose ready is a flop
     - 1 cycle per request
   * - Job records from gw_sched into gw_result
     - Register stage that takes a record in every cycle. Rejects
       leave gw_sched only against a credit for gw_result's reject queue,
       which is returned from a flop
     - 1 cycle per record
   * - Recovered LLR group writes from gw_recovery into the cores
     - One write register per core, loaded only by that core's writes, so no
       pre-placement net drives the inputs of more than one core
     - None
   * - Recovered LLR group writes and construction slot writes at the
       boundary of each core in gw_top
     - One register stage per core on every input from the front end
       (section 11.3)
     - None, inside the admission latency
   * - Core start from gw_sched into gw_core
     - The start and its job are registered where they enter gw_core, and
       the scheduler's start queue launches them one cycle ahead of the
       start cycle
     - None

The start register was added with the attempt unit of section 9, whose
restart merge pushed the start port path of the L=16 core below zero in
its own synthesis, because the start drives the enables of most of the
datapath. Neither added latency is part of a timed decode or encode. Memory requests come
before admission or after the finish, and gw_result takes the finish cycle
from the core's done pulse, not from the job record.

8. The L=16 build
=================

The L=16 build is the small-cell build with LMAX = 16 and two cores. It
uses the same units as the other builds, and every unit takes its slot
count from LMAX, so no unit is copied for it. The handset and small-cell builds keep
LMAX = 8 and their cost tables.

The following table gives what grows with the list size limit in one core.

.. list-table::
   :header-rows: 1

   * - Item
     - LMAX = 8
     - LMAX = 16
     - Growth
   * - Path slots and F/G lanes
     - 8 x 64 = 512
     - 16 x 64 = 1,024
     - L
   * - Slot index, survivor-map parent, Rate-1 and SPC ancestor pointer
     - 3 bits
     - 4 bits
     - log2 L
   * - Candidates per fork, compared pairs
     - 16, 120
     - 32, 496
     - L squared
   * - Stage SRAM word
     - 4,096 bits
     - 8,192 bits
     - L
   * - Per-slot page crossbars, small-stage registers, partial-sum copies
     - 8 slots
     - 16 slots
     - L to L squared
   * - Path-memory row, CRC syndromes, PC registers
     - 8 slots
     - 16 slots
     - L

Most of the added area is in gw_scl, whose page crossbars and partial-sum
copies grow faster than L. Selection checks 16 syndromes and takes its
reliability gap over the 15 other slots. Traceback changes only in its row
width.

A fork is a recurrence, so its period is charged once per information bit.
At L = 16 the sorter takes 32 candidates, and the all-pairs comparison no
longer fits in one cycle with the rank count. The path manager registers
the comparison matrix (its upper triangle) before the rank count, which
makes the fork pipeline 4 cycles long. A fork event issued in cycle t gives
its survivor map in cycle t + C_fork - 1. Every per-path state holder
applies the map at the end of that cycle, and the next event of any kind
may be issued in cycle t + C_fork. At C_fork = 3 this is the timing of the
L=8 builds. The period is a build constant of the cost table (interface
specification, section 3.8), and the sorter refuses to elaborate LMAX = 16
with any other period. A longer period would cost one more cycle per
information bit again, which at N = 1,024 and K = 512 leaves little room
under the 3,500-cycle budget at a period of 5 and none at 6.

The following table gives the fork-dependent entries of the cost table per
build.

.. list-table::
   :header-rows: 1

   * - Entry
     - Handset, small-cell, layout
     - L=16
   * - Information leaf
     - 3
     - 4
   * - Repetition shortcut
     - 5
     - 6
   * - Rate-1 shortcut of m leaves
     - 3 m + 1
     - 4 m + 1
   * - SPC shortcut of m leaves
     - 3 m + 1
     - 4 m
   * - N = 1,024 rate-1/2 UCI decode (A = 501, E = 1,024), model
     - 2,105 (2,010 with SPC)
     - 2,617 (2,522 with SPC)

The cost does not depend on L, so jobs with L of 8 or less also take the
longer time in the L=16 build, and both must stay within the 3,500 cycles of
the small-cell latency target.

The architecture plan estimated the L=16 gw_core at twice the area of the
L=8 core or more, with a synthesis run that grows with it. A split for
synthesis would follow boundaries that the fork loop does not cross, such
as the lane datapath of gw_scl in lane groups. gw_scl and gw_path are not
split apart, because the registered unit outputs of section 7 would then
sit inside the fork loop and add fork cycles. No split was needed,
because the L=16 gw_core synthesized in one run at a peak of 5.94 GB,
about twice the 2.77 GB of the small-cell core. The routed layout stays
the reduced layout build, so the 32-to-16 sorter is timed before placement
only.

9. Adaptive list size
=====================

A decode job can ask for adaptive list size. It then runs as a series of
attempts on the same core, the first at a small list size and each next one
at twice the list size of the one before, never above the job's L. The job
stops at the first attempt in which a slot passes its CRC check (section
3.7 of the interface specification), or after the attempt at L. At high SNR
most jobs end after the first attempt, so the slots beyond the first
attempt's list size are idle for most of the decode, which the gating of
idle path lanes can use later.

The descriptor gives the first list size in word 0, bits [31:28]. Value 0
means a fixed list size, so a release 1.2 descriptor keeps its meaning. A
value of 1 to 15 must be less than L, and any other value gives status
INVALID. The attempts of a job with first list size L_1 and list size L use

  L_1, min(2 L_1, L), min(4 L_1, L), ... up to and including L,

which is a attempts in all. The following table gives a for the common
settings.

.. list-table::
   :header-rows: 1

   * - First list size
     - L = 2
     - L = 4
     - L = 8
     - L = 16
   * - 1
     - 2
     - 3
     - 4
     - 5
   * - 2
     - --
     - 2
     - 3
     - 4
   * - 4
     - --
     - --
     - 2
     - 3

9.1 Timing
----------

The decode cycle count D of section 3.8 does not depend on L, so every
attempt takes D cycles. The next attempt starts 4 cycles after the end of
selection of a failed attempt, which is the turnaround between two jobs on
a core. The worst-case decode time is

  D_w = a D + 4 (a - 1),

and the scheduler predicts and admits with D_w in place of D. A job whose
first passing attempt is attempt k finishes at

  F_k = S + k D + 4 (k - 1),

which is exact and known from the data, so the testbench checks the actual
finish against F_k and never against a range. The record reports the
predicted finish S + D_w, the actual finish and the list size of the last
attempt, from which k follows.

Two admission rules keep the early finish useful and the worst case from
costing jobs that a fixed list would run. While the last job admitted on a
core is an unfinished adaptive job, the next job for that core is held. The
hold ends at that job's done, or when admitting would give S = F + 4 with F
its predicted finish, so a held job never starts later than without the
hold and after an early finish starts about 9 cycles after it. A job whose
S + D_w misses its deadline while S + D meets it runs as a fixed-list job
with one attempt at L.

9.2 Decoder core
----------------

A small attempt unit (gw_core_attempt) in gw_core holds the job's first and
final list size and the list size of the running attempt. The scheduler
starts the job once, as today. At the end of selection of an attempt,
gw_select reports whether a slot passed. A passing attempt, or the attempt
at L, ends the job as today: done to the scheduler, traceback and result.
A failed attempt below L ends without traceback and result, and the attempt
unit starts the next attempt 4 cycles later with the same job slot and the
same recovered LLR half at the doubled list size. The restart reaches the
SCL datapath, the path manager and selection on the same start and job
signals as a job start, so no unit other than the attempt unit and
gw_select knows about attempts.

The scheduler never starts a job on a core while the attempt unit holds
one, from its start to 4 cycles after its last done, because the next job's
S is at least the predicted finish plus 4 while a job is unfinished. The
attempt unit asserts this, and a restart therefore never meets a scheduler
start.

9.3 Scheduler and result
------------------------

Admission takes the attempt count from the descriptor and D from code
construction, and forms D_w with shifts and adds (a is at most 5). A
segmented UCI job uses the same first list size for both segments, each
segment with its own D_w. The result record gains the list size of the last
attempt (word 3, bits [24:20], and word 6, bits [24:20], for segment 2).
Word 5 keeps D of one attempt.

9.4 Verification and closure
----------------------------

The model decodes attempt by attempt with the fixed-point SCL and gives the
last list size, the result and F_k. The tests cover the first attempt
passing, each later attempt passing, every attempt failing (CRC_FAIL from
the attempt at L), DCI with several RNTI entries, segmented UCI with the
two segments ending at different attempts, a job whose deadline lies
between S + D and S + D_w, back-to-back jobs behind an early finish on the
same core, reset during a failed attempt and during the restart gap, and
INVALID first list sizes. The attempt unit's sequencing is proven with
SymbiYosys. make bler measures the adaptive decoder against fixed-list
CA-SCL at L and reports the mean number of attempts and the false-pass
rate on noise. The design review of this section is kept as rows SR-ADL-1
to SR-ADL-9 of the design review.

10. Gating of idle path lanes
=============================

Most flops of a decoder core sit in its LMAX path slots, and many of them
have no work in a given cycle. Each per-slot register bank of gw_scl,
gw_path and gw_select is therefore clocked through a clock gate of its own
slot, and the crossbar operand registers of gw_scl through one gate per
group of 8 lanes within a slot. A slot at or above the list size of the
running attempt gets no clock for the whole attempt, and a core without a
decode gets none in any slot. Inside a live slot, a bank gets its clock only
in the cycles in which it is written. Gating moves no operation by a cycle,
so the cost tables, the decode times and the finish cycles are those of
release 1.3.

10.1 Gates and enables
----------------------

Clock gates are instances of ``gw_clk_gate``. In the synthesis and layout
flows it is the module OPENROAD_CLKGATE of the platform, which maps to the
integrated clock gate ICGx1_ASAP7_75t_R. In simulation it is a latch that
is open while the clock is low, followed by an AND, and in the proofs it is
transparent. Its latch is the one intended latch of the design, and the
elaboration check waives it by its source.

Every gated bank keeps its data enables inside its ``always_ff``. Each data
enable already contains the slot term (slot below the list size of the
attempt, from a register loaded at the start), and the gate enable of the
bank is the OR of exactly those data enables. A gated bank therefore never
misses a write, an idle slot is never written, and with its clock forced on
a bank holds exactly as when it is gated. Every enable is formed from
registers (the start, the registered list size, the executor's operation and
count, the survivor-map valid of the sorter output), so it meets the setup
of the gate's latch and adds no cycle.

The following table lists the gates of one slot in the handset build.

.. list-table::
   :header-rows: 1

   * - Unit
     - Bank
     - Gates
     - Bits each
     - Data enables
   * - gw_scl
     - Page pointers
     - 1
     - 27
     - Survivor-map copy, own-stage write of an F or G
   * - gw_scl
     - Crossbar operands and partial-sum row
     - 8 (8-lane groups)
     - 136
     - F or G from a memory or the channel buffer, lane group inside the
       operation width
   * - gw_scl
     - Node LLR copy
     - 1
     - 512
     - Register-stage write
   * - gw_scl
     - Stage registers
     - 5
     - 56 (stages 0 to 2), 64, 128, 256, 512
     - Write of that stage
   * - gw_scl_psum
     - Partial sums
     - 1
     - 511
     - Survivor-map copy, node completion
   * - gw_scl_node
     - Rate-0 and repetition sums, Rate-1 bits, fork penalties
     - 3
     - 96, 64, 35
     - Sum load, Rate-1 step, fork staging
   * - gw_scl_spc
     - SPC minimum tree, path state, window, fork staging
     - 4
     - 225, 72, 118, 93
     - Tree cycles, SPC entry and step, fork middle cycle
   * - gw_path
     - Metric, infinite flag, PC register, mismatch count, decision-node state
     - 1
     - 92
     - Start (every slot), survivor map, non-fork step, known leaf
   * - gw_path
     - Node code bits
     - 1
     - 64
     - End of a decision node
   * - gw_select
     - CRC syndrome and SPC parity column
     - 1
     - 48 (22 with the 11-bit CRC)
     - Start (every slot), survivor map, known leaf of value 1

One handset slot has 26 gates over 4,061 bits, so a handset core has 208
gates over 32,488 bits. The recovered-LLR buffer, the path memory, the
sorter and the selection pipeline are shared by all slots and are not gated
by slot.

The f/g lane inputs of an idle slot, of a lane group above the operation
width and of every lane in a cycle without F or G are forced to zero by
the AND-OR select that replaces the source multiplexer in front of the
lanes, so the lane adders do not toggle. The stage memories keep one array
per memory. gw_ram_1p splits the word into column groups of whole 256-bit
macro columns (one slot of 512 bits each at 64 lanes, one group holding both
slots in the layout build), and a group whose slots are idle gets no chip
enable. The group enables are registers decided one cycle ahead, like the
other memory enables.

CTRL bit 5 reaches every gate as a force input through one register at the
gw_core boundary, so it can change at any time without touching a data
enable.

10.2 Slot initialization
------------------------

A gated slot keeps the state of an earlier job or attempt. The start of a
job and every restart of an adaptive job therefore write all LMAX slots of
the state that the sorter, selection and traceback read: metric 0 and
finite in slot 0, infinite in the others, and every PC register and CRC
syndrome cleared. The gate enables of those banks include the start
itself, and the start is registered at the gw_core boundary, so the write
needs no register that the start loads. The sorter and selection keep
masking slots at or above the list size.

10.3 Checks
-----------

Every gated bank has an assertion that no data enable is set while its gate
enable is low, in SVA for Verilator and as an immediate assertion that
SymbiYosys proves by induction for gw_scl and its node units, gw_path and
gw_select. In simulation every per-slot bank carries, for every slot, the
attempt of its last write (a count of the unit's starts), and every read by
a live slot whose value is used must find the current attempt. The page
tags of section 3.2 carry the attempt as well. A slot whose bank is read
many cycles after its last write, such as the held stage registers of a
Rate-1 node, therefore passes, while a read of a bank that a lost write
left from an earlier attempt fails.

11. Three decoder cores
=======================

The small-cell build carries a third gw_core. Its work is many short UCI
jobs from many users, each with a deadline, and core time is what limits
it. NUM_CORES of gw_cfg_pkg is 3 in the small-cell build and 2 in the
handset and L=16 builds, and gw_top does not elaborate with a core count
other than 2 or 3. gw_core is the core of release 1.4, with the same layout
and netlists. The cost table, the decode times (2,105 cycles for the
rate-1/2 code of N = 1,024 at L = 8, 2,010 with SPC), the 3,500-cycle
bound and the error rates are therefore those of release 1.4.

11.1 Core numbers and arrays
----------------------------

The core number is CORE_W = 2 bits wide in every build. It travels with
the recovery requests and dones, the bindings of the scheduler and the
result jobs, and the record gives it in word 0 bits [15:14] (interface
specification, section 5.3). Every array over cores is sized by
NUM_CORES.

With three cores the core numbers no longer fill their field, so no logic
may form a core number at or above NUM_CORES. An index built as
{core, slot} or {core, half} is safe, because JOB_SLOTS and HALVES are 2.
An increment or wrap of a core number, a one-hot to index conversion or a
default branch must be written so that it never yields 3. The construction
targets follow the same rule (TGT_CORE0 to TGT_CORE2 are 0 to 2, TGT_ENC
is 3).

The following table gives the per-core resources of the top level at each
core count.

.. list-table::
   :header-rows: 1

   * - Resource
     - Two cores
     - Three cores
   * - Job slots in the scheduler
     - 4
     - 6
   * - Recovered-LLR halves
     - 4
     - 6
   * - Result contexts in gw_result
     - 4
     - 6
   * - Result slots and live records (RES_SLOTS)
     - 4
     - 8
   * - Busy counters
     - CNT_BUSY0, CNT_BUSY1 (CNT_BUSY2 reads 0)
     - CNT_BUSY0, CNT_BUSY1, CNT_BUSY2

11.2 Placement
--------------

A job that joins no half is placed over all job slots and halves by one
rule for two and three cores (interface specification, section 6.4). Only
cores with a free job slot and a free half are candidates. A core that is
free now comes first, then the cores without a bound job waiting, by the
predicted finish of their unfinished admitted job, and the cores with a
bound job waiting come last. Ties go to the lowest core number.

The rule compares only jobs that are admitted and have not finished. A
rule that kept the last predicted finish of every core compared finishes
that already lay in the past. A core with an old early finish and a bound
job waiting then looked best, and a job sent there started late and was
rejected (design review SR-CORE3-1). Compared modulo 2^32, such a stale
finish also changes its order with the absolute cycle count. No past time
enters the decision now, so placement does not depend on the absolute
cycle count.

Jobs posted together on an idle block go to different cores, so three
such jobs start on three cores. Joining a loading or full half with the
same recovery key stays within one core. Admission, the deadline check,
the admission order by ring, deadline and age, the adaptive admission hold
and the placement of segmented jobs are those of release 1.4.

11.3 Front-end boundary registers
---------------------------------

Each core's inputs from the front end (the recovered LLR group writes and
the construction slot writes) are registered at the core's boundary in
gw_top, because with three cores these nets fan out over a larger
floorplan. Both streams are complete before the job is admitted, and the
job starts no earlier than 8 cycles after its admission, so the added
cycle lies inside the admission latency.

No boundary stage is charged in the cost table. A stage on the start path
is absorbed by launching the start earlier inside the fixed admission
latency, as the core start register of section 7 already is. A stage on
the done path is absorbed by stamping the actual finish with its constant
delay taken off. A charged stage would be paid once per job but counted
once per attempt, so an adaptive job that ends in attempt k would finish
k - 1 cycles away from its record (design review SR-CORE3-2).

11.4 Result contexts and slots
------------------------------

gw_result holds one result context per job slot, six with three cores.
The result slots and live records (RES_DEPTH and RES_LIVE) both equal
RES_SLOTS, which is 4 with two cores and 8 with three, so every core can
hold one running and one admitted job, each with its reserved result slot
(design review SR-CORE3-4). The segment sources of a segmented record
carry 2-bit core numbers, because its two segments can run on any two of
the three cores.

11.5 Front-end budget
---------------------

One rate recovery unit, one code construction unit and one memory port feed
all three cores. The front end must keep every core at least 90 % busy on
60 short UCI jobs posted together (20 per core). A core's busy fraction is
taken from its first start to its last finish. Over 40 such jobs three
cores cannot reach 90 %, because the fill at the start and the drain at
the end of the run take too large a share of each core's time (design
review SR-CORE3-3). The budget is therefore stated for 60 jobs.

Where the front end falls short, the bottleneck is measured before it is
fixed. The candidates are the recovery rate and its read-ahead depth,
construction, the memory port and admission. Measured figures are given
in the README with the test that produced them.

11.6 Result order
-----------------

The result writer takes records oldest first, in the order of section 9 of
the interface specification. Every result context, the encoder context and
every entry of the reject queue is a source of its own, 11 with three
cores and 9 with two. gw_result_age keeps one bit per pair of sources that
is set when the lower-numbered source is the older one. A source that was
ready in the previous cycle is older than one that becomes ready now, and
sources that become ready together are ordered by number ({core, slot},
then the encoder, then the reject entries). The pick is the ready source
that no other ready source is older than. It is formed from the ready
vector in the same cycle as the fixed-order pick it replaces, so no record
is taken later than before, and the offer register and the writer are
unchanged. Under long memory back-pressure a steady flow of core results
held back the encoder's and the reject queue's records without limit under
the fixed order.

The reject queue is now a set of four entries rather than a FIFO. A reject
takes the lowest entry that was free at the start of the cycle, and the age
bits keep the entries in arrival order. Rejects enter one per cycle, so
they never tie among themselves. The credit for an entry still returns in
the cycle after the writer takes its record.

The following table lists the registers of the age order at three cores.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Content
   * - present_q
     - 11
     - Source ready in the previous cycle
   * - lower_first_q
     - 55
     - Lower source older, one bit per pair
   * - rej_valid_q
     - 4
     - Reject entry holds a record
   * - rej_job_q
     - 4 job records
     - Reject entries

A source that becomes ready is younger than every source that is already
ready, so only older sources are taken ahead of it, each at most once. The
record that the writer holds at that moment counts as well. It belongs to
one of those older sources, except for a reject whose entry was freed when
the writer took it and has been filled again. This gives the bound of
2 NUM_CORES + 5 records in the interface specification, and the
``result_writer_hold_handset`` test reaches it. In simulation gw_result
checks every pick against ready stamps of its own (a_pick_oldest) and
counts the records taken ahead of each ready source (a_wait_bound). The
pick adds an AND-OR level over the ready vector ahead of the record
multiplexer, and the reject record now comes through that multiplexer as
well. gw_result keeps +1,164.2 ps of setup slack inside the unit
in the handset build, +1,000.1 ps with three cores and +1,138.1 ps in
the L=16 build (``make synth-top``).

12. Known payload bits
======================

A host often knows part of a payload before the decode. The UE tracks the
system frame number, so the SFN and half-frame bits of the next PBCH are
known and most MIB fields repeat. Fields of a DCI format that are fixed by
configuration, and some UCI fields, are known as well. The host gives these
bits in descriptor words 10 and 11 (mask and values over a_0 to a_31), and
every path of the decoder is forced to them. The code is then stronger at
the same list size. Every build and every decode job type carries the
feature. Encode jobs ignore both words, and a zero mask gives the
construction time, decode, cycle count and record of release 1.5 bit for
bit.

12.1 Known leaves
-----------------

Only payload bits can be known. A CRC bit, a PC bit and the filler bit of a
segmented UCI job never are, whatever the mask, so the rule is applied to
the payload flag of an information bit and not to its payload index, which
is 0 for every CRC bit. Known positions are carried by CRC input index of
the segment. Payload bit a_i is at index i, or at i + 1 in segment 1 of a
segmented job with a filler bit, and segment 2 has no known bits because A
is at least 360 there. The scheduler forms the per-segment mask and values
with ``known_of_segment`` of gw_pkg and hands them to construction with the
request, and the pool entry keeps both words until then.

A known leaf is a fourth leaf kind (LEAF_KNOWN). Its node-map entry holds
the value in bit 2, and its information-table entry keeps its place in
decode order with the known flag and value in the two spare bits.

12.2 Construction
-----------------

Node types and D depend on which leaves are known, so the known flags must
exist before the classification pass. Today the input interleaver is
applied as table entries are written, which is after classification.
Construction therefore gains a step that marks the known leaves from the
information set, the input interleaver and the mask before classification.
The step runs only for a nonzero mask, so zero-mask construction and the
utilization figures of the short-UCI workloads are unchanged.

An inner node with a known leaf is ordinary. Rate-0, Rate-1, repetition and
SPC shortcuts therefore never hold a known leaf, and their rules and
equivalence proofs stand as they are.

12.3 Decoder core
-----------------

A known leaf with value v runs on the datapath of the PC leaf. Every live
path takes u = v and is charged abs(alpha) when v differs from HD(alpha),
and every slot is its own parent, so no fork and no sort take place. From
then on the leaf is a decided information bit. The syndrome takes the
entry's column when v is 1, the PC register takes y_0 XOR v, the leaf
consumes its table entry, and it writes its path-memory row with bit v.
The traceback then pairs rows with entries exactly as for a fork, and the
payload returns v.

Forcing the bits removes the check that a host could otherwise make on the
decoded fields. Each path therefore counts the known leaves at which v
differed from its hard decision. The count is the only new per-path state.
It is copied with the survivor map, cleared with the other slot state at
every start and restart, and gated per slot like the other per-slot banks.
The record gives the count of the chosen path, per segment.

12.4 Cost and budgets
---------------------

A known leaf costs one cycle, as a frozen or PC leaf does, and a node that
loses its shortcut costs what the ordinary row of the cost table gives.
Known bits mostly sit inside Rate-1 and repetition nodes, so D usually
grows with the mask. A known leaf that already sat in an ordinary node
saves the two cycles of its fork, so D can also shrink slightly (UCI with
A = 12 and E = 100 goes from 155 to 146 cycles with its whole payload known). A
job with known bits buys error rate, not speed. D remains a
function of the code, the mask, the shortcut enables and the build, and
construction computes it in its classification pass as before, so the
predictor and admission are unchanged. The early expiry bound of the pool
stays a lower bound, because every child of the root still costs at least
two cycles. The handset blind-search budget and the small-cell 3,500-cycle
decode are checked at the largest D that any mask can give for their codes
(interface specification, section 3.8).
