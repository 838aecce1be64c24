==========================================
Guwahati-SCL Polar Codec: Design Review
==========================================

1. Findings
===========

The architecture plan was reviewed before design work from the requirements
and the plan, not from the RTL, and a second set of cases was worked
through the plan later. Each finding below was shown with a concrete failing
case. The fix is in the specification and the RTL, and the last column
names the test or run that covers it.

The findings of the first review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - high
     - A Rate-1 shortcut and the full tree keep different paths when metrics
       tie. L = 1 with node LLRs (0, -3) gives x = (0, 1) in one walk and
       (1, 1) in the other, both at metric 0. L = 2 with (3, 3) keeps
       (0, 1) or (1, 0) at the tie.
     - Equivalence is claimed only where no tie meets a list decision. The
       model checks it at wide widths on continuous LLRs and counts the ties.
       One tie rule (interface specification, section 3.5) is followed by
       model and RTL in both walks.
     - model_equivalence (model, both walks on random codes, tie count reported, both directed cases); core_handset_shortcuts, core_handset_full_tree and the small-cell core tests (directed tie jobs in each walk)
   * - DR-2
     - high
     - Traceback shares the path memory with the next job, so a long job
       followed by a short one on the same core corrupts the payload or
       stalls the core.
     - Two path-memory banks per core, one per job slot. Traceback runs
       after selection from the finished job's bank and frees the slot.
     - top_dr2_long_short, top_dr2_long_short_smallcell
   * - DR-3
     - high
     - A PBCH job waiting on SS block 1 reads a buffer that SS block 2 is
       accumulating into, or a later job shares a recovery of the wrong
       data.
     - Tag generations in the descriptor and the recovery key, LLR_TAG for
       a passed generation, a reader count that holds the next segment, and
       refusal of a re-arm with readers.
     - top_dr3_pbch_combine, top_dr3_stale_generation, top_dr3_rearm_refused
   * - DR-4
     - high
     - An LLR fetch error freed a shared half, so later jobs decoded another
       job's LLRs or waited forever, and stale beats could reach a later
       buffer.
     - Half states free, loading, full and error with a sharer count.
       Recovery drains its outstanding beats, every sharer gets LLR_FETCH
       and the half frees after the last one.
     - top_dr4_shared_slverr (owner and sharer get LLR_FETCH, a job not yet bound recovers again)
   * - DR-5
     - medium
     - A reset in the middle of a burst leaves the memory expecting beats
       that never come, or delivers stale data to a requester that reuses
       its ID.
     - rst_ni is the reset of all three AXI interfaces and their peers. No
       port accepts a transfer during reset (interface specification,
       section 8).
     - top_dr5_reset_midtraffic, top_dr5_reset_midtraffic_smallcell
   * - DR-6
     - medium
     - Jobs waiting for LLRs fill the pool, so a ready job of another ring
       cannot enter, and a job whose tag never arrives holds its entry
       forever.
     - Two pool entries reserved per ring and eight shared. Every entry is
       checked against its deadline in every cycle.
     - top_dr6_pool_reserve, top_dr6_tag_expiry, ``make formal`` (pool proofs at 4, 8 and 16 entries)
   * - DR-7
     - medium
     - Construction streaming 1,024 reliability entries and writing one CRC
       column per cycle is slower than short uplink decodes on two cores.
     - One stored sequence per N, 8 entries per cycle, 4 columns per cycle.
       Heavy repetition stays bound by recovery at 8 LLRs per cycle.
     - top_dr7_uci_utilization (core utilization); construct unit tests (construction cycles per job)
   * - DR-8
     - medium
     - The channel buffer's read latency was missing from the cost table, so
       N = 64 jobs finished later than predicted.
     - Costs are charged by where operands are stored. Every read of the
       channel buffer pays its latency.
     - top_dr8_short_codes (N = 64), top_dr8_short_codes_smallcell (N = 32 and 64). The handset build has no N = 32 code because its shortest DCI has K = 36.
   * - DR-9
     - low
     - Downlink recovery at 16 LLRs per cycle gets only half the read
       channel while PBCH accumulation also reads.
     - Recovery is budgeted at 8 LLRs per cycle, its guaranteed share.
     - top_dr9_pdcch48

The cases of the second review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-1
     - high
     - The handset build must encode UCI that needs N = 1,024 (A = 200,
       E = 1,000 gives K = 211 and N = 1,024), but its largest mother code
       was 512.
     - The largest N is set per job type. The handset build encodes and
       constructs up to N = 1,024 and decodes up to 512.
     - top_sr1_uci_encode_n1024, enc_model_uci
   * - SR-2
     - high
     - A descriptor naming generation g enters the pool after the next
       segment of its tag has started to overwrite the buffer, and reads a
       mixture of old and new LLRs.
     - The current generation is retired when the first beat of a new
       segment is accepted. Jobs naming it get LLR_TAG and arming is refused
       until the segment completes.
     - top_sr2_overwrite_retires_generation
   * - SR-3
     - high
     - A segment starts before the previous segment of its tag has all its
       write responses, so the job waiting for the previous generation reads
       a buffer being overwritten, and accumulation can read unacknowledged
       data.
     - A new segment is held at its first beat until the previous one has
       every response, its generation has advanced and the jobs bound to it
       are counted as readers.
     - top_sr3_segment_hold
   * - SR-4
     - medium
     - After a core idles for more than 2^31 cycles, its old predicted
       finish looks like a time in the future and every new job on it is
       rejected with DEADLINE.
     - The previous finish counts only while the core has an admitted job
       that has not finished. Deadlines must lie within 2^30 cycles.
     - top_sr4_idle_core_wrap (the cycle count jumps by more than 2^31 while the block is idle)
   * - SR-5
     - medium
     - The two segments of a UCI job were admitted one at a time, so the
       first could run although the second could not meet the deadline.
     - Both segments are admitted in one decision against the later
       predicted finish, or rejected together.
     - top_sr5_segmented_deadline

