==========================================
Guwahati-SCL Polar Codec: Verification
==========================================

1. Approach
===========

The block has one transaction-level reference model in Python with NumPy
(model/gwmodel). It is written from the interface specification and 3GPP
TS 38.212, not from the RTL, and it is the source of every expected value,
together with py3gpp where py3gpp covers a case. Where the model and the RTL
disagree, the specification decides which one is fixed.

Simulation runs in Verilator with assertions on, x-initial and x-assign
unique and a random initial state (+verilator+rand+reset+2). Every testbench
has a cycle watchdog, so a hang fails the test. Tests are declared in
tests.toml files under dv/ and run by ``make test``.

1.1 Seed sweep
--------------

A test whose case generator or testbench draws its stimulus from a seed is
marked ``random = true`` in its tests.toml. Every test of dv/unit/core is
random, because tb_core draws its write stalls, LLR group order and result
back-pressure from ``+seed``. Every test of dv/top is random except the
three ``top_registers`` tests, whose generator draws only the start count
of the slot timer. The other unit tests, the gate statistics, the layout
build and the failed-seed entries described below are not marked.
``make seeds`` reruns the random tests at seeds 101 to 120, which no test
of the suite uses. The seed replaces ``--seed`` of the
case generator, ``+seed`` of tb_core and ``+verilator+seed``, and each
image is built once for all seeds. The target prints one pass or fail line
per test and seed and a final count, and it is not run by CI. Tests that
differ only in their own seed share one run at each swept seed. The core
case generator gives the last cases of a set the list sizes not
drawn yet, so every seed holds every size that a list check asks for, and
it allows 4,000 draws for each entry of a job sequence.

The result of each sweep is entered in the following table with the commit
it ran on. A failing seed is added to the tests.toml of its test as
``<test>_seed<seed>``, with the seed in its ``seed`` field, and is listed
in section 6 while it fails.

.. list-table::
   :header-rows: 1

   * - Commit
     - Seeds
     - Runs
     - Passed
     - Failed
     - Wall time at JOBS=3
   * - 1db4694 with the sweep target
     - 101
     - 226
     - 223
     - 3
     - 18 min, image builds included
   * - 1db4694 with the sweep target and generator fixes
     - 102 to 108
     - 1,582
     - 1,566
     - 16
     - 90 min, image builds included
   * - 3735435
     - 109
     - 229
     - 229
     - 0
     - 49 min at JOBS=2, image builds included
   * - 0f89fa6
     - 110 to 120
     - 2,519
     - 2,514
     - 5
     - 148 min at JOBS=4, image builds included
   * - 2607368, ``top_core3_util60`` and ``top_core3_util40`` only
     - 101 to 120
     - 40
     - 40
     - 0
     - 32 s at JOBS=2, image built before

Every row is of release 1.5, the first two before its sign-off changes.
The last row reruns the two placement tests whose generator now draws
again (section 2). Each seed that failed in these runs has an entry of its
own, and every such entry passes except ``core_l16_gate_pairs_seed101``
(section 6). The sweep of release 1.6 was stopped unfinished.

2. Test plan
============

The following table lists the test groups and what each one checks.