The cases of the review of the later-work plan on single-parity-check (SPC)
nodes are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-SPC-1
     - high
     - One CRC column per SPC code bit overflows the handset information
       table. The DCI code with A = 140, K = 164 and E = 864 (N = 512,
       repetition, no PC) has 12 SPC shortcut nodes of 4, 8 and 16 leaves,
       so 176 entries would be needed where the table holds 164, and a
       valid PDCCH would fail its CRC.
     - Row 0 of G_m selects only the frozen leaf 0, so the column of x_0 is
       always zero. An SPC node takes m - 1 entries and the table keeps
       one entry per information bit (interface specification, section
       3.7).
     - model_spc (164 entries and 12 SPC shortcut nodes for that code, K
       entries on every random code, clean decode with SPC on),
       model_cases (SPC construction cases against the CRC of real
       codewords); core_handset_spc, core_smallcell_spc, core_layout_spc, the
       core_*_spc_review tests, top_decode_spc, top_sr_spc1_dci and the
       other top-level tests with SPC on
   * - SR-SPC-2
     - high
     - The first wording allowed SPC rules that differ from the full tree.
       Forks in code-bit order with the last bit set by parity fail at
       L = 1 with alpha = (1, 3, 4, -2), where the tree decides 1001 at
       metric 1 and the rule 0000 at metric 2. A parity flip at entry
       followed by forks on positions 0 to m - 2 fails at L = 2 with
       (1, 5, 6, 2), where the tree keeps 0000 and 1001 and the rule keeps
       0000 and 1100. Charging only abs(alpha_j) per fork fails at L = 4
       with (1, 2, 3, 5).
     - Parity flip at entry on the least reliable position p, then m - 1
       forks that skip p, each flipping x_j together with x_p at a penalty
       of abs(alpha_j) plus or minus abs(alpha_p) (interface
       specification, section 3.5). The shortcut starts at four leaves.
     - model_spc (rule against the full-tree walk on random codes of both
       builds and on single nodes, m 4 to 64 and L 1 to 8, ties listed
       apart; the three vectors, matched by the rule and missed by each
       rejected rule); core_handset_spc, core_smallcell_spc, core_layout_spc, the
       core_*_spc_review tests, top_decode_spc, top_sr_spc1_dci and the
       other top-level tests with SPC on

The cases of the review of the whole-block timing plan are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-TIM-1
     - high
     - A TREADY taken from a flop or a skid buffer cannot see the tag of
       the beat it accepts. A segment on tag 1 ends at cycle t and the
       first beat of a segment on tag 3, which has a reader, is offered at
       t + 1, so the beat is taken and tag 3's buffer changes under its
       reader. An arm of tag 3 completing at cycle a with a first beat on
       tag 3 at a + 1 fails the same way.
     - No skid buffer sits in front of the tag check. TREADY is low in the
       first cycle a segment's first beat is offered and rises one cycle
       later only if the tag may open, judged from registered tag state
       that changes in the cycle an arm or a new reader takes effect
       (interface specification, sections 2.3 and 6.3).
     - top_tim_stream_two_tags, top_tim_stream_arm_next_cycle,
       top_tim_stream_reader_race and their small-cell runs (first beat
       held while the tag has a reader, buffer unchanged under the reader,
       decodes against the model, an arm taken when the first beat comes
       one cycle after it and refused when the beat comes in its handshake
       cycle or earlier, one threshold between LLR_TAG and a held segment
       in the reader race, TREADY low in every first offered cycle)
   * - SR-TIM-2
     - medium
     - The Liberty models written by OpenSTA's write_timing_model hold the
       maximum delays of one corner, so the hierarchical timing run cannot
       check hold across unit boundaries at the fast corner.
     - The hierarchical run checks setup at the slow corner only. Hold
       across unit boundaries is checked only where a layout is run, and
       the README says so.
     - ``make synth-top`` (reports setup only and states that hold is not
       checked across boundaries)

The cases of the review of the L=16 build plan are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-L16-1
     - high
     - The list field (descriptor word 0, bits 7:4) has four bits, and bit 8
       is tag_en, so L = 16 cannot be written. Taking bit 8 into the field
       turns a release 1.1 descriptor with L = 8 and tag_en set into
       L = 24, which every build rejects. BUILD[19:16] would read 0 in the
       L=16 build, and the legal LMAX range (1 to 8 with a 3-bit slot index,
       LMAX = 16 refused by ``make elab``) no longer holds.
     - The value 0, which every release 1.1 build rejects, stands for 16 in
       the list field and in BUILD[19:16], and 1 to 15 keep their meaning.
       LMAX may be 1, 2, 4, 8 or 16, with a 4-bit slot index at 16, and the
       refused corner moves to LMAX = 32 (interface specification,
       sections 4.3, 5.1 and 10).
     - top_sr_l16_list_field, top_sr_l16_list_field_smallcell and
       top_sr_l16_list_field_l16 (BUILD read in each build, list field 0
       decoded at L = 16 in the L=16 build and rejected with INVALID in
       the others, 9 to 15 likewise, 1 to 8 decoded in every build,
       descriptors with tag_en set decoded against the model);
       top_registers_l16; top_list_discriminate_l16 (a decode for each L
       whose record differs at L - 1, L + 1 and 8); sched_unit_handset,
       sched_unit_smallcell and sched_unit_l16 (fields 0 to 15, L on the
       core job, a release 1.1 word 0 with tag_en); host_regs_rings_arb_l16
       and host_regs_header;
       ``make elab`` corners lmax_16_core, lmax_32 and lmax_16_fork_3
   * - SR-L16-2
     - high
     - A cheaper sorter that merges on the assumption that the survivors,
       and so the bit-0 children, are already in metric order is not exact.
       At L = 2 with metrics 0 and 1 and alpha of -6 on slot 0 and +4 on
       slot 1, the bit-0 children have metrics 6 and 1. A merge keeps
       candidates 1 and 3 (metrics 0 and 5) where the sort keeps 1 and 2
       (0 and 1). Frozen, PC, Rate-0 and SPC entry charges reorder the
       slots without a sort, and a repetition fork has no penalty-free
       child.
     - The fork ranks all 2 LMAX candidates by (infinite flag, metric,
       index) with the tie rule of the interface specification, section
       3.5, and the result equals a full sort.
     - path_sort_l16, path_sort_l16_list9, path_sort_l16_list15,
       path_sort_l16_list16 and path_sort_l16_model (random keys, equal
       metrics and infinite slots against the model's sort at L = 9, 15
       and 16); path_sort_l16_beyond (finite candidates past the list);
       formal_path_sort_random_l16; path_list_l16;
       core_l16_full_tree, core_l16_shortcuts, core_l16_mixed,
       core_l16_spc and the other core_l16 tests (every L from 1 to 16),
       scl_mixed_l16, top_uci_l16 and top_list_ties_l16 (many tied
       metrics at L = 9 to 16), bit for bit against the model
   * - SR-L16-3
     - high
     - The plan set no bound on the fork period at L = 16. Every added
       fork cycle costs one cycle per information bit. Against about 2,400
       cycles at a period of 3 for N = 1,024 and K = 512, a period of 4
       gives about 2,910, 5 about 3,420 and 6 about 3,940, beyond the
       3,500-cycle budget for L = 16 jobs and for L = 8 jobs of the build.
     - The fork period is a build constant, 3 in the builds with LMAX up to
       8 and 4 in the L=16 build, and elaboration refuses LMAX = 16 with
       any other period. The model gives 2,617 cycles for the N = 1,024
       rate-1/2 UCI decode at a period of 4 (2,522 with SPC).
     - top_n1024_latency_l16 and top_n1024_latency_l16_spc (N = 1,024
       rate-1/2 at L = 16 and at L = 8 in the L=16 build, at most 3,500
       cycles, predicted equal to actual); model_l16; ``make elab`` corner
       lmax_16_fork_3
   * - SR-L16-4
     - medium
     - Jobs with L of 8 or less take one cycle more per information bit
       in the L=16 build (512 cycles at N = 1,024 and rate 1/2), while the
       specification gave one cost table, so software that plans
       deadlines from it meets DEADLINE rejections it cannot explain.
     - The specification gives the cost table of every build (interface
       specification, section 3.8), and BUILD[3:0] identifies the build.
     - construct_l16_all, construct_l16_none, construct_l16_random,
       construct_l16_spc and construct_l16_directed (decode cycle count
       against the model at a fork period of 4); sched_unit_l16;
       top_list_sweep_l16 and top_decode_spc_l16 (decodes at every L
       from 1 to 16, predicted equal to actual); top_spc_deadline_l16
       (deadlines from reference jobs timed at a fork period of 4, next to
       the admission limit); top_deadline_unreachable_l16
   * - SR-L16-5
     - medium
     - Synthesizing gw_scl, gw_path and gw_select apart does not shrink
       the large run, because the crossbars and copies that grow with the
       square of L sit in gw_scl. A registered boundary between gw_scl and
       gw_path would also fall inside the fork loop and add fork cycles
       after the cost table is fixed.
     - The peak memory of synthesizing the L=8 gw_core is measured and
       scaled to L = 16 before the fork period is frozen. If a split is
       needed, it follows boundaries that the fork loop does not cross,
       such as the lane datapath of gw_scl in lane groups. The L=8
       small-cell gw_core took 2.77 GB and the L=16 gw_core 5.94 GB in
       one run, so no split was needed. The run has +353.1 ps, TNS 0,
       after the stage-memory requests of gw_scl were registered a cycle
       ahead (the first run failed by 106.0 ps on their chip enables).
     - ``make synth-top SYN_BUILD=l16`` with no negative setup slack, its
       peak memory recorded