.. list-table::
   :header-rows: 1

   * - Group
     - Location
     - Checks
   * - Model
     - dv/model
     - py3gpp cross-check of the model encoder, encode and decode round
       trips, shortcut equivalence (design review DR-1), the SPC shortcut
       against the full tree (design review SR-SPC-1 and SR-SPC-2), both
       at every L from 1 to 16, case generators
   * - Encoder unit
     - dv/unit/enc
     - Coded bits bit for bit against py3gpp (DCI and PBCH at N = 512, and
       UCI at N = 1,024 with the channel interleaver of TS 38.212, section
       5.4.1.3, applied by the test to py3gpp's rate-matched bits) and the
       model, compute time equal to the specification's formula
   * - Core unit
     - dv/unit/core
     - Decisions, metrics, chosen path, payload and decode cycle count
       against the model, N 32 to NMAX, L 1 to LMAX, shortcuts off and on,
       the SPC vectors of design review SR-SPC-2 and the DCI code of
       SR-SPC-1 in both walks, a 64-leaf SPC node with its least reliable
       position in either half and on equal magnitudes
   * - Sorter unit
     - dv/unit/path
     - Selection of LMAX survivors from 2 LMAX candidates (16 to 8, and
       32 to 16 in the L=16 build) and the tie rule against a testbench
       reference and the model's sort
   * - Construction unit
     - dv/unit/construct
     - Node map, information table, parameters and cycle count against the
       model for every job type and rate-matching mode, at the fork period
       of each build
   * - Recovery unit
     - dv/unit/recovery
     - Recovered groups against the model in every mode, memory errors
   * - Intake, host, scheduler and result units
     - dv/unit/*
     - Unit behaviour against testbench references written from the
       specification
   * - Top level
     - dv/top
     - End-to-end decodes and encodes, errors, backpressure, reset in
       mid-traffic, the design review cases
   * - ``top_enc_dci_e8192``, ``top_enc_dci_e8192_l16``
     - dv/top
     - DCI encodes with A = 12 at E = 8,192 (the largest E of a
       descriptor), at E = 8,191 with another payload and at E = 1,000,
       all at N = 512 with repetition. Status, the encoder cycle count of
       the model (checked against the formula of the interface
       specification, section 3.8) and every coded bit against py3gpp,
       with the unused bits of the last beat zero and no coded-bit write
       past the last beat
   * - ``top_arm_tag_len``, ``top_arm_tag_len_smallcell``
     - dv/top
     - First arms of tags with TAG_LEN 0, 8,193 and 16,383 are refused
       (OKAY response, TAG_STATE unchanged, ERR_STATUS bit 4, ERR_TAG and
       the error interrupt), and a two-beat segment on each of these tags
       is dropped with ERR_STATUS bit 2 and no write burst of the intake,
       as on a tag never armed. Arms at TAG_LEN 1 and 8,192 are taken,
       and a segment on a tag armed at 16 is written
   * - Parameter ranges
     - scripts/corners.py (``make elab``)
     - Every build value elaborates in slang at both ends of its range in
       the interface specification (section 10) and is refused just outside
       it. The ``gw_core`` corners also pass Verilator lint.

Every unit and top-level group that the L=16 build contains also runs in
that build. The following table lists the tests that were added for it.
All of them pass, and none is marked as a known issue.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``model_l16``
     - List field rule of every build (design review SR-L16-1), cost
       table at a fork period of 4, decode time of the rate-1/2 UCI code
       of N = 1,024 at L = 8 and 16 against 3,500 cycles, selection and
       gap over 16 slots, batch against single decodes at every L from 1
       to 16, frames that pass on slots 8 to 15, metric saturation count
   * - ``path_sort_l16``, ``path_sort_l16_list9``,
       ``path_sort_l16_list15``, ``path_sort_l16_list16``
     - 20,000 random 32-to-16 sorts each, at random list sizes and at
       L = 9, 15 and 16, against the testbench's key-order reference, with
       narrow, saturating, equal and wide metrics and random infinite
       slots (design review SR-L16-2)
   * - ``path_sort_l16_model``
     - 9,000 sorts at L = 9, 15 and 16 against the model's fork, with the
       slots past the list driven as gw_path drives them
   * - ``path_sort_l16_beyond``, ``path_sort_handset_beyond``
     - 20,000 random sorts each with the slots at and above the list size
       finite half of the time, which must still come out infinite
   * - ``path_list_l16``
     - gw_path with gw_select at 16 slots, 300 random jobs at L = 1 to 16
       against the testbench's list decoder, every survivor map (32,065),
       the slot flags and metrics before each event, PC bits, result and
       payload
   * - ``formal_path_sort_random_l16``, ``formal_path_check_list_l16``
     - The sorter and path manager properties of the proofs as concurrent
       assertions in simulation, on random sorts at LMAX = 16, 4 and 2 and
       on the ``path_list_l16`` jobs
   * - ``scl_mixed_l16``, ``scl_full_tree_l16``, ``scl_big_nodes_l16``
     - gw_scl events, penalties, walk end and busy cycle by cycle against
       the case generator, L 1 to 16, with 64-leaf Rate-1 and SPC nodes of
       257 and 256 cycles at L = 9 and 16
   * - ``core_l16_full_tree``, ``core_l16_shortcuts``,
       ``core_l16_mixed``, ``core_l16_spc``
     - 64 random UCI jobs each at every L from 1 to 16, without
       shortcuts, with the Rate-0, Rate-1 and repetition shortcuts, with
       random enables and with SPC, bit for bit and finish cycle against
       the model. Case preparation fails when a set misses a list size.
   * - ``core_l16_spc_review``, ``core_l16_spc_wide``,
       ``core_l16_spc_lists``
     - The SPC vectors of design review SR-SPC-2 at L = 1, 2, 4, 11 and
       16 in each walk, a 64-leaf SPC node with its least reliable
       position at either end and in either half and with ties, and SPC
       decodes at L = 9 to 16
   * - ``construct_l16_all``, ``construct_l16_none``,
       ``construct_l16_random``, ``construct_l16_spc``,
       ``construct_l16_directed``
     - Node map, tables and decode cycle count against the model at a
       fork period of 4 (150 cases each, 324 directed cases with the
       rate-1/2 code of N = 1,024)
   * - ``sched_unit_l16``
     - The scheduler scenarios, list fields 0 to 15 with the L on the core
       job, a release 1.1 word 0 with tag_en, and a segmented job with list
       field 0 or 12. ``sched_unit_handset`` and ``sched_unit_smallcell``
       check that fields 0 and 9 to 15 complete with INVALID there.
   * - ``host_regs_rings_arb_l16``, ``host_regs_header``
     - Registers, rings and arbiter in the L=16 build with BUILD against a
       literal per build, and sw/gw_regs.h against gw_pkg and the build
       packages, its list field macros compiled
   * - ``result_writer_l16``
     - Result writer in the L=16 configuration
   * - ``top_sr_l16_list_field`` (all three builds),
       ``top_registers_l16``
     - BUILD in each build, list fields 0 to 15 decoded against the model
       or rejected with INVALID, encode jobs with any list field, release
       1.1 descriptors with tag_en set
   * - ``top_n1024_latency_l16``, ``top_n1024_latency_l16_spc``
     - The rate-1/2 decode of N = 1,024 at L = 16 and then at L = 8,
       each within 3,500 cycles, SPC off and on. Both list sizes took
       2,617 cycles (2,522 with SPC), as predicted.
   * - ``top_list_sweep_l16``, ``top_decode_spc_l16``, ``top_uci_l16``,
       ``top_list_ties_l16``
     - Decodes at every L from 1 to 16 and N from 32 to 1,024, and at
       L = 9 to 16 with many tied metrics (``top_list_ties`` and
       ``top_list_ties_smallcell`` do the same at L = 1 to 8)
   * - ``top_list_discriminate``, ``top_list_discriminate_smallcell``,
       ``top_list_discriminate_l16``
     - For each L from 2 to LMAX a low-SNR decode whose model record
       differs at L - 1, L + 1 and 8, so a list size that is clamped or off
       by one fails. Random decodes rarely show it, because their record
       seldom depends on L.
   * - ``top_spc_deadline_l16``, ``top_deadline_unreachable_l16``
     - Deadlines taken from reference jobs timed at a fork period of 4,
       and jobs rejected with DEADLINE at once
   * - ``top_cover_crc_rnti_l16``, ``top_dr4_shared_slverr_l16``,
       ``top_dr5_reset_midtraffic_l16``, ``top_invalid_l16``,
       ``top_spc_features_l16``, ``top_cover_result_backpressure_l16``
     - Scenarios of the small-cell build with L up to 16

Adaptive list size (interface specification, sections 3.7, 3.8, 5.1,
5.3 and 6.5) is tested in the handset, small-cell and L=16 builds by the
tests of the following table. Every expected list size, attempt index and
finish offset comes from the model's attempt-by-attempt decode.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``model_adaptive``
     - Attempt counts, D_w and F_k against a cycle timeline, descriptor
       and record fields against sw/gw_regs.h, the INVALID rule in every
       build, adaptive decodes against fixed-list decodes at each attempt,
       CRC_FAIL at L, the gap after a pass at list size 1 (design review
       SR-ADL-4), the fixed-list fallback at admission
   * - ``core_handset_adaptive``, ``core_smallcell_adaptive``,
       ``core_l16_adaptive`` and their ``_full_tree``, ``_shortcuts``,
       ``_reset_attempt`` and ``_reset_gap`` variants, ``core_layout_adaptive``
     - Done exactly k D + 4 (k - 1) cycles after the start, list size of
       the last attempt, result and payload bit for bit, busy through the
       restart gaps, one slot free per job, starts 4 cycles after an early
       finish and at the worst-case finish plus 4, reset in an attempt and
       in a restart gap. Case preparation fails unless a set holds a pass
       at attempt 1, a later pass, a job failing every attempt and a
       fixed-list job.
   * - ``formal_core_attempt_check``
     - The attempt unit's proven properties as assertions in the core
       testbench
   * - ``sched_unit_handset``, ``sched_unit_smallcell``, ``sched_unit_l16``
     - Predicted finish with D_w for a = 1 to 5, DEADLINE only when S + D
       misses, the fixed-list fallback, the admission hold, early finishes
       followed by admissions, first list sizes equal to and above L
   * - ``result_writer_*``
     - list_used in records, segmented jobs on two cores whose later
       predicted and later actual finish come from different segments,
       the miss counter against the finish relation
   * - ``top_adapt_first``, ``top_adapt_later``, ``top_adapt_fail``
       (each in the three builds), ``top_adapt_dci``, ``top_adapt_pbch``
     - A pass at attempt 1, at a later attempt and at no attempt, with
       word 2 = word 1 - (a - k) (D + 4) and list_used checked on every
       record
   * - ``top_adapt_segmented_smallcell``, ``top_adapt_segmented_l16``
     - Segments ending at different attempts (design review SR-ADL-6)
   * - ``top_adapt_deadline`` (three builds)
     - Deadlines between S + D and S + D_w run at a fixed list (SR-ADL-3)
   * - ``top_adapt_early_admit``, ``top_adapt_hold`` (three builds)
     - Admission after an early finish, and the hold that starts the next
       job shortly after an early finish (SR-ADL-2)
   * - ``top_adapt_pdcch48``
     - 48 blind-search candidates with adaptive list size under two
       deadline budgets (SR-ADL-1)
   * - ``top_adapt_reset``, ``top_adapt_invalid``, ``top_adapt_mixed_*``
       (three builds)
     - Reset while adaptive jobs run with an access in the first cycle
       after it, INVALID first list sizes, random mixes of adaptive and
       fixed-list jobs on several cores under backpressure
   * - ``top_place_burst_smallcell``
     - Two decodes posted together on an idle block run on different
       cores (interface specification, section 6.4)

Gating of idle path lanes (interface specification, section 3.9) is
tested by the tests of the following table, and every other test runs with
gating on, because CTRL bit 5 is clear after reset. Expected values come
from the model as in every other test, so a result that gating changed
fails there.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``core_handset_gate_pairs``, ``core_smallcell_gate_pairs``,
       ``core_l16_gate_pairs``, ``core_layout_gate_pairs``
     - Back-to-back pairs on one core (design review SR-GATE-1): L = 8
       then L = 1, L = 8 then L = 2 on noise, L = 8 then adaptive from
       L_1 = 1, and L = 16 then L = 1 and L = 2 in the L=16 build (L = 2
       then L = 1 in the layout build). The case generator makes the first
       job leave finite slots with nonzero syndromes above the next job's
       list size, and redraws the second job until its record would change
       if selection saw those slots. Every job starts exactly 4 cycles
       after the one before.
   * - ``core_*_gate_random`` (four builds), ``core_handset_gate_random_clk_on``,
       ``core_smallcell_gate_clk_toggle``
     - Back-to-back jobs of mixed L and first list sizes with gating on,
       the same jobs with the clocks held on, and the clocks switched at
       random cycles inside decodes. A gate that is not forced on while
       the hold is set fails the test. In every core test, a gate enable
       of gw_path or gw_select for a slot at or above the running
       attempt's list size that rises outside the attempt's start cycle
       fails the run, and so does a stage-memory request to a column of
       idle slots without CTRL bit 5 (dv/unit/core/tb_core_gates.sv).
   * - ``ram_groups_flops``, ``ram_groups_flops_seed2``,
       ``ram_groups_macros_layout``, ``ram_groups_macros_deep``
     - gw_ram_1p with partial column-group enables against a reference in
       the testbench, in the flop mapping and in the macro mapping with
       fakeram models, with tiles in width and in depth (SR-GATE-3)
   * - ``top_gate_pairs`` (three builds)
     - The pairs of SR-GATE-1 at the top level, on one core as the record's
       core field shows, once on an idle block and once as two pairs posted
       together on shared LLRs, with the L = 1 and L = 2 pairs repeated
       with SPC on
   * - ``top_gate_replay`` (three builds)
     - One job mix in three passes after resets, with CTRL bit 5 clear,
       set and clear. Every record and completion cycle of passes 2 and 3
       must equal that of pass 1, and the counters must match.
   * - ``top_gate_ctrl`` (three builds)
     - CTRL bit 5 written and read back between jobs, and 72 writes with
       mixed strobes while two cores decode
   * - ``top_gate_reset`` (three builds)
     - Nine resets while a core decodes at the build's largest list size,
       an access in the first cycle after each, then traffic against the
       model

The assertions of design review SR-GATE-2 run in every simulation test
that holds a core. Each gated bank has an assertion ``*_gate_a`` that no
data enable is set while the gate enable is low, and an assertion
``*_tag_a`` that every read by a live slot finds the attempt of the
running decode in the bank's tag.

The third decoder core of the small-cell build (interface specification,
sections 4.2, 5.3, 6.4, 6.5, 9 and 10) is tested by the tests of the
following table. They run in the small-cell build, and expected cores,
starts and finishes come from the model's placement and timing. Every
top-level test also checks that record bit 8 equals bit 14 and that the
core number is below NUM_CORES.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``sched_unit_core3_ties``, ``_review``, ``_wrap``, ``_contexts``
     - The scheduler at three cores: ties on every rank of the placement
       rule with every combination of waiting cores, the case of design
       review SR-CORE3-1 with its cycle counts, the same traffic from cycle
       counts 0, 0x9000_0000 and 0xFFFF_F000 with equal cores and offsets,
       and no admission before the job's result context is free. The
       testbench's own copy of the rule checks every new-half placement in
       every scheduler unit test, so segmented pairs and the admission hold
       at three cores run in ``sched_unit_smallcell``.
   * - ``result_writer_core3_*``
     - The result writer with six contexts and eight live records:
       completions of two and three cores in one cycle, taken in source
       order when they become ready together, core_num and bit 8 in every
       record, segmented records with their segments on any two cores
   * - ``result_writer_hold_smallcell``, ``result_writer_hold_handset``
     - Write channels held off five times for 2,000 to 5,000 cycles while
       every core runs short jobs back to back, with encode and reject
       records mixed in. Every completion is checked against the age order
       of the interface specification (section 9), and the longest waits
       are reported beside both bounds.
   * - ``result_writer_reset_smallcell``, ``result_writer_reset_handset``
     - Reset while every reject entry, the offer register and the writer
       hold records and every source is ready. Every source, the offer
       register and the writer must be empty afterwards, the reject
       credits back at four, no record or completion entry of a job from
       before the reset may appear, and the traffic after it must be
       written in the age order.
   * - ``result_writer_res_reuse``, ``_res_reuse_core3``,
       ``_res_bound``, ``_res_bound_handset``
     - The cases of design review SR-RES-1 and SR-RES-2: a reject entry or
       a context reused while its last record is live behind a full
       completion ring, and the worst cases of the completion-entry bound
       (19 with three cores and 13 with two, both reached)
   * - ``top_core3_writer_order``, ``top_core3_writer_order_reject_ring``,
       ``top_writer_order_handset``
     - 900 short decodes, 75 encodes and 19 DEADLINE rejects with 95 %
       write gaps and five write holds of 3,000 to 6,000 cycles. Every
       record and completion entry is checked against the order rule from
       ready-cycle windows taken at the ports, and the longest waits are
       reported beside the bounds (dv/top/README.md).
   * - ``sched_unit_stale_binding``, ``sched_unit_stale_binding_handset``
     - An encode job in a pool entry whose half binding still names the
       half of an earlier decode, while that half's recovery fails. The
       encode job must be admitted and never get LLR_FETCH.
   * - ``top_core3_burst``
     - Jobs posted together on an idle block start on different cores,
       three of them on three cores
   * - ``top_core3_stale``
     - The case of design review SR-CORE3-1. Job C is not sent to core 2
       behind its bound job, and it meets its deadline.
   * - ``top_core3_place_base``
     - One job mix run with cycle_count_i starting at 0 and at
       0x9000_0000. Every job runs on the same core, and every start and
       finish lies at the same offset from the start of the run.
   * - ``top_core3_users``
     - Many short UCI jobs of many users on their own tags, rings and
       deadlines, every record against the model
   * - ``top_core3_util60``
     - 60 short UCI jobs posted together (20 per core), each on a ring
       drawn from the seed. Every core is at least 90 % busy from its
       first start to its last finish, counted from the records and
       checked against CNT_BUSY0 to CNT_BUSY2. A ring draw is refused
       when the schedule model places any job on another core somewhere
       in its range of front-end times, and the generator draws again
       from the same seed, up to 16 draws. The placement check is kept
       because it makes the expected job count of each core hold for any
       front-end timing.
   * - ``top_core3_util40``
     - The same traffic and ring draws with 40 jobs (design review
       SR-CORE3-3), each core measured from its first start to its last
       finish and checked against the model's figure less 3 points. Fill
       and drain fall outside that window, so only the figure over the
       whole span is lower.
   * - ``top_core3_slot1024``
     - Rate-1/2 decodes of N = 1,024 at L = 8 posted at once. The jobs
       whose actual finish lies within 48,000 cycles (one 125 µs slot) are
       counted against the model's count for three cores, and the model's
       count for two cores is printed beside it. Every job stays within
       3,500 cycles.
   * - ``top_core3_busy2``
     - In all three builds, CNT_BUSY0 to CNT_BUSY2 against the records of
       three long decodes, and CNT_BUSY2 reading 0 in the two-core builds
   * - ``top_core3_adapt``
     - Adaptive jobs on all three cores ending at every attempt, with
       word 2 = word 1 - (a - k) (D + 4) exact and CNT_MISS read as 0
       (SR-CORE3-2)
   * - ``top_core3_segmented``
     - Segmented UCI jobs with their segments on different pairs of
       cores, core 2 included, and on one core, with the record's core
       taken from segment 1
   * - ``top_core3_crc_fail``
     - Jobs whose every path fails CRC on each core, CRC_FAIL records
       with the best-metric payload
   * - ``top_core3_deadline``
     - Deadlines just met and just missed on each core, with DEADLINE
       records for the missed ones
   * - ``top_core3_llr_error``
     - A memory error on an LLR fetch for a half of each core, every
       sharer with LLR_FETCH and the other cores unaffected
   * - ``top_core3_cpl_full``
     - A full completion ring while three cores raise done in one cycle
       (two anchor jobs sharing a half hold core 0, segmented jobs fill
       cores 1 and 2, and a chain of short jobs on core 0 is moved one
       cycle per round against them). The result writer waits,
       admission stops, and nothing is dropped (SR-CORE3-4). The test
       fails unless some cycle had three done pulses (``donemeet 3``).
   * - ``top_core3_reset``
     - Resets while all three cores decode, an access in the first cycle
       after each, then traffic against the model

The scheduler proofs at three cores are listed in section 4, and
``make elab`` elaborates ``gw_top`` with 2 and 3 cores (corners cores_2
and cores_3) and checks that 1 and 4 cores are refused (cores_1 and
cores_4).

Known payload bits (interface specification, sections 3.4 to 3.10, 5.1
and 5.3) are tested in the handset, small-cell and L=16 builds by the tests
of the following table. Every expected node map, D, decision, payload,
record and mismatch count comes from the model with the job's mask, and
every test of release 1.5, which runs with a zero mask, must keep its
results.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``model_known_construct``, ``model_known_equivalence``,
       ``model_known_decode``
     - Zero-mask codes and decodes against a table written by the model
       of release 1.5, the marking rule by CRC input index (design review
       SR-KB-1) and the repetition node of SR-KB-2, ``known_of_segment``,
       the INVALID rule and the descriptor and record words; the
       shortcut walk against the full-tree walk with random masks at every
       L from 1 to 16, mismatch counts included; clean-channel decodes with
       correct and wrong values in every number format, adaptive and
       segmented, and the batch decoder against single decodes
   * - ``model_known_times`` (``python3 -m gwmodel.known --brute-force``)
     - The decode-time table of the interface specification (section 3.8)
       from construction, and the worst-mask search against construction
       and against every mask inside 8 to 13 payload bits of the named
       codes and of small codes in every build (SR-KB-4)
   * - ``con_known_<build>_random``, ``_spc``, ``_all_bits``,
       ``_directed``, ``_zero_time``, ``_step_time`` (handset, small-cell
       and L=16 builds)
     - Node maps, information tables and D against the model for random
       masks with random shortcut enables, with every payload bit known,
       and directed masks with a known bit alone in a repetition, Rate-1
       and SPC node (SR-KB-2), every payload bit known with only payload
       entries marked, and a_0 and a_31 after the filler bit of a
       segmented job (SR-KB-1); construction times with a zero mask equal
       to those of release 1.5, and the cycles of the marking step with a
       nonzero mask
   * - ``core_handset_known_first``, ``_middle``, ``_last``, ``_all``,
       ``_wrong``, ``_spc``, ``_full_tree``, ``_adaptive``,
       ``_gate_random``, ``_gate_pairs``, ``core_smallcell_known_mixed``,
       ``_spc``, ``core_l16_known``, ``_all``, ``_adaptive``,
       ``core_layout_known``, ``scl_known_handset``, ``scl_known_l16``
     - Single known bits at the first, a middle and the last information
       position (SR-KB-3), every bit known, random masks with wrong values,
       every walk, adaptive list size and gated back-to-back jobs, with
       payload, metrics, finish cycle and mismatch count against the
       model, and the walker's known-leaf events, with the core's
       assertions on
   * - The random rows of the core, core_layout and SCL tests
     - About one random job in four has a random nonzero mask (values
       from the sent payload, 3 % of them wrong), drawn from a random
       stream of its own, so the jobs without a mask are those of release
       1.5. Directed, tie, zero-LLR and failed-seed rows keep a zero mask.
   * - ``sched_unit_known_handset``, ``_smallcell``, ``_l16``
     - Words 10 and 11 carried to the pool hand-off, the mask of each
       segment handed to construction, and the INVALID rule
   * - ``top_known_pbch``, ``top_known_fields``, ``top_known_adapt``,
       ``top_known_wrong``, ``top_known_sweep`` (each in the handset,
       small-cell and L=16 builds)
     - PBCH codewords of py3gpp combined over SS blocks, which fail
       without known bits and pass with them; a_0 known at value 1, every
       bit known, value bits outside the mask, INVALID for a mask bit at or
       above A and encode jobs with words 10 and 11 set (SR-KB-1);
       adaptive jobs with known bits ending at every attempt; wrong known
       values with status and mismatch count (SR-KB-5), a_31 wrong in a
       segmented job with a filler bit; random masks over every N. Every
       job finishes on its predicted cycle, and every record's mismatch
       counts are checked against the model.
   * - ``top_known_pdcch48``, ``top_known_pdcch48_spc``
     - The 48-candidate blind search with PBCH combining, with the worst
       mask of its code on every job, within 48,000 cycles (SR-KB-4)
   * - ``top_known_n1024_smallcell``, ``top_known_n1024_l16``
     - The rate-1/2 decode of N = 1,024 at the worst mask, SPC off and on,
       at L = 8 and 16, within 3,500 cycles (SR-KB-4)
   * - ``make bler BLER_KNOWN=8``
     - Error rate of the fixed point against floating-point CA-SCL with
       a_0 to a_7 known, the gain of the known bits, and false passes on
       noise with and without known bits (below)

``make bler BLER_KNOWN=k`` adds PBCH (A = 32, E = 864, N = 512) to the two
codes of the sweep, the DCI with A = 100 and E = N = 512 and the UCI with
A = 501 and E = N = 1,024, and gives a_0 to a_(k-1) their true values as
known bits in the ``fixed`` and ``float`` decoders. The values are drawn
once per batch of 200 frames, so that one code serves the batch, and the
other payload bits of every frame are random. The decoder ``zero_mask``
is the fixed point without known bits on the same frames, and Eb/N0 is
taken per payload bit (A) with and without known bits. The error rate
with a_0 to a_7 known was measured at L = 8, s = 4 and SPC off with the
following command, which decoded 216,800 frames (53,800 DCI, 42,000 UCI,
121,000 PBCH) in 608 s of CPU and stopped every point at 100 errors of
each decoder or 60,000 frames.

::

   make bler BLER_KNOWN=8 BLER_NOISE=1000000 BLER_MINUTES=50

The frame errors are given in the following table.

.. list-table::
   :header-rows: 1

   * - Code
     - Eb/N0 (dB)
     - Frames
     - ``fixed``, a_0 to a_7 known
     - ``float``, a_0 to a_7 known
     - ``zero_mask``
   * - DCI
     - 1.60
     - 3,400
     - 103
     - 100
     - 126
   * - DCI
     - 1.80
     - 5,600
     - 116
     - 101
     - 135
   * - DCI
     - 2.00
     - 12,600
     - 105
     - 108
     - 146
   * - DCI
     - 2.20
     - 32,200
     - 110
     - 101
     - 144
   * - UCI
     - 1.40
     - 2,600
     - 110
     - 111
     - 122
   * - UCI
     - 1.55
     - 4,600
     - 106
     - 102
     - 123
   * - UCI
     - 1.70
     - 8,800
     - 107
     - 106
     - 120
   * - UCI
     - 1.85
     - 26,000
     - 102
     - 100
     - 116
   * - PBCH
     - 2.60
     - 3,400
     - 119
     - 105
     - 270
   * - PBCH
     - 2.90
     - 6,400
     - 107
     - 101
     - 282
   * - PBCH
     - 3.20
     - 13,000
     - 112
     - 100
     - 263
   * - PBCH
     - 3.50
     - 38,200
     - 122
     - 106
     - 306
   * - PBCH
     - 3.80
     - 60,000
     - 61
     - 52
     - 210

The Eb/N0 at 1 % BLER, interpolated in log BLER between the two points
that bracket it, is given in the following table. Every crossing lies
between two points with at least 100 errors of its decoder.

.. list-table::
   :header-rows: 1

   * - Code
     - ``fixed`` (dB)
     - ``float`` (dB)
     - ``zero_mask`` (dB)
     - Gap of ``fixed`` to ``float`` (target 0.25 dB)
     - Gain of the known bits
   * - DCI, A = 100, N = 512
     - 1.960
     - 1.959
     - 2.031
     - +0.001 dB
     - 0.071 dB
   * - UCI, A = 501, N = 1,024
     - 1.726
     - 1.724
     - 1.742
     - +0.001 dB
     - 0.016 dB
   * - PBCH, A = 32, N = 512
     - 3.133
     - 3.090
     - 3.428
     - +0.042 dB
     - 0.296 dB

The fixed point with known bits therefore meets the 0.25 dB bound for all
three codes. The gain is the crossing of ``zero_mask`` less that of
``fixed``, and it has no target. With about 100 errors per point each
crossing is known to about 0.05 dB, as in the sweep of release 1.5, so the
gain of the UCI code, where 8 of 501 bits are known, is small rather than
measured. No path metric was clipped, and the largest live metric was 539.

With the SPC shortcut on in ``fixed``, ``float`` and ``zero_mask``
(``make bler BLER_KNOWN=8 BLER_SPC=1 BLER_MINUTES=30``, 216,400 frames in
727 s of CPU) every point ended within 200 frames of its count with SPC
off. The crossings of ``fixed`` and ``float`` were 1.956 dB and 1.956 dB
for the DCI code, 1.726 dB and 1.724 dB for the UCI code and 3.128 dB and
3.090 dB for PBCH, gaps of +0.000, +0.002 and +0.038 dB, and the gains of
the known bits were 0.073, 0.016 and 0.299 dB. No path metric was clipped.
The noise frames of that run are decoded with SPC off, as in every run.

At L = 16 (``make bler BLER_KNOWN=8 BLER_L=16 BLER_MINUTES=35``, 321,600
frames in 1,623 s of CPU, on the points of the L = 16 sweep and the PBCH
points above) every crossing again lies between two points with at least
100 errors. The crossings of ``fixed`` and ``float`` were 1.767 dB and
1.756 dB for the DCI code, 1.576 dB and 1.568 dB for the UCI code and
2.855 dB and 2.811 dB for PBCH, gaps of +0.011, +0.008 and +0.044 dB, and
the gains of the known bits were 0.075, 0.029 and 0.325 dB. No path metric
was clipped, and the largest live metric was 530. DCI and PBCH are decoded
only in the handset build, whose list size limit is 8, so their L = 16
figures describe the model alone. On 40,000 noise frames per code at
L = 16, CRC-6 passed 9,156 frames without known bits, 39 after the host's
check, 9,492 with known bits and 35 after screening on the count, CRC-11
passed 314, 1, 284 and 2, and CRC-24 none.

The same run measured false passes on 1,000,000 frames of Gaussian noise
per code, at the noise level of Eb/N0 = 2 dB, L = 8 and SPC off, in
6,290 s of CPU. The whole run took 47 minutes with three processes. For
every frame the host's expected values of a_0 to a_7 are drawn at random.
The following table gives the passes without known bits, without known
bits followed by the host's check that a_0 to a_7 equal the expected
values, with a_0 to a_7 known at the expected values, and with known bits
followed by the rejection of every pass with a nonzero mismatch count
(design review SR-KB-5).

.. list-table::
   :header-rows: 1

   * - Code
     - Without known bits
     - Without, host's check
     - With known bits
     - With, screened on the count
   * - UCI, A = 12, E = 256, CRC-6
     - 119,909 (12.0 %)
     - 435 (0.044 %)
     - 122,244 (12.2 %)
     - 470 (0.047 %)
   * - UCI, A = 501, E = 1,024, CRC-11
     - 3,828 (0.38 %)
     - 15 (0.0015 %)
     - 3,904 (0.39 %)
     - 9 (0.0009 %)
   * - DCI, A = 100, E = 512, CRC-24
     - 0
     - 0
     - 1
     - 0

Known bits leave the pass rate on noise about where it is without them,
because the CRC decides a pass. The host's check of eight known fields
divides it by about 2^8 (276 for CRC-6 and 255 for CRC-11), and screening
on the mismatch count does the same (260 and 434), so the screened rate
equals that of decoding without known bits followed by the host's check
within the counting error (470 against 435 passes, and 9 against 15). By
mismatch count 0 to 8, the CRC-6 passes with known bits were 470, 3,728,
13,284, 26,678, 33,340, 26,999, 13,409, 3,882 and 454, close to the
binomial distribution of eight bits at one half. The single CRC-24 pass
with known bits had a mismatch count of 3 and is removed by the screen.

3. Cover points
===============

The following cover points must be hit by the test suite. A point of
the L=16 build counts only tests of that build.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
   * - Every rate-matching mode, including E one below and one above the
       puncture/shorten boundary and E above N
     - recovery, construction, encoder, top level
   * - N = 32, 64, 128, 256, 512 and 1024
     - core, construction, top level
   * - L = 1, 2, 4 and 8
     - core, top level
   * - Each node type taken as a shortcut and walked
     - core
   * - Sorter ties on metric, on parent slot and on bit
     - sorter, core
   * - All paths failing CRC
     - core, top level
   * - DCI with each of four RNTI list entries matching
     - core, top level
   * - Segmented UCI and PC bits with and without the row-weight bit
     - construction, encoder, core (small-cell)
   * - Pool full, completion ring full, ring wrap-around
     - top level
   * - Memory error on each requester
     - top level
   * - Reset during a read burst, a write burst and a stream segment
     - top level
   * - SPC nodes taken as a shortcut and walked, with each list size class
       (1, 2, 3 to 4 and 5 to 8), and x_p flipped at entry, by a fork and
       before a fork
     - core, top level
   * - L = 9 to 16, each value (L=16 build)
     - core, top level
   * - List field 0 refused in the handset and small-cell builds and
       started as L = 16 in the L=16 build
     - top level
   * - SPC nodes with the list size class 9 to 16 (L=16 build)
     - core, top level
   * - Sorter ties on metric, on parent slot and on bit among 32
       candidates (L=16 build)
     - sorter, core
   * - 32-to-16 sort with infinite candidates kept, dropped and absent, an
       infinite candidate whose metric is not above a live one, and list
       sizes 9 to 15 (L=16 build)
     - sorter, core
   * - Placement of a new job at three cores decided by each rank (a core
       free now, a core without a bound job waiting ahead of one with it,
       the earlier predicted finish), and ties on equal finishes and among
       free cores, each resolved to the lower core (small-cell build)
     - scheduler, top level
   * - Results of three cores at the result writer in the same cycle
       (small-cell build)
     - result writer, top level
   * - Records of the result writer taken by age under back-pressure: a
       record ahead of a younger one from a lower-numbered source, an
       encoder record and a reject record ahead of a later core record,
       and the count of records taken ahead of a waiting one reaching half
       of its bound
     - result writer
   * - Gate enables of the gw_scl, gw_path and gw_select banks and of the
       crossbar lane groups, each kind rising during a decode and staying
       low through one
     - core, top level
   * - CTRL bit 5 set and cleared while a core decodes
     - top level

4. Mutants and proofs
=====================

The mutant table (dv/mutants/table.tsv) holds deliberate test bugs, one
line each. Rows 1 to 30 were drawn with shuf across the ten unit folders,
15 in control logic and 15 in datapath logic, each with its catching test.
Row 32 applies a fault that a probe planted without detection (the
scheduler joining a loading half that has no sharers left) and names the
directed test written for it, ``top_sched_orphan_loading_half``. A second
probe fault removed the intake's one-cycle hold after a generation change.
Its directed test, ``top_intake_generation_settle``, did not kill it (row
31), because the first beat of a segment then checked the reader count
again, so that hold was redundant and was removed. The intake now decides a
first beat from registered state alone and holds a tag for three cycles
after its writes finish (interface specification, section 6.3). ``make mutants`` applies each row to a copy of the
tree and runs its test. A mutant is killed only when the test fails in
simulation or by its cycle watchdog. A mutant recorded as killed that
survives fails the target.

Seven rows left the table because their lines are gone. Rows 11 and 12 (a
re-pick guard and a payload mask of the result writer), row 26 (a reset
value of the path-memory bank register that every job start overwrote) and
row 31 were redundant logic, which was removed from the RTL. The lines of
row 4 (the Rate-1 top search of gw_construct_info, which now also takes SPC
nodes) and row 20 (the beat push of gw_recovery_fetch, rewritten for the
read-ahead) and row 21 (the staging map of gw_recovery_fold, rewritten
for the lane merge) were rewritten. They stay in the table as comment
lines. Row 29 widens a part-select whose extra bits the assignment
truncates, and it is waived as equivalent. ``make mutants`` proves each waived row
equivalent to the original module with Yosys' equivalence passes and fails
if a proof does not close.

Rows 33 to 38 were drawn over the lines that the SPC shortcut added or
changed in the construct, scl, path and select folders (``mutants.py draw
--since`` with the revision before that change), three in control and three
in datapath logic. Five are killed by the SPC core and construction tests.
Row 38 narrows the compare of the parity position, which only matters for
positions 32 and above of a 64-leaf node, so its catching test is
``core_smallcell_spc``. The handset SPC test has no 64-leaf node and does
not kill it, while ``core_handset_spc_wide`` does. Row 34 narrows the cast
of a constant that still fits, and it is waived as equivalent. The draw
no longer produces the forms of rows 21, 29 and 34 (a widened part-select
and a resized cast of a literal), nor a cast width made wider, because the
script cannot compare them with the width of their target.

Rows 54 to 63 were drawn over the lines changed by the adaptive list size,
the registered core start, the placement rule and the lane merge of rate
recovery (``mutants.py draw --since`` with the revision before that work,
seed 1221), five in control and five in datapath logic. Nine are killed by
the adaptive core test, the scheduler, result writer and recovery tests.
Row 55 turns the wire behind the cover property
``three_lanes_one_position`` of gw_recovery_merge into one that is set in
every valid take. No output uses that wire, so only the assertion
``three_without_two`` of that module kills it, in
``recovery_merge_smallcell``. It checks that a take never has a lane with
two earlier lanes on its position unless some lane has exactly one, which
holds because the second lane on that position has exactly one earlier
lane there. The mutant fires it on the first take without a shared
position.

Row 2 (the triangle-side search of gw_enc) left the table when the uplink
channel interleaver moved to gw_enc_tri. Rows 39 to 44 were drawn over later
changes, one control and one datapath line each: rows 39 and 40 over the
16-row channel interleaver, rows 41 and 42 over the recovery write-out and
read-ahead, and rows 43 and 44 over the reject-queue credits of gw_sched and
gw_result. Row 41 changes the reset value of ret_half_q, a read-return
register of gw_recovery_fold. That register loads in every cycle, so it
differs only in the first cycle after reset, while ret_valid_q is low and
neither the write register nor done_half_q takes it. No output depends on
it and no invariant of the design fixes its reset value, and no test can
see it. The equivalence passes match registers by name and do not prove
it. No waiver is left in the table, and the row is listed as a survivor
(section 6). Row 43 narrows the room check of the scheduler's record
queue and is killed by ``sched_unit_reject_credit``, which checks from the
ports that a held reject leaves as soon as the reject queue allows. Row 32 is killed by
the scheduler's assertion ``half_join_live``. With that assertion removed,
``top_sched_orphan_loading_half`` passes, because a job that joins an
orphan loading half still gets correct LLRs.

Rows 45 to 53 were drawn over the lines that the L=16 build added or
changed in the sorter, the path manager, the gw_scl executor and the list
field function of gw_pkg, five in control and four in datapath logic.
gw_select, gw_construct, gw_sched and gw_host have no changed line that
the draw takes, so the list field function that gw_sched calls stands for
them. All nine are killed, rows 46 to 53 by ``path_sort_l16``,
``path_list_l16``, ``core_l16_mixed`` and ``sched_unit_l16``. Row 45
widens the list size compare of the sorter's output flags, so slot L takes
the infinite flag of its own candidate 2 L instead of being forced
infinite. The other sorter tests drive the slots at and above the list
size as infinite, as gw_path does, so only ``path_sort_l16_beyond`` and
``path_sort_handset_beyond`` drive those slots finite half of the time,
and the first kills the row. The draw now
skips simulation-only blocks and elaboration checks, and it proves a
waived row in the build of its test.

Rows 64 to 73 were drawn over the lines that the gating of idle path lanes
added or changed in rtl/scl, gw_path, gw_select and gw_ram_1p
(``mutants.py draw --since`` with the revision before the clock gate
wrapper and the column-group enables of gw_ram_1p, ``--files`` with the
gated files, seed 1401), five in control and five in datapath logic. Of
gw_ram_1p only the tile enable of the macro mapping and the group enable
of the flop mapping were candidates, and neither was drawn. Row 74 is not
drawn but set by hand. It removes the survivor-map term from the OR of the
page pointer gate enable in gw_scl, and the gate assertion ``ptr_gate_a``
kills it in ``scl_mixed_smallcell``. Rows 69 and 72 are killed in the same
way by ``syn_gate_a`` and ``metric_gate_a`` in ``path_list_handset``, and
row 65, a reset value of an early write enable of gw_scl_sram, by
``we_early_a``. Rows 66 and 68 are killed by the metric compares of
``path_list_handset`` and the SPC code-bit compares of
``scl_shortcuts_handset``.

Rows 67, 70, 71 and 73 turn the AND of a bank's write enable with its slot
term into an OR. A live slot's bank is then also written in cycles without
work, and an idle slot's bank is written by every operation of its kind.
Neither changes a result. The SCL testbench checks in every test that no
gate enable of a slot at or above the list size of the running job rises. It
takes the idle slots from the job it drives, not from the core.
``scl_idle_slots_handset`` runs only jobs below the list size limit, with
every shortcut, and kills all four. Row 64 mutates the flag of gw_scl that
marks the partial-sum read of a G operation. Only the attempt-tag check of
gw_scl_psum reads it, in simulation, so the mutant weakens that check and
changes no synthesized logic. The assertion ``sum_read_a`` of gw_scl, which
checks that every G operation at the lanes had its read flagged, kills it in
``scl_mixed_smallcell``. Rows 25, 37 and 38 left the table, because the
gating rewrote their lines as banks per slot (the metric registers of
gw_path, and the SPC path state and position compare of gw_scl_spc).

Rows 81 to 85 were drawn over the lines that the age order of the result
writer added or changed in gw_result and gw_result_age (``mutants.py draw
--since`` with the revision before that change, ``--files`` with those two
files, seed 1501). Only two of the nine candidate lines are datapath logic,
so a draw of six gave three control and two datapath rows. All five are
killed by ``result_writer_smallcell``. Rows 81, 82 and 84 corrupt the
older-source vector or the oldest flag of gw_result_age, and the assertions
``a_oldest_found`` and ``a_oldest_single`` fire first. Row 85 makes the
lower source of every waiting pair the older one, so sources that wait
together leave in index order, and ``a_pick_oldest`` of gw_result fires.
With the assertion macros compiled out, the testbench's own ready and
order checks still kill all four. Row 83 inverts the empty flag of the
reject entries, which feeds the idle output, and the idle check in reset
kills it. Row 78 (the pop of the old reject FIFO) left the table, because
each reject entry now leaves by its own bit of the age order. Rows 56, 58,
61, 62 and 77 moved with the rewrite and were killed again at their new
lines.

Rows 86 to 99 were drawn over the lines that the known payload bits added
or changed in the construct, scl, path, select, sched and result folders
(``mutants.py draw --since`` with the revision that added the known-bit
fields of gw_pkg, seed 1601), seven in control and seven in datapath
logic. Rows 100 to 106 are set by hand, one for each rule of the design
review (SR-KB-1 to SR-KB-3) that a slip would break. They take the known
flag of a table entry from its payload index instead of its CRC input bit
(100), drop the filler shift of segment 1 in gw_pkg (101), keep each
mismatch count on its slot at a fork (102), leave out the syndrome column
of a known value of 1 (103), write no path-memory row at a known leaf
(104), keep the counts over an adaptive restart (105) and fill the segment
2 count of the record from segment 1 (106). Row 72 was run again after its
line gained the count enable, and it is still killed by ``metric_gate_a``
in ``path_list_handset``.

Seventeen of the 21 new rows are killed by the test they name. The
construction rows 87, 88, 90, 94 and 97 fire ``a_known_entry`` or
``a_pack_overrun`` first, and with the assertion macros compiled out the
memory compares of tb_construct still kill all five. Row 100 is killed
only by the table compare of ``con_known_handset_all_bits``, because the
core takes a known leaf from the node map and not from the table. The
core rows fail on the mismatch count or status of a record, or on
``column_late_a`` and ``bits_left_a``. The rows of gw_scl_node, gw_sched,
gw_pkg and gw_result fail on the leaf penalties, the known bits of a
construction request and the record compare. Four rows survive. Rows 91 and 93
mutate the helper logic of the assertions ``a_known_entry`` and
``a_known_shortcut``, which synthesis removes with them. That logic is
not placed in a simulation-only block, so the draw takes it. Row 96
narrows the cast of a one-bit operand to a width that still holds it, a
form that the draw recognizes for literals only. The row is equivalent,
but gw_construct_pkg is a package, which the equivalence proof cannot
elaborate, so the row is listed as a survivor and not waived. Row 89
changes the reset value of row_wr_q of gw_path, which loads in every
cycle. The register then differs only in the first cycle after reset,
when it writes and counts one path-memory row. The first start clears the
count and every job writes its rows before its traceback reads them, and
no check looks at path-memory writes outside a job.

``make formal`` runs every SymbiYosys proof and fails on any failed,
undecided or timed-out proof. It prints one line per proof with its mode,
depth, engine, result and time. The proofs, their assumptions and the
arguments for each abstraction are given in the README of each folder under
formal/. The following table summarizes them.

.. list-table::
   :header-rows: 1

   * - Block
     - Property
     - Result
   * - Pending pool, 16 entries
     - Nothing lost or duplicated, ring reservations kept
     - k-induction, with two counting facts assumed (each ring count moves
       by its allocations minus its releases, and the ring counts add up to
       the occupancy). The facts are proven by k-induction for each group of
       four entries and, from those, for the whole pool.
   * - Pending pool, 4 and 8 entries
     - Same, without assumed facts
     - k-induction
   * - Core job queue
     - Nothing lost or duplicated, order kept, at a start lead of 1 (core
       queues, start one cycle ahead) and of 0 (encoder queue)
     - k-induction
   * - Attempt unit (gw_core_attempt), LMAX = 8 and 16
     - Attempt list sizes in the series of the specification, at most
       attempt_count attempts, restart exactly 4 cycles after a failed
       attempt below L, one done per start, no scheduler start while a job
       is held, nothing after reset
     - k-induction at depth 4, and a bounded run to depth 40 and a cover
       trace of a five-attempt job at LMAX = 16
   * - Path manager, L = 8
     - Exactly LMAX slots, each index once, parents valid, infinite flags
       consistent
     - k-induction with the sorter's proven contract assumed
   * - Path manager, L = 8
     - Normalization, metrics, sorted survivors
     - k-induction at the full metric width with the sorter's proven
       contract assumed. With the sorter itself in place, k-induction for L
       up to 2, and bounded to depth 9 for L up to 4 and depth 8 for L = 8,
       with small penalties.
   * - 16-to-8 sorter
     - The 8 best candidates under the tie rule, each once
     - Comparison matrix, rank count and select each proven by k-induction,
       with the signal between two parts cut. The select part runs at 32
       metric values, which covers any 16 keys.
   * - LLR page pointers (gw_scl), L = 8
     - Every complete stage's pointer names a page of its slot's lineage
     - k-induction, both builds
   * - LLR page reads (gw_scl), L = 8
     - Every read in a depth-first walk finds the page it expects
     - k-induction, both builds, with the pointer property assumed
   * - Path manager, L = 16
     - Fork latency, each slot once, parents live, finite count, infinite
       slots in order and past the list
     - k-induction at depth 7 with the sorter's proven contract assumed
   * - Path manager, L = 16
     - Normalization, metrics, sorted survivors
     - k-induction at depth 4 at the full metric width with the sorter's
       proven contract assumed
   * - 32-to-16 sorter
     - The 16 best candidates under the tie rule, each once
     - Comparison matrix, rank count and select proven by k-induction
       with the signal between two parts cut, the select part at metrics
       0 to 62 and the saturated value. The select part is proven in 14
       tasks over ranges of slots, or of candidates for the rule that
       every dropped candidate sorts after slot L - 1, with order checked
       between neighbouring slots.
   * - Candidate sorter, LMAX = 4 at a fork period of 4
     - Every sorter property through the three-stage pipeline
     - k-induction at the full metric width
   * - 16-to-8 sorter of the handset build
     - Equal to the sorter before the L=16 changes
     - Yosys equivalence passes (1,092 points)
   * - LLR page pointers (gw_scl), L = 16
     - As at L = 8, N up to 1,024, any legal order of operations
     - k-induction at depth 4 (32 s)
   * - LLR page reads (gw_scl), L = 16
     - As at L = 8, with the page memory, page register and node
       ownership properties
     - k-induction at depth 4 (41 s)
   * - Scheduler allocation, two and three cores (formal/sched,
       ``gw_sched_slots``, ``gw_sched_halves``, ``gw_sched_dispatch``,
       ``gw_sched_records``, ``gw_sched_cores``)
     - No job slot, half or result slot is handed out twice or to a core
       number at or above NUM_CORES, sharer counts stay consistent, every
       reserved result slot leaves the record queue once with RES_DEPTH
       of 4 and 8, and the whole scheduler pushes each core queue only
       for its own core
     - k-induction at depth 8 (slots, halves), 4 (records) and 1 (the
       one-cycle dispatch and core properties), each under 25 s, with
       cover tasks on core 2
   * - Age order of the result writer (formal/result, ``gw_result_age``)
     - With any ready vector, at most one pick, a pick whenever a source
       is ready, the pick is the oldest ready source with ties to the lower
       index, and the stored pair order is transitive
     - k-induction at depth 2 at 11 and 9 sources (about 38 s and 10 s),
       against a reference of ready ages in the harness

The pool and start queue properties, the watched descriptor included, also
run as concurrent assertions bound into the scheduler unit testbench
(``sched_unit_handset``, ``sched_unit_smallcell`` and
``formal_sched_pool_check``).

5. Coverage
===========

5.1 Method
----------

``make coverage`` builds every simulation test with Verilator line and user
coverage of rtl/, runs it and merges the data files with
``verilator_coverage``. The per-unit figures are read from the lcov data
that ``verilator_coverage --write-info`` writes from the merged file, and
the cover points from its ``--annotate-points`` listing of each test. The
cover points of section 3 are cover properties in dv/cover, bound into the
units they observe, and the summary in build/coverage/summary.txt reports
each one as hit or missed at the place that section names. The SPC points
extend that list: SPC nodes taken as a shortcut and walked, SPC nodes with
each list size class (1, 2, 3 to 4 and 5 to 8), and x_p flipped at entry,
by a fork and before a fork (core and top level). The tests of the L=16
build are included, and its points count only in its own tests. The
three-core points count only in tests of the small-cell build.

The goal is 90 % of lines and of branches for rtl/ as a whole, for each
unit and for the files with clock gates of gw_scl, gw_path and gw_select,
over all builds together. A run also fails when one of the units that
``scripts/coverage.py`` lists as changed or gated (``CHANGED_UNITS`` and
``GATED_UNITS``) has no line or no branch records. The summary gives lines and
branches per build for information. Excluded regions and their reasons are
listed in dv/cover/exclusions.txt, and the method and the meaning of each
figure in dv/cover/README.md. A rule that names lines by number also holds
their expected source text, and ``scripts/coverage.py`` stops before any
test runs when a line no longer holds it. Toggle and expression coverage
are not collected.

Where the machine is short of time or memory, ``make coverage
COV_ARGS=--reduced`` runs only the tests that dv/cover/unit_tests.toml
lists per unit. The list is written by ``scripts/coverage.py --report
--choose`` from the data files of a full run, and it is held to the same
goal and the same unit figures. Only a full run checks the plan cover
points and that every exclusion matches a record.

5.2 Figures of release 1.5
--------------------------

The figures below were measured with ``make coverage COV_JOBS=4`` on
commit 584e8b9, the release 1.5 tree with the gate cover points bound in the
units that own the enables (section 5.3). It ran 381 simulation tests,
143 of the handset build, 154 of the small-cell build, 70 of the L=16
build and 14 of the layout build, in 84.3 minutes, while the seed sweep,
a CI run and the gate-level and power runs shared the 8 cores. The two
tests that failed in their coverage images are the listed known issues
``core_l16_gate_pairs_seed101`` and
``recovery_rate_uplink_sweep_smallcell``. The run passed.

The following table gives the figures per unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Cover points
   * - common
     - 190 of 193
     - 79 of 83
     - 1 of 1
   * - construct
     - 623 of 623
     - 320 of 320
     - 16 of 16
   * - core
     - 57 of 57
     - 55 of 55
     - 22 of 22
   * - enc
     - 393 of 395
     - 253 of 254
     - 9 of 9
   * - host
     - 445 of 445
     - 276 of 277
     - 1 of 1
   * - intake
     - 278 of 278
     - 267 of 267
     - 3 of 3
   * - path
     - 284 of 285
     - 189 of 195
     - 19 of 19
   * - recovery
     - 591 of 597
     - 414 of 419
     - 12 of 12
   * - result
     - 502 of 502
     - 334 of 334
     - 7 of 7
   * - sched
     - 798 of 799
     - 532 of 533
     - 8 of 8
   * - scl
     - 644 of 653
     - 433 of 454
     - 14 of 14
   * - select
     - 360 of 362
     - 270 of 275
     - 10 of 10
   * - top
     - 26 of 26
     - 14 of 14
     - 12 of 12
   * - All of rtl/
     - 5,191 of 5,215 (99.5 %)
     - 3,436 of 3,480 (98.7 %)
     - 134 of 134

gw_top now has records of its own, because it registers the construction
and recovery writes at each core boundary. The files with clock gates are
counted again in the following table.

.. list-table::
   :header-rows: 1

   * - Files
     - Lines
     - Branches
   * - gw_scl, gw_scl_node, gw_scl_psum, gw_scl_regs and gw_scl_spc
     - 476 of 485 (98.1 %)
     - 311 of 332 (93.7 %)
   * - gw_path
     - 203 of 204 (99.5 %)
     - 142 of 148 (95.9 %)
   * - gw_select
     - 220 of 222 (99.1 %)
     - 158 of 163 (96.9 %)

Every unit and every group of gated files meets the goal, and all 199
cover points of the plan were hit at their place, the 28 of list sizes 9
to 16 among them. Counted over the tests of one build alone, the lowest
figures are the L=16 encoder (87.5 % of branches) and intake (93.9 % of
lines, 90.2 % of branches), and the handset recovery unit (95.5 % of
lines). Those per-build figures are given for information.

The reduced list in dv/cover/unit_tests.toml was chosen from these data
files and holds 16 tests in 13 images. With ``make coverage COV_JOBS=3
COV_ARGS=--reduced`` it ran on the tree that holds the cover points of
section 3 and the age-ordered result writer in 10.2 minutes, with a peak
of 5.8 GB, and every unit and group of gated files met the goal (lowest
figures scl 94.9 % and its gated files 93.1 % of branches, and recovery
94.5 % of lines).

5.3 Cover points of releases 1.4 and 1.5
----------------------------------------

The cover points that section 3 adds for releases 1.4 and 1.5 were run in
coverage images of their own, on the tests below. The age-order points
ran on the result writer with the age matrix, the others on commit
1db4694. The following table gives each point and the tests that hit it
at its place.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Place
     - Hit by
   * - Placement decided by a core free now, by a core without a bound job
       waiting and by the earlier predicted finish, and the tie among free
       cores
     - scheduler
     - ``sched_unit_core3_ties`` (all four), ``sched_unit_core3_wrap``,
       ``sched_unit_smallcell``
   * - The same
     - top level
     - ``top_core3_place_base`` and ``top_core3_burst`` (free now,
       finish), ``top_core3_stale`` (waiting), ``top_core3_cpl_full`` and
       most small-cell top-level tests (tie among free cores)
   * - Tie on equal predicted finishes
     - scheduler, top level
     - ``sched_unit_core3_ties``, ``top_core3_cpl_full``
   * - Results of three cores ready at the writer in one cycle
     - result writer, top level
     - ``result_writer_core3_meet``, ``result_writer_hold_smallcell``,
       ``top_core3_cpl_full``
   * - A record taken ahead of a younger one from a lower-numbered
       source, and a wait count at half its bound
     - result writer
     - ``result_writer_hold_smallcell``, ``result_writer_hold_handset``,
       ``result_writer_core3_meet``
   * - An encoder record ahead of a later core record
     - result writer
     - ``result_writer_hold_handset``, ``result_writer_stall``,
       ``result_writer_core3_meet``
   * - A reject record ahead of a later core record
     - result writer
     - ``result_writer_hold_handset``, ``result_writer_hold_smallcell``,
       ``result_writer_core3_meet``
   * - Each kind of gate enable rising during a decode and staying low
       through one
     - core, top level
     - ``core_handset_gate_pairs``, ``core_handset_mixed``,
       ``top_gate_ctrl_smallcell`` (all eight), ``top_core3_place_base``
   * - CTRL bit 5 set and cleared while a core decodes
     - top level
     - ``top_gate_ctrl_smallcell``

The gate points are bound into each unit that owns the enables (gw_scl,
gw_scl_node, gw_scl_psum, gw_scl_spc, gw_path and gw_select), with port
connections to the unit's own signals. They are not bound into gw_core by
hierarchical name, because Verilator 5.052 sizes a hierarchical name inside
``$bits`` of the bind parameters at the default LMAX of 8 of the gw_scl
submodules, so the gate assertions of the L=16 build fire as soon as a slot
above 7 writes. The stage-register enables are rebuilt in the cover module
of gw_scl from the write port that gw_scl drives, because gw_scl_regs has no
start input. In the units without a busy output an attempt ends at the next
start, so the last attempt of a test gives no hit of a point that a gate
stays low.

5.4 Exclusions and missed lines
-------------------------------

Every numbered rule gives the source text of its line, or of the first
and last line of its range. The coverage script compares it with the
source, ignoring white space, before any image is built, and
``scripts/coverage.py --check-exclusions`` runs that check alone. A rule
whose line moved therefore fails the run instead of excluding other code.
Functions that run at elaboration only are named rather than numbered, so
they follow their code.

In the release 1.5 run of section 5.2, the 24 lines never hit are the
following.

- gw_enc, the drop of a loaded encode job before its start (``drop_i``
  in the loaded state, two lines), and gw_sched_enc, the setting of
  ``drop_pending_q`` on a release that cannot drop in the same cycle.
- gw_pkg, three case items of ``crc_length`` that only return, which
  Verilator never counts.
- gw_recovery_fold, the setting of ``lane_clash`` (two lines), and
  gw_recovery_merge, the case items of ``reduce`` that only return, which
  Verilator never counts.
- In the simulation-only attempt-tag checks of the gated banks of
  gw_path, gw_select, gw_scl_node, gw_scl_psum and gw_scl_spc, the arms
  that flag a stale tag. They fire only on a fault that their assertions
  report. Unlike those of gw_scl, these blocks are not excluded.

Of the 45 branches never taken, 32 are the same stale-tag arms. The other
13 are the following.

- gw_pkg, the clamp of ``code_params`` to the minimum code length and the
  taken arm of ``list_size_of``, whose point Verilator places after the
  return as for its line.
- gw_ram_1r1w, the arms of ``write_tile`` and ``read_tile`` for arrays
  deeper than one macro.
- gw_enc, the result port held not ready in the report state, and
  gw_enc_mem, a read burst cut to ``MAX_BURST``.
- gw_host_fetch, a descriptor read request (``ar_valid_q``) held while the
  memory port is not ready, and gw_sched_slots, a job that finishes and is
  released in the same cycle while its slot is still being built.
- gw_recovery_fold, the lane clash check (three arms), and
  gw_recovery_merge, the two arms of ``clamp``, which only return, as for
  the case items of ``reduce``.

gw_result and gw_top miss no line or branch.

5.5 Tests added for coverage
----------------------------

The tests added for coverage in release 1.1 are the following. Their
expected values come from the model (decodes and encodes) and from the
register rules of the interface specification (section 4.4).

.. list-table::
   :header-rows: 1

   * - Test
     - Reaches
   * - ``top_cover_page_bursts`` (both builds)
     - An encoder payload read, an encoder write and an accumulate read of
       the intake split at a 4 KB page, and a write-response error while
       the encoder still writes
   * - ``top_cover_tag_cfg_strobes``
     - TAG_CFG writes with byte lanes 0 or 3 alone
   * - ``top_cover_ring_off_full_slot`` (both builds)
     - A ring enable cleared while a fetched descriptor waits for the pool
   * - ``top_cover_result_backpressure`` (both builds)
     - Rejected descriptors between short decodes at 95 % write
       backpressure
   * - ``core_handset_spc_lists``
     - SPC decodes drawn at L = 3, 5, 6 and 7

Releases 1.4 and 1.5 add no test for coverage, since every changed unit
meets the goal with the existing tests.

6. Known issues
===============

Each line gives an item that is missing, failing or unmet, and the reason.

- ``make synth-top`` with the reset checks and slack gates of this tree
  passed in the handset build (+349.9 ps, TNS 0, reset recovery and
  removal met at both corners, README.md, section 4). In the small-cell
  build the own runs of gw_core, gw_enc and gw_sched passed (+525.2 ps,
  +375.1 ps and +324.7 ps, the reset figures as in the handset build),
  but its gw_top run and every run of the L=16 build were stopped
  unfinished after 3.5 hours on a machine shared with other runs, the
  second attempt of this release. So the small-cell and L=16 builds of
  release 1.6 have no gw_top figure, and the reset pins of their gw_top
  logic and of the L=16 units have no recovery or removal check.
- The seed sweep of the random tests of release 1.6 was started at two
  jobs and stopped unfinished. It showed that the stimulus search of the
  handset known-bit adaptive scenario (``known_search`` in
  dv/top/gen_known.py) can fail at some seeds, because the DCI code at
  E = 432 ends at attempt 3 of L_1 = 3 in about one of 2,000 frames of its
  SNR window. That is a limit of the generator, not a design fault, and
  it is not yet repaired.
- ``make coverage`` (with cover points for each leaf kind in each node
  context, each mask position class, a nonzero mismatch count and known
  bits in adaptive attempts) has not finished on release 1.6. A run was
  started and stopped after 156 of its tests, because it could not end
  within the time of this release beside the synthesis runs. The release
  1.5 figures below are of release 1.5 RTL.
- Before placement the synchronized reset is one unbuffered net, so the
  synthesis runs give it a budget for the buffer tree that placement
  builds (400 ps at WC, 10 ps at BC, syn/README.md) in place of its own
  delay. Its recovery and removal slacks there test that budget, not a
  built tree. The reset's own tree is timed only in the layout of
  gw_core, where recovery and removal are met at both corners.
- Mutant rows 89, 91, 93 and 96 of the known payload bits survive. Row 89
  changes the reset value of ``row_wr_q`` of gw_path, which writes one
  path-memory row in the first cycle after reset, and no check looks at
  path-memory writes outside a job. Rows 91 and 93 weaken lines of
  gw_construct that feed only simulation assertions. Row 96 is
  equivalent, but the equivalence proof cannot elaborate a package, so
  it is not waived.
- PBCH with known bits is decoded at the top level in the handset build
  only, the one build with PBCH decoding. The other builds run the
  combining scenario on UCI codewords.
- A known value that is wrong can still end in a pass with a short CRC (4
  of 120 model jobs with every value inverted passed, each with a nonzero
  mismatch count, ``make test TESTS=model_known_decode``), so the count,
  not the status alone, tells a host that a known field disagreed with the
  channel.
- Hierarchical timing (``make synth-top``) checks setup at the slow
  corner before placement. On release 1.5 every build passes 2.604 ns:
  the handset build has +329.5 ps, TNS 0, and the L=16 build +420.7 ps,
  TNS 0, both with the worst path inside gw_recovery (col_top_q to the
  fetch window or reserved_q), and the small-cell build with three cores
  +380.5 ps, TNS 0, worst path again inside gw_recovery. The gated gw_core has
  +790.1 ps (handset), +415.7 ps (small-cell) and +548.9 ps (L=16) in its
  own run, the last from the 16-slot pipeline register of gw_scl to a
  node LLR register, so the clock gates at LMAX = 16 are timed. gw_result
  with its age order has +1,164.2 ps (handset), +1,000.1 ps (small-cell)
  and +1,138.1 ps (L=16) inside the unit. The release 1.5 hierarchical
  figures are of release 1.5 RTL, not of this tree. The 32-to-16 sorter is
  timed before placement only, because the routed layout is of the
  reduced layout build.
- The record order of the result writer is checked at the top level from
  windows, because the ports show neither the ready cycle of a record nor
  its source. A DEADLINE reject becomes ready only after its descriptor
  has entered the pool (interface specification, section 6.2), and the
  entry bound of the testbench counts the jobs ahead on the reject's own
  ring only. Descriptors of higher-priority rings that enter first add two
  cycles each, which the 64-cycle margin of the window covered in every
  run but which the ports cannot bound. In ``top_core3_writer_order`` four
  reject windows are 1,688 to 3,919 cycles wide, so the order of those
  rejects is checked loosely there, and ``top_core3_writer_order_reject_ring``
  (rejects alone on a ring, windows of 54 cycles) checks it tightly. Ties
  between cores finishing in the same cycle are rare in these scenarios,
  segmented records are not in them, and the order check runs only in
  scenarios that enable it (``cfg writerorder``).
- An adaptive segmented job whose segments ran on two cores is checked at
  the top level only by a bound (its predicted finish may exceed its
  actual finish by at most the larger early finish of its segments),
  because the record's two finishes can come from different segments
  whose starts the ports do not show. The exact finish of each segment is
  checked by the ``segtime`` scenarios, which place both segments behind
  known jobs.
- The model of placement and utilization (model/gwmodel/schedule.py)
  takes its front-end times from estimates of the plan, not from the
  design. A placement scenario is accepted only when its placement is the
  same over front ends from half to three times those times, but the
  utilization figures of the model depend on them.
- From the post of 40 short UCI jobs to their last completion, three cores
  are 89.1 % busy (``top_dr7_uci_utilization``),
  in line with the bound of design review SR-CORE3-3. From each core's
  first start to its last finish they are 98.8 to 99.0 % busy.
- The scheduler unit test of equal finishes (``sched_unit_core3_ties``)
  sets up equal finishes from the admission spacing of its own testbench,
  and fails rather than passes if that spacing changes.
- The mutant rows of release 1.5 were drawn from the changed lines of
  the scheduler, result writer, recovery and host units. No changed line
  of gw_construct carries an operator of the draw, and the boundary
  registers of gw_top are not in a unit folder, so neither has a row.
- Mutant row 59 (the adaptive mark of a core in the predictor) was
  killed by ``sched_unit_smallcell`` up to release 1.4. With three cores
  that traffic always finds a core that no adaptive job holds, so the row
  names ``sched_unit_l16``, which kills it. Of the three-core top-level
  tests, ``top_core3_segmented`` and ``top_adapt_segmented_smallcell``
  kill it as well (an adaptive job whose segments run on cores 0 and 1
  starts late), and the other core3, placement and adaptive small-cell
  tests run against it pass, because a job on one core is released before
  it could start.
- Synthesis memory (design review SR-L16-5): on release 1.5 the L=16
  gw_core took 84 minutes at a peak of 6.1 GB, beside other synthesis runs,
  against 20 minutes at 2.8 GB for the handset gw_core and 32 minutes at
  2.9 GB for the small-cell gw_core, so no split for synthesis is needed
  (``make synth SYN_TOP=gw_core SYNTH_ARGS=-noabc``, README.md,
  section 4).
- ``make synth-top`` checks setup at the slow corner and the reset's
  recovery and removal against its budget, and no data hold. Hold across
  unit boundaries is checked only where a layout runs (design review,
  SR-TIM-2), because the models of write_timing_model keep one corner.
- The tag state and reader counts between gw_intake and gw_sched are
  registered where they enter each unit. The race rule of the specification
  (section 6.3) depends on two fixed values, the intake's three-cycle hold
  after a segment's writes and the three cycles a new pool entry spends
  before it can be selected. The second is asserted in simulation, the first
  only checked by the intake unit testbench.
- The default ``make synth`` does not finish on gw_sched, because yosys' own
  abc pass runs for more than 25 minutes on the pool. Every synthesis
  figure is taken with SYNTH_ARGS=-noabc.
- Area of gw_core in its own run (README.md, section 4): on release 1.6
  (commit 9979a85) a handset core is 708,725 cells. On release 1.5, with
  the clock gates, a handset core was 703,091 cells, a small-cell core
  765,736 and an L=16 core 2,226,258 (about 2.9 times the small-cell
  core, most of it in gw_scl), all with the SPC unit (the SPC unit alone
  is 79,118 cells, ``make synth SYN_TOP=gw_scl_spc``). The page crossbar
  and the F/G lanes were not narrowed. The four-job read-ahead and takes
  across columns took gw_recovery (small-cell, ``make synth
  SYN_TOP=gw_recovery SYNTH_ARGS=-noabc``) from 146,853 to 161,310 cells,
  and the lane merge and 64 staging banks of release 1.3 to 214,946 cells
  (20,870 of them in gw_recovery_merge, most of the rest in the
  lane-to-bank crossbar), with +366.9 ps of slack (+424.5 ps before).
- Rate recovery with the channel deinterleaver and repetition merges the
  lanes of a take that fold onto one position and stages into 64 banks, so
  the four cases of ``recovery_rate_uplink_repeat_smallcell`` reach 8.4 to
  11.9 LLRs per cycle and that test passes at three seeds. The sweep over
  every E from N + 1 to 4 N at N = 32 and 64
  (``recovery_rate_uplink_sweep_smallcell``, a known issue in its test
  list) still finds two misses at N = 32. With E of 37 to 39 a take spans
  at most two columns of the interleaver triangle, so these jobs need five
  takes against four write-out cycles (7.4 to 7.8 LLRs per cycle). With
  E = 34 a job whose LLRs start at byte 15 of a read beat gets a first
  take of one LLR, because its second beat reaches the read window a cycle
  late (7.85, one seed in about twenty). Above N = 64 a take still stops
  at a shared staging bank. The rate tests use a fixed read latency of 8
  cycles without stalls.
- The UCI encoder's channel interleaver reads 16 rows of one column per
  cycle, so it averages 14.1 bits per cycle at E = 8,192 (632 cycles for the
  whole encode) and not the 64 of the other encoder stages. It grew gw_enc
  from 96,777 to 134,353 cells, with +185.7 ps of setup slack on the
  unchanged CRC path (``make synth SYN_TOP=gw_enc``).
- Only two jobs can share one recovered-LLR half at a time, because a job
  joins a half only when it gets a job slot on that core. Further jobs on
  the same key recover again.
- The descriptor fetch hands one descriptor to the pool every two cycles and
  keeps at most two fetches in flight per ring.
- With the sorter itself in place, the path manager is proven only by
  bounded runs for L above 2 (depth 9 for L up to 4 and depth 8 for L = 8,
  with small penalties), because k-induction of the combination did not
  finish in 10 minutes. At L = 8 it is proven by induction with the
  sorter's proven contract in place of the sorter, and the 16-to-8 sorter
  is proven in three parts, not as one property set. At L = 16 a bounded
  run with the 32-to-16 sorter in place did not get past step 5 in 7
  minutes, so gw_path at L = 16 rests on the sorter's contract and the
  sorter proofs alone. The select part of the 32-to-16 sorter is proven in
  tasks over ranges of slots or candidates, because one task per property
  took up to 10 minutes on a loaded machine. Neighbour order gives the full
  order because the key is a strict total order.
- The pool and start-queue checkers run in the scheduler unit tests only,
  not in the top-level tests, to avoid another tb_top build.
- Mutants: two rows are waived as equivalent (29 and 34). Row 34 narrows
  the cast of a constant that still fits, and its equivalence is proven at
  the default parameters only. Row 21 left the table, because the lane
  merge rewrote its line. Row 41 is a listed survivor with neither a test
  nor a proof, because it changes a reset value seen only while its valid
  is low (section 4). Row 55 is killed only by the assertion
  ``three_without_two`` of gw_recovery_merge, because its line drives a
  cover property and no output. The draw skips a cast width made wider.
  Row 32 is killed only by the
  scheduler's assertion ``half_join_live``, so no check at the ports sees
  that fault. Row 50 is killed only by the assertion ``sram_wr_early_a``
  of gw_scl. Its line was drawn from the design logic, but after the
  stage-memory requests were moved a cycle ahead it became the
  simulation-only reference of that assertion, so the row no longer
  mutates the design. It stays in the table, because rows leave only when
  their line is gone. Row 64 is killed only by the assertion
  ``sum_read_a`` of gw_scl, because its line feeds a simulation check and
  no synthesized logic. No mutant row covers the idle-slot terms of the
  gate enables of gw_path, gw_select and the stage-memory columns. Faults
  planted there by hand in a copy (four at once) were caught by the
  idle-slot checks of tb_core, and by no other check of tb_core.
- ``make coverage`` passed on release 1.5 (section 5.2) and has not run
  on release 1.6. The gate cover points of the L=16 build are measured,
  because they are bound into the units that own the enables (section
  5.3). Toggle and expression
  coverage are not collected. Verilator never counts case items or if arms that only return, so the
  arms of ``crc_poly`` (gw_enc) and ``pc_rotate`` (gw_path) are excluded
  and those of gw_pkg and gw_recovery_merge are counted as missed. The
  simulation-only attempt-tag checks of gw_path, gw_select and the gated
  gw_scl submodules are counted, unlike those of gw_scl, and their
  stale-tag arms are never taken.
- The error-rate bound was measured on two codes (DCI at N = 512 and UCI at
  N = 1,024, both with E = N) over BPSK and AWGN, with and without the SPC
  shortcut. Codes with puncturing, shortening or repetition were not
  measured. Each crossing is known to about 0.03 to 0.05 dB. At L = 16
  (``make bler BLER_L=16``, 137,800 frames, UCI at N = 512 and 1,024) the
  fixed-point model is 0.008 dB (N = 512) and 0.006 dB (N = 1,024) above
  floating point at 1 % BLER with SPC off, and 0.007 dB at both with SPC
  on, which is within the accuracy of the run. No path metric was clipped,
  and the largest live metric was 391.
- SPC equivalence with ties: on equal magnitudes the SPC shortcut and the
  full tree can keep different words at the same metric (alpha = (-6, 4, 4,
  8) at L = 1 gives 1100 and 1010, both at metric 4). As for design review
  DR-1, equivalence is claimed for tie-free decodes only, and tie-affected
  decodes are listed apart. Ties become more frequent with L. With L up to
  16, ``model_spc`` finds 59 tie-affected random-code decodes (1 differing)
  and 334 single nodes with ties (25 differing), against 0 mismatches on
  283 tie-free codes and 2,875 tie-free nodes.
- The SPC shortcut is off after reset (CTRL bit 4 is 0), so a host must set
  it to get the shorter decode times.
- The layout (``make pnr``) is of the reduced core (8 lanes, L up to 2, N
  up to 128) with its 32 clock gates. It ran on commit 15e2069, whose
  gw_core sources equal this tree's, with a hold margin of 10 ps and the
  reset timed like every other port, and met every sign-off criterion
  (hold at BC +17.1 ps, reset removal at BC +66.0 ps). Detailed routing
  holds more than 20 GB (README.md, section 4), close to the 24 GB of the
  build machine, so it needs swap or a larger machine.
  The 16-lane core (N up to 256) was not routed. In the routed core
  ``busy_o`` follows ``start_i`` through four gates in the same cycle, so
  that output is not a flop output.
- The gate-level core test runs on the routed netlist without delays (no
  SDF) and uses the Verilator flop models of dv/gate instead of the
  library's flop primitives, which Verilator 5.052 evaluates wrongly (a
  flop takes the value its source flop gets on the same edge). Flop X
  behaviour is checked only by the Icarus reset check. The case has four
  jobs at L = 2 and no SPC node.
- ``make gatesim`` and ``make power`` ran on the routed netlist of commit
  15e2069. The activity files for ``make power``
  cover the whole run of four jobs at N = 32 to 128, reset and loading
  included.
- Build values are checked over their ranges (interface specification,
  section 10) by elaboration only (``make elab``). Simulation covers the
  handset, small-cell, L=16 and layout builds. The 16-lane layout values
  used before (N up to 256) are elaborated only, and so is a fork period
  of 4 with LMAX of 8 or less (corner ``fork_4_core``).
- The layout build decodes UCI only up to N = 128, and gw_core does not
  reject a larger code.
- gw_ram_1p's macro path holds no copy of the read word, unlike the
  fakeram simulation model of the platform. Which users read the word
  later than the cycle after the read was not checked. gw_recovery_fold
  reads a row in the cycle it writes it and discards that word, so
  gw_ram_1r1w covers that case instead of asserting against it.
- The top-level scenario generator has no layout build, so the layout
  configuration is tested by the core, SCL and path unit tests only.
- ``top_tim_stream_reader_race`` checks that one offer distance separates
  LLR_TAG from a held segment, not that it falls exactly one cycle after
  pool entry, because the specification does not give the delay from a
  descriptor's last read beat to pool entry. Bursts reordered within one
  memory ID are found only through the data they carry. The stream tests
  also passed on the RTL before the registered TREADY, so they were not
  shown to catch a broken registered TREADY.
- The 10-minute aim for CI is not met. On commit 956c5d8 of release 1.6
  a clean ``.ci/run`` with an empty HOME passed in 64.7 minutes on 8
  cores while gate-level, power and synthesis runs shared the machine:
  lint and elaboration 14.6 minutes, 462 tests and 2 listed known-issue
  tests 52.1 minutes, 71 proofs beside them, and the mutant runs after
  the tests (87 killed, 5 listed survivors, 2 waived rows proven
  equivalent). Each proof may take ``FORMAL_LIMIT`` seconds of wall-clock
  time (Makefile).
- In the generated core cases the L = 2 tie of design review DR-1 does not
  change the reported path, so only the L = 1 tie shows a difference
  between the walks in the RTL tests.
- With the shortcut enables rewritten while jobs are in flight, a segmented
  UCI job can decode its first segment with the old and its second with the
  new enables (interface specification, section 4.3), so
  ``top_spc_ctrl_switch_smallcell`` accepts either setting for each
  segment.
- tb_top does not check the READY and VALID outputs at the first clock edge
  after power-on. With 5 of 8 Verilator seeds some of them are still high
  after rst_ni falls at the start of the run and clear only at that edge.
  The cause was not found in the RTL. A likely one is that Verilator does
  not see the first fall of rst_ni as an edge, so the asynchronous reset
  branches first run at the clock edge. In mid-traffic the outputs clear
  without a clock edge (``top_reset_clock_stopped``), but only READY
  outputs were high when the clock stopped there, so the asynchronous
  clear of the VALID outputs is not shown.
- ``top_spc_deadline`` keeps its fixed outcomes at least 4 cycles from the
  admission limit, because identical isolated jobs differ by 1 to 2 cycles
  from post to finish (random AW and W order on the register port).
  Admission with the finish exactly on the deadline was seen, but a
  rejection one cycle past it was not measured.
- With the reject-queue credits, admission pauses while all four entries
  of the reject queue are taken (interface specification, section 7).
  Nothing checks at elaboration that the credit count is at least 2.
- The intake unit testbench's memory model is written with blocking
  assignments in one process and read in others. The buffers of different
  tags never overlap and no address is read in the cycle it is written, so
  no race was seen, but the model is not race-free by construction.
- ``host_arb_4k_assertion`` builds a second copy of the handset tb_gw_host
  model that the test runner also builds.
- The SR-4 test jumps the cycle count by more than 2^31 while the block is
  idle instead of simulating that many cycles.
- Adaptive list size: the requirements' invariant that predicted and
  actual finish agree holds for fixed-list jobs, those that fall back to a
  fixed list included. For an adaptive job the record's predicted finish
  is the worst case S + D_w, and the actual finish is checked against the
  exact relation word 2 = word 1 - (a - k) (D + 4) of the specification
  (section 5.3, design review SR-ADL-8) on every record of every
  top-level test, and against k D + 4 (k - 1) from the start in the core
  tests.
- An adaptive blind search is slower than one with a fixed list, because
  a candidate without a codeword runs every attempt (design review
  SR-ADL-1). ``top_adapt_pdcch48`` counts the DEADLINE records of 40
  adaptive candidates (15 at a 20,000-cycle budget) but sets no limit on
  them, and a candidate that fell back to a fixed list cannot be told at
  the ports from one that ran every attempt.
- The false-pass rate on noise rises with adaptive list size (design
  review SR-ADL-5). ``make bler BLER_FIRST=1`` measured 12.9 % against
  12.1 % for the CRC-6 UCI code and 0.630 % against 0.355 % for CRC-11 at
  L = 8 (40,000 noise frames per code), and none for the CRC-24 DCI code.
  The noise run was made at L = 8 only, and the error-rate sweep of the
  adaptive decoder uses the two codes of the fixed-list sweep.
- The admission hold releases a held job 8 cycles before it would first
  get the worst-case start of the job ahead. The specification says that a
  held job never starts later than without the hold. The scheduler meets
  this unless more than four other admissions use the predictor in those 8
  cycles, which was not shown to be impossible and is not proven. The
  top-level hold tests check that a held job starts 8 to 20 cycles after
  the early finish, a range rather than an exact cycle, because the
  specification gives no exact figure.
- On an idle block the top-level testbench accepts the finish of a
  segmented adaptive job if it fits either segment, because the core of
  each segment is not visible at the ports. The exact check runs only in
  the rounds of ``top_adapt_segmented_*`` where both segments wait behind
  known jobs. The resets of ``top_adapt_reset`` aim at a restart gap from
  a reference job's timing, and whether one fell exactly in the gap is not
  visible at the ports. The random adaptive mixes run two seeds per build.
- In the L=16 build every information bit costs one cycle more than in
  the small-cell build, whatever the job's L (interface specification,
  section 3.8). The rate-1/2 UCI decode of N = 1,024 takes 2,617 cycles
  (2,522 with SPC) against the 3,500-cycle target. With every shortcut
  off it takes 4,706 cycles (4,194 in the small-cell build), so in both
  builds the target holds only with shortcuts enabled (``decode_cycles``
  of the model, model/README.md, section 8).
- At 20 dB the largest live path metric reaches 3,968 at L = 8 and at
  L = 16 alike, without clipping, so the 12-bit metric keeps only a small
  margin at high SNR.
- The routed layout is of the reduced layout build, so the 32-to-16 sorter
  and the 16-slot core are timed before placement only. gw_select alone in
  the L=16 build (``make synth SYN_TOP=gw_select SYN_BUILD=l16
  SYNTH_ARGS=-noabc``) has +851.1 ps of register-to-register setup slack
  (the 16-slot passing-minimum tree), +769.4 ps over all paths, and 30,987
  cells. gw_path alone (``make synth SYN_TOP=gw_path SYN_BUILD=l16``) has
  105,322 cells, of which 44,484 in the sorter, and +1,125.6 ps of slack,
  with +1,382.4 ps on the rank count and select and +1,711.8 ps on the
  comparison stage.
- gw_select has no unit test of its own and is checked through the core
  tests, and its fork timing assertions run in simulation only.
- Expected decode cycle counts and finish predictions come from the model,
  so an error in the cost table that the model and the RTL share would not
  show in simulation. In a build with a fork period above 3 the top-level
  generator checks that every model decode takes K cycles per segment more
  for each added fork cycle, and ``model_l16`` checks the fork-dependent
  entries against the interface specification (section 3.8).

- Gating of idle path lanes: the proofs of the gate-enable rule hold by
  construction, because every gate enable is the OR of its bank's write
  enables. They keep that rule from being broken later. That a gated bank
  holds correct values rests on the tests and on the page and slot proofs,
  which see a transparent gate. The gw_scl gate proof runs at the handset
  and layout parameters only, because the L=16 task took 186 s.
- The attempt tags of design review SR-GATE-2 hold the attempt of a bank's
  last write, so a stale value written earlier in the same attempt is not
  found by them. In gw_scl the page tags also hold the tree node, which
  catches that case for the LLR pages.
- The SCL unit testbench compares the penalties, the SPC fork views and
  the SPC code bits of the slots below the list size only, because the
  outputs of gated slots hold their last values, which the sorter masks.
  It also fails when a gate
  enable of a slot at or above the list size rises. The core testbench
  fails when a gate enable of gw_path or gw_select for a slot at or above
  the running attempt's list size rises outside the attempt's start cycle,
  or when a stage-memory request reaches a column of idle slots without
  CTRL bit 5. It plans the attempts from the job word and the model's
  attempt length, and fails when the core's attempt starts leave that
  plan. In the layout build both slots share one column, so no column is
  checked there.
- Slots at or above the list size write undefined values into the shared
  path-memory rows and u-words (their decision-node registers are never
  written after reset). Traceback reads only slots below the list size.
- Not gated by slot: the recovered-LLR buffer, the path memory, the sorter
  and the selection pipeline, which all slots share, and the node LLR copy
  per lane group, because its zero lanes above the node length feed the
  Rate-0 and repetition sums. The activity figures of
  ``make test TESTS=gate_stats`` count the registers behind the gates
  only, with each gate's size as its BITS parameter gives it.
- Two testbench probes count gated clock pulses (dv/gate_stats, bound in
  tb_top and tb_core, and dv/unit/core/tb_core_gates.sv, which also fails
  a gate that is not held on with CTRL bit 5). They overlap.
- That a write to CTRL bit 5 takes effect from the second cycle after it
  is not visible at the ports and is not checked.
- At seed 101, ``core_l16_gate_pairs`` starts job 17 (L = 1 after L = 8)
  one cycle after its early spacing target
  (``core_l16_gate_pairs_seed101``). Job 15, in the same job slot, has a
  923-bit payload, and its slot is freed 1,149 cycles after its finish,
  once its traceback and result are done, so the tables of job 17 are
  written too late. The ``--min-cycles`` bound of the case generator covers
  the table writes only. The interface specification leaves the traceback
  and the result hand-over untimed (sections 5.4 and 6.5) and gives no
  cycle at which a job slot is free again, so neither the spacing nor the
  expected start can be derived without taking the figure from the RTL.
  Seeds 102 to 120 of the same test start every job on target.
- In the random core runs with early spacing (``core_*_gate_random``),
  7 of 48 small-cell and 8 of 64 L=16 jobs do not start back to back,
  because the tables of the next job are not yet built after a short
  decode. The pairs use longer first jobs, and every pair starts back to
  back.