The cases of the review of the adaptive list size plan, and one case that
a top-level test found during that work (SR-ADL-10), are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-ADL-1
     - high
     - A blind-search candidate that carries no DCI for a listed RNTI
       fails every attempt, so most PDCCH candidates take D_w and not D.
       With L = 8 and first list size 1 (a = 4), the 24 candidates of one
       core take 96,380 cycles at the plan's estimate of D = 1,000,
       against the budget of 48,000 cycles for 48 candidates. With the
       model's D for the candidates of the budget scenario (385 cycles at
       A = 40 and 494 at A = 70, N = 512, half of each per core) they
       take 42,572 cycles against 10,640 with a fixed list, which leaves
       little margin.
     - The specification states that a job without a codeword runs all
       its attempts and that the 48-candidate budget holds for fixed-list
       jobs (interface specification, section 3.8). Adaptive DCI jobs stay
       legal, and with the fallback of SR-ADL-3 a candidate whose worst
       case misses its deadline runs at a fixed list instead of being
       rejected.
     - top_dr9_pdcch48 and top_dr9_pdcch48_spc (first list size 0);
       top_adapt_fail, top_adapt_fail_smallcell and top_adapt_fail_l16
       (DCI candidates, or UCI jobs, on noise alone at first list sizes 1
       and 2 run every attempt and end with CRC_FAIL, list_used = L and
       finish S + D_w); top_adapt_pdcch48 (the 48 candidates at first
       list size 1 and L = 8 under budgets of 48,000 and 20,000 cycles,
       each noise candidate run adaptively, once at L or rejected with
       DEADLINE, and the DEADLINE records counted); model_adaptive
   * - SR-ADL-2
     - medium
     - Under load an early finish saved no time. In the small-cell build
       (N = 1,024, K = 512, D = 2,105, L = 8, first list size 1,
       D_w = 8,432) job 2 is admitted while job 1 runs, with S = 8,436.
       Job 1 passes at cycle 2,105 and the core idles until 8,436, so a
       loaded core ran one job per 8,436 cycles against 2,109 with a fixed
       list, although every job passed its first attempt.
     - While the job admitted last on a core is an unfinished adaptive
       job, the next job for that core is held. The hold ends at that
       job's finish, or a few cycles before the current cycle plus 8
       reaches its predicted finish plus 4, so no held job starts later
       than without the hold (interface specification, section 6.5).
     - top_adapt_hold, top_adapt_hold_smallcell and top_adapt_hold_l16
       (back-to-back adaptive jobs on one core, each starting 8 to 20
       cycles after the actual finish before it); sched_unit_handset,
       sched_unit_smallcell and sched_unit_l16 (a held job admitted after
       an early done with S 8 cycles after its admission, a held job
       starting at the predicted finish plus 4 when every attempt runs, a
       job for the other core admitted meanwhile, and every start of the
       random traffic checked against the rule)
   * - SR-ADL-3
     - medium
     - No first list size lets the rate-1/2 UCI code of N = 1,024
       (A = 501, E = 1,024) meet a deadline 3,500 cycles after S. The
       shortest D_w is 2 x 2,105 + 4 = 4,214 cycles in the small-cell
       build (L = 8, first list size 4 to 7) and 5,238 in the L=16 build,
       so the job was rejected with DEADLINE, although one attempt at L
       (2,105 or 2,617 cycles) fits.
     - An adaptive job whose S + D_w misses its deadline while S + D does
       not runs as a fixed-list job with one attempt at L, predicted
       finish S + D and list_used = L. The two segments of a UCI job
       decide once, on the later finishes. DEADLINE is given only when
       S + D misses (interface specification, sections 3.8 and 6.5).
     - top_adapt_deadline, top_adapt_deadline_smallcell and
       top_adapt_deadline_l16 (deadlines that D_w meets, deadlines between
       S + D and S + D_w that run once at L, and deadlines before S + D
       that give DEADLINE, with the N = 1,024 code at S + 3,500 in the
       small-cell and L=16 builds and the DCI code of A = 140 and E = 864
       at S + 2,000 in the handset build); sched_unit_handset,
       sched_unit_smallcell and sched_unit_l16 (deadlines at S + D_w,
       S + D_w - 1, S + D and S + D - 1 for every attempt count, a
       segmented pair on one core deciding once, and every admission
       record checked against the rule); model_adaptive (admission
       outcome of the model)
   * - SR-ADL-4
     - medium
     - At list size 1 only one slot is finite, so a job that passes its
       first attempt at first list size 1 reports a gap of 32767, the most
       reliable value, where the same job at a fixed L = 8 reports a finite
       gap. A false pass at attempt 1 looks fully reliable.
     - The gap is that of the last attempt, and a pass at list size 1
       reports 32767 as a fixed-list job at L = 1 does. A host that screens
       passes by their gap uses a first list size of 2 or more (interface
       specification, section 3.7). First list size 1 stays legal.
     - model_adaptive (every pass at list size 1 has gap 32767);
       top_adapt_first, top_adapt_first_smallcell and top_adapt_first_l16
       (passes at list size 1 and 2, records with their gap against the
       model)
   * - SR-ADL-5
     - medium
     - On LLRs without a codeword every attempt checks its slots, so with
       L = 8 and first list size 1 the CRC is checked on 15 paths and not
       8. For CRC-6 UCI (A = 12 to 19) the chance of a false pass rises
       from about 11.8 % toward 21.0 %, for CRC-11 from 0.39 % toward
       0.73 %, and nothing measured it.
     - The specification bounds the false-pass probability by the sum of
       the attempt list sizes times the RNTI count times 2^-c (interface
       specification, section 3.7). ``make bler`` measures the false-pass
       rate on noise-only input, fixed list against adaptive.
     - model_adaptive (noise-only CRC-6 and CRC-11 frames counted one by
       one, the adaptive decoder passing wherever the fixed list does,
       and the terms of the bound); ``make bler BLER_FIRST=1`` (false-pass
       rates on noise-only frames next to the bound, run outside CI)
   * - SR-ADL-6
     - medium
     - The two segments of a UCI job can run on different cores and end
       at different attempts. Segment 1 at S = 100 and segment 2 at
       S = 1,100, both with D_w = 9,612, are predicted to finish at 9,712
       and 10,712. When segment 2 passes its first attempt (finish 3,500)
       and segment 1 its fourth (finish 9,712), the segment predicted to
       finish later is not the one that finishes later, so the finish of
       the record was undefined.
     - Word 1 holds the later predicted finish and word 2 and the
       completion entry the later actual finish, each taken on its own.
       The record is written after both segments have finished (interface
       specification, section 5.3).
     - top_adapt_segmented_smallcell and top_adapt_segmented_l16 (segments
       on two cores behind one fixed-list job each, ending at attempts
       (a, 1) and (1, a), words 1 and 2 checked exactly, segments
       ending at other attempts or failing every attempt, and both
       segments on one core, where segment 2 keeps its start after segment
       1 passes its first attempt);
       result_writer_smallcell, result_writer_handset and
       result_writer_l16 (segmented adaptive jobs on two cores whose later
       predicted and later actual finish come from different segments)
   * - SR-ADL-7
     - low
     - The plan's assertion that the scheduler never starts a job on a
       core before the worst-case finish of the job before it plus 4 fails
       on legal traffic. A job with S = 0, D = 1,000 and a = 4 passes at
       cycle 1,000, and a job admitted at 1,200 starts at 1,208, long
       before 4,016.
     - The attempt unit asserts that no scheduler start arrives from a
       job's start to 4 cycles after its final done, or while a restart
       is pending (interface specification, section 6.5).
     - Assertions start_busy_a and start_in_gap_a of gw_core_attempt,
       proven by ``make formal`` (gw_core_attempt.sby, tasks prove,
       prove_l16, bmc_l16 and cover_l16) and checked in
       formal_core_attempt_check, the core_*_adaptive tests and
       top_adapt_early_admit, top_adapt_early_admit_smallcell and
       top_adapt_early_admit_l16 (a job admitted after an early finish
       starts before the worst-case finish, and a job queued behind one
       that runs every attempt starts 4 cycles after its predicted
       finish)
   * - SR-ADL-8
     - low
     - A job with a = 4 that passes at attempt 1 reports a predicted
       finish of S + 4 D + 12 and an actual finish of S + D, so the
       check that the two agree, and CNT_MISS, which counted every
       difference, fail on a correct job.
     - Word 2 must equal word 1 minus (a - k) (D + 4), with k from the
       list size of the last attempt, a from the descriptor and D from
       word 5. It reduces to word 1 = word 2 for fixed-list jobs and for
       jobs of the fallback. CNT_MISS counts a record that breaks it
       (interface specification, sections 4.4 and 5.3).
     - The record check of the top-level testbench on every decode of the
       top_adapt tests, with CNT_MISS read as 0 at the end of each;
       result_writer_smallcell, result_writer_handset and
       result_writer_l16 (CNT_MISS against the relation)
   * - SR-ADL-9
     - low
     - An encode descriptor with a nonzero first list size had no defined
       outcome, because an encode job has no L to compare it with.
     - Encode jobs ignore the field, as they ignore the list field
       (interface specification, section 5.1).
     - top_adapt_invalid, top_adapt_invalid_smallcell and
       top_adapt_invalid_l16 (encode jobs with 1, 8 and 15 in bits [31:28]
       complete with OK); top_adapt_mixed_s1, top_adapt_mixed_s2 and their
       small-cell and L=16 runs (random values on encode jobs);
       host_regs_rings_arb_handset and its other builds (all 16 values
       reach the pool unchanged)
   * - SR-ADL-10
     - medium
     - Two jobs posted back to back on an idle block both went to core 0.
       The first was bound but not yet admitted, so core 0 still counted
       as free now. In the small-cell build the second rate-1/2 job of
       N = 1,024 (D = 2,105) started after the finish of the first while
       core 1 stayed idle, and the two segments of a segmented job chained
       on core 0 likewise.
     - A bound job waiting for admission counts in the queue of its core.
       A free core is taken first, then the earlier predicted finish
       decides, and core 0 is taken on a tie or when a bound job waits on
       a busy core (interface specification, section 6.4). Fixed-list
       jobs are placed by this rule too.
     - top_place_burst_smallcell (jobs posted back to back start within
       300 cycles of each other on different cores); sched_unit_handset,
       sched_unit_smallcell and sched_unit_l16 (back-to-back jobs, fixed
       and adaptive, on different cores, segments on two cores, and both
       segments on the free core when the other is full)

The cases of the review of the plan for gating of idle path lanes are
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-GATE-1
     - high
     - Only the slots that join a job are initialized, so the others keep
       the previous job's state. An L = 8 job ends with slot 4 finite at
       metric 3, and the next job on the core has L = 1. Selection then
       takes slot 4 as finite, which gives a wrong gap, a CRC_FAIL payload
       traced from slot 4's stale rows, or a pass from its old zero
       syndrome. An adaptive job from L_1 = 1 after an L = 8 job fails the
       same way.
     - Every job start and attempt restart writes all LMAX slots in the
       start cycle, with the gate enables taken from the start itself
       (interface specification, section 3.9). The sorter and selection
       keep masking slots at or above the list size.
     - core_handset_gate_pairs, core_smallcell_gate_pairs,
       core_l16_gate_pairs and core_layout_gate_pairs (L = 8 then L = 1,
       L = 8 then L = 2 on noise, L = 8 then adaptive from L_1 = 1, L = 16
       then L = 1, each against the model); the core_*_gate_random runs of
       the four builds; top_gate_pairs in the handset, small-cell and L=16
       builds (pairs on one core, checked by the record's core field)
   * - SR-GATE-2
     - medium
     - A check that no live slot reads a bank whose clock was off since its
       last write fires on correct decodes. A Rate-1 node of 8 leaves at
       L = 4 reads held stage-3 registers for many forks after their last
       write, and a Rate-0 left child followed by G at its parent does the
       same.
     - Two checks replace it. No data enable of a bank is set while its
       gate enable is low (SVA in simulation, proven by SymbiYosys), and
       in simulation every per-slot bank and LLR page carries the attempt
       of its last write, which every live read must find.
     - The ``*_gate_a`` and ``*_tag_a`` assertions in every core, SCL,
       path and top-level test; the proofs gw_scl_gate (gates,
       gates_layout), gw_path (gate2, gate8, gate16) and gw_select of
       ``make formal``; the mutant row that drops one term of a gate
       enable (verification plan, section 4)
   * - SR-GATE-3
     - medium
     - Separate arrays per slot group fall under the 4,096-bit macro
       threshold of the RAM wrapper. A handset stage memory of 4 rows of
       4,096 bits splits into 2,048-bit arrays, so its 32 macros per core
       become flops (64 in the small-cell build), and the stage macro of
       the layout build disappears.
     - One array per memory with the macro count of release 1.3. gw_ram_1p
       takes column-group enables of whole macro columns, which act as a
       write mask and read enable in the flop mapping.
     - ram_groups_flops, ram_groups_flops_seed2, ram_groups_macros_layout
       and ram_groups_macros_deep (partial group enables in both mappings,
       with tiles in depth); the macro counts of ``make synth`` and
       ``make pnr`` (verification plan, section 6)

The cases of the review of the plan for the third decoder core of the
small-cell build are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-CORE3-1
     - medium
     - Cores 0 and 1 run jobs that finish at 2,105 and 2,115. Core 2 is
       free now at cycle 1,000 and takes job B, which is admitted at about
       1,600 with F = 3,212. Job C arrives at 1,001 with D = 2,105 and a
       deadline of 4,300. A rule that compares the last finish of every
       core sees the stale finish of core 2 (300, from a job that is
       over) and sends C there. C would start at 3,216 and is rejected
       with DEADLINE, although core 0 would finish it at 4,214.
     - Only cores with a free job slot and a free half are candidates.
       Cores that are free now come first, then cores without a bound job
       waiting by the predicted finish of their unfinished admitted job,
       then cores with a bound job waiting, and every tie goes to the
       lowest core number. A finished or unadmitted job is never
       compared, so placement does not depend on the absolute cycle
       count. The rule also holds with two cores and replaces the last
       clause of the fix of SR-ADL-10 (interface specification, section
       6.4).
     - sched_unit_core3_* (the review's case, and ties between cores on
       each rank); top_core3_stale (the review's case at the top level,
       with C placed and timed as the model gives); top_core3_place_base
       (one job mix with the cycle count starting at 0 and at
       0x9000_0000, every job on the same core at the same offset)
   * - SR-CORE3-2
     - high
     - Each core's inputs from the front end are registered at its
       boundary in gw_top. If that stage were charged as one more cycle of
       D, it would be counted in every attempt of an adaptive job but
       paid once per job. A job that ends in attempt k would then finish
       k - 1 cycles before word 1 - (a - k) (D + 4), and CNT_MISS would
       count a correct job.
     - No boundary stage is charged in the cost table. The front-end
       writes are complete before admission, so their stage lies inside
       the admission latency. A start-path stage is absorbed by
       launching the start earlier, as the core start register of release
       1.3 is, and a done-path stage by stamping the actual finish with
       its delay taken off. gw_core and the cost table stay those of
       release 1.4 (architecture, section 11.3).
     - top_core3_adapt (adaptive jobs on all three cores ending at every
       attempt, word 2 checked exactly against the relation);
       top_n1024_latency (the rate-1/2 decode of N = 1,024 in the
       three-core build, finishing on its predicted cycle within 3,500
       cycles)
   * - SR-CORE3-3
     - medium
     - The plan asked that every core be at least 90 % busy, from its
       first start to its last finish, on 40 short UCI jobs posted
       together. With 13 or 14 jobs per core the fill at the start and the
       drain at the end take too large a share, so three cores cannot
       reach 90 % with any front end.
     - The budget is stated on 60 short UCI jobs posted together, 20 per
       core. Where the front end falls short, the bottleneck (recovery
       rate or read-ahead depth, construction, memory port or admission)
       is measured and fixed where it points (architecture, section
       11.5).
     - top_core3_util60 (the budget on 60 jobs, with CNT_BUSY0 to
       CNT_BUSY2 against the records); top_core3_util40 (the same traffic
       on 40 jobs against the model's figure); top_dr7_uci_utilization
       (40 jobs from the post to the last completion, 89.1 %)
   * - SR-CORE3-4
     - low
     - With the four result slots and live records of release 1.4, cores
       0 and 1 that each hold one running and one admitted job take every
       result slot. A job for core 2 with its half full and its slot built
       is then not admitted, and core 2 idles. The result unit also
       indexed its contexts by a one-bit core number, so a completion of
       core 2 would have landed in a context of core 0.
     - Result slots and live records (RES_DEPTH and RES_LIVE) equal
       RES_SLOTS, 4 with two cores and 8 with three, and gw_result holds
       six result contexts. Every array over cores is sized by NUM_CORES,
       and no core number at or above NUM_CORES is formed. gw_top
       elaborates with 2 or 3 cores only. Completions that meet in one
       cycle are taken lowest core number first, then lower job slot
       (interface specification, sections 6.5, 9 and 10).
     - ``make elab`` at both core counts (corners cores_2 and cores_3,
       with cores_1 and cores_4 refused); the result-slot proofs of the
       scheduler at three cores (formal/sched); result_writer_core3_*;
       top_core3_cpl_full

The plan to write records in the order in which they become ready was
reviewed before its RTL was written. Its cases are listed in the following
table, with the fix proposed for each and the test that must cover it.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-RES-1
     - high
     - A source can take its next record before its last one is released.
       In the handset build the completion ring is full and no record is
       live. Six INVALID descriptors are posted, and rejects R1 to R4 fill
       reject entries 0 to 3. R1 is picked and written, and its completion
       entry waits for the ring. The credit of R1 returns at the pick, so
       R5 is placed in entry 0 while R1 is still in the matrix. The result
       of core 0 slot 0 becomes ready after the pick of R1 and before R5
       arrives, and it waits behind R2 to R4. If the rise of ready on
       entry 0 enters R5, the completion entry of R1, written when the host
       frees one ring entry, removes entry 0 from the matrix while R5
       waits. R5 is then never picked and
       its credit never returns. If it does not enter R5, R5 keeps the age
       of R1 and is written before the record of core 0 slot 0. A context
       is reused in the same way while its record is live, because six
       contexts feed eight live records in the three-core build.
     - A source leaves the age order in the cycle its record is taken
       into the offer register. A reject entry returns its credit on
       rej_free_o in the next cycle, and a reject sent on that credit
       enters as a new source, younger than every source already ready,
       while the record taken from the entry is still live. The ready of a
       context or of the encoder falls at its release, which comes before
       the next pick can be made. Its ctx_free_o or enc_free_o bit rises 4 to 6
       cycles after the pick, with the record still live behind a full
       completion ring. The offer register, the writer, the live records
       and the completion entries keep pick order, so no age is held after
       the pick. The end of a record (completion entry written, or record
       dropped after a memory error) frees only its result slot and live
       record.
     - result_writer_res_reuse runs the case above in the handset build
       and frees the ring one entry at a time, once with the writer
       stalled until R6 is in, so that core 0 slot 0 turns ready before
       R1 to R4 are written, and once with R1 to R4 already live. Every
       record is written once, core 0 slot 0 comes before R5, and all four
       credits return, that of R1 in the cycle after its pick. A further round
       gives every context and the encoder a second job while their first
       records are live, with context 0 ending last.
       result_writer_res_reuse_core3 runs the same in the small-cell
       build, where five contexts and the encoder hold live records with
       the ring full. result_writer_hold_smallcell and
       result_writer_hold_handset keep the age order through long write
       holds, with contexts, the encoder and the reject entries reused
       throughout.
   * - SR-RES-2
     - medium
     - The bound of 2 NUM_CORES + 4 leaves out the records picked before
       the ready cycle. In the small-cell build with the ring full, the
       writer holds eight live reject records and a ninth in the offer
       register, their credits have brought R10 to R13 into the reject
       entries, and five contexts and the encoder are ready. Core 2 slot 1
       then becomes ready, and 19 completion entries are written ahead of
       its own against a bound of 10. With the ring free but the memory
       stalling, R1 being written and R2 in the offer register have
       already let R5 and R6 into entries 0 and 1, so 12 records are
       written ahead of core 2 slot 1. The handset build reaches 9 against
       8 in the same way, because its four result slots allow three other
       admitted jobs, and 12 with the ring full. The planned assertion
       counts only the picks after the ready cycle, which stay within 10
       and 7, so it passes in every one of these cases.
     - The bound is given in two parts (interface specification, section
       9). From the cycle in which a record becomes ready, the writer takes
       at most 2 NUM_CORES + 5 records ahead of it, counting the record it
       holds in that cycle (11 with three cores, 9 with two). gw_result
       checks this in simulation (a_wait_bound). Up to RES_SLOTS live
       records taken before that cycle also come ahead of its completion
       entry, so at most 2 NUM_CORES + 5 + RES_SLOTS completion entries of
       other records are written from the ready cycle up to its own (19
       and 13).
     - result_writer_res_bound makes core 2 slot 1 ready after every
       other source in the small-cell build, with the writer held by a
       full ring, by withheld write responses and by stalled write
       channels. The completion entries ahead of every record are counted
       from the ring writes and the ready cycles of section 5.4 of the
       interface specification, and the test fails above 19. The count
       reaches 19 in the first two cases and 13 with stalled writes, where
       three credits return before the stall ends, and at most 11 records
       are taken ahead of a record. result_writer_res_bound_handset
       reaches 13 against 13, and 11 with stalled writes, with at most 9
       records taken ahead. The unit testbench reserves no result slots,
       so all four contexts and the encoder hold records together.
       result_writer_hold_smallcell and result_writer_hold_handset reach
       12 and 10 completion entries and 10 and 9 records taken ahead, and
       a_wait_bound is checked in every result writer test.

The plan for known payload bits was reviewed before its RTL was written,
with decode times computed from the cost table and the reference model's
construction. Its cases are listed in the following table, with the fix
and the tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-KB-1
     - high
     - A rule that marks a table entry known when its payload index is
       below 32 and its mask bit is set marks every CRC entry, because the
       entries of CRC bits carry payload index 0. PBCH with mask 0x1 and
       value 1 then forces all 24 CRC bits to 1, and a clean codeword ends
       in CRC_FAIL. In a segmented UCI job with A = 1,013 the filler bit
       (index 0) takes the value of a_0, and a_31 (index 32) is never
       marked.
     - Only payload bits can be known, never a CRC, PC or filler bit. The
       rule is applied to the CRC input index of the leaf, and in segment 1
       of a segmented job with a filler bit a_i is at index i + 1. The
       scheduler hands construction the mask of the segment from
       ``known_of_segment`` of gw_pkg (interface specification, sections
       3.10 and 5.1).
     - top_known_fields and top_known_wrong in the handset, small-cell and
       L=16 builds (a_0 known at value 1 for PBCH, DCI and UCI, a segmented
       UCI job with A odd and a_0 and a_31 known, against the model);
       con_known_handset_directed and its small-cell and L=16 runs (every
       payload bit known with only payload entries marked, a_0 and a_31
       after the filler bit); model_known_construct (the case above, a_0
       and a_31 with a filler bit)
   * - SR-KB-2
     - high
     - Known flags formed as the table entries are written come after the
       classification. In PBCH (K = 56, N = 512) a_0 sits on leaf 247, the
       only information leaf of the 8-leaf repetition node 94. The node
       stays a repetition shortcut and D = 354 is returned, where the rule
       gives an ordinary node and D = 361. The job then finishes after its
       predicted finish, or the core forks on a known bit.
     - Construction marks the known leaves from the information set, the
       input interleaver and the mask before the classification pass, in a
       step that runs only for a nonzero mask. Its cycles count in the
       construction time, and a zero mask keeps the construction time of
       release 1.5 (interface specification, section 3.10).
     - con_known_*_random, _spc, _all_bits and _directed in the handset,
       small-cell and L=16 builds (node maps, tables and D against the
       model for random masks, with a known bit alone in a repetition,
       Rate-1 and SPC node); con_known_*_zero_time and _step_time
       (construction time of release 1.5 with a zero mask, cycles of the
       marking step); model_known_construct (repetition node 94); every
       top_known_* test (predicted equal to actual finish on every job)
   * - SR-KB-3
     - high
     - A known leaf on the PC-leaf datapath writes no path-memory row,
       while the traceback pairs rows with table entries counted down from
       the decided bits. PBCH with a_0 known on a clean channel passes its
       CRC, but the traceback finds K - 1 rows for K entries, shifts every
       earlier bit and never writes v, so the record shows OK with a wrong
       payload.
     - A known leaf counts as a decided bit and writes its path-memory
       row, with every slot its own parent and bit v. The core asserts
       that the count of decided bits at selection equals the entry count
       of the table (interface specification, section 3.10).
     - core_handset_known_first, _middle and _last (single known bits at
       those information positions, payload against the model) and every
       other core_*_known* test, with the core's assertions on;
       model_known_decode; top_known_pbch and top_known_fields
   * - SR-KB-4
     - medium
     - The plan said that known leaves make decodes cheaper. Most known
       bits lie inside Rate-1 and repetition nodes, so each one breaks a
       shortcut. PBCH takes 354 cycles with a zero mask, 406 with all 32
       bits known and 433 at worst, the DCI code with A = 140 and E = 864
       up to 842 (777 with a zero mask), and the rate-1/2 UCI code of
       N = 1,024 up to 2,185 (2,105), or 2,686 (2,617) in the L=16 build.
     - D grows with the mask. The specification gives D of named codes
       with 0, 8 and 32 known bits and the largest D of any mask, and the
       budgets are checked at the largest (interface specification,
       section 3.8). The early expiry bound of the pool stays a lower
       bound.
     - ``python3 -m gwmodel.known --brute-force`` (the table, the
       worst-mask search against construction and against every mask
       inside 8 to 13 payload bits of each named code);
       top_known_pdcch48 and top_known_pdcch48_spc (the 48-candidate blind
       search with the worst mask on every job within 48,000 cycles);
       top_known_n1024_smallcell and top_known_n1024_l16 (the N = 1,024
       decode at the worst mask within 3,500 cycles)
   * - SR-KB-5
     - medium
     - Forcing known bits removes the host's check of the decoded fields.
       A DCI candidate on noise with 8 known bits passes about 8 x 2^-24
       of the time either way, but without known bits the host can drop a
       pass whose known fields are wrong (a further factor of 2^-8), and a
       stale SFN that still passes goes unseen.
     - Each path counts the known leaves at which v differed from its hard
       decision, and the count is copied with the survivor map. The record
       gives the count of the reported path (interface specification,
       sections 3.10 and 5.3). The false-pass rate is measured against
       decoding without known bits followed by the host's check of the
       known fields.
     - ``make bler BLER_KNOWN=8`` (false passes on noise without known
       bits, with the host's check, with known bits and with screening on
       the count, verification plan, section 2); top_known_wrong in the
       three builds (wrong known values, with status and count against the
       model); core_handset_known_wrong
