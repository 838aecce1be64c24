# ============================================================================
# gen_core3.py : corner and error scenarios of the three-core build
# ============================================================================

from gwmodel import params as gwparams
from gwmodel import writer

REG_CNT_BUSY2 = 0x060
CORES = 3

# ----------------------------------------------------------------------------
# Common steps
# ----------------------------------------------------------------------------


def busy_registers(g):
    return (g.REG_CNT["BUSY0"], g.REG_CNT["BUSY1"], REG_CNT_BUSY2)


def clear_busy(g, sc):
    # counters clear on a write, not on a read
    for addr in busy_registers(g):
        sc.wr(addr, 0)


def wait_all_busy(g, sc):
    for addr in busy_registers(g):
        sc.poll(addr, 0, equal=False)


def post_together(sc, ring, makers):
    """Post jobs back to back with one RING_PROD write, so that each is placed on its own core."""
    ids = [make(ring=ring, kick=False)[0] for make in makers]
    sc.emit("kick", ring)
    return ids


def expect_cores(sc, ids, first_core=0):
    for index, job_id in enumerate(ids):
        sc.emit("oncore", job_id, first_core + index)


def burst_cores(segment_counts):
    """Core of segment 1 of each job of one code posted together on an idle block."""
    # How far admission has got when a segment is placed is not visible at
    # the ports, so every admitted prefix is tried and all must agree. Jobs
    # of one code are admitted in bind order and finish in that order, and
    # the two segments of one job finish together.
    outcomes = set()

    def rank(owners, admitted, core):
        if not owners:
            return (0, 0, core)
        if max(owners) < admitted:
            return (1, max(owners), core)
        return (2, 0, core)

    def place(job, segment, admitted, cores, firsts):
        if job == len(segment_counts):
            outcomes.add(tuple(firsts))
            return
        following = (job, segment + 1) if segment + 1 < segment_counts[job] else (job + 1, 0)
        for count in range(admitted, job + 1):
            open_cores = [core for core in range(CORES) if len(cores[core]) < 2]
            if not open_cores:
                raise RuntimeError(f"a burst of {segment_counts} fills every job slot")
            chosen = min(open_cores, key=lambda core: rank(cores[core], count, core))
            placed = [owners + [job] if core == chosen else owners for core, owners in enumerate(cores)]
            place(*following, count, placed, firsts + [chosen] if segment == 0 else firsts)

    place(0, 0, 0, [[] for _ in range(CORES)], [])
    if len(outcomes) != 1:
        raise RuntimeError(f"placement of {segment_counts} depends on admission timing: {sorted(outcomes)}")
    return list(outcomes.pop())


def noise_decode(g, sc, a, e, list_size, ring, **extra):
    for _ in range(50):
        llrs = g.noise_llrs(sc, e)
        if g.expect_model(sc, g.DEC_UCI, llrs, a, e, list_size, (), g.ST_CRC_FAIL):
            return sc.decode(g.DEC_UCI, a, e, list_size, ring, llrs=llrs, **extra)
    raise RuntimeError(f"noise keeps passing CRC in the model (A = {a}, E = {e}, L = {list_size})")


def check_three_cores(sc):
    if gwparams.BUILDS[sc.build]["cores"] != CORES:
        raise RuntimeError(f"the {sc.build} build has {gwparams.BUILDS[sc.build]['cores']} cores, not {CORES}")


# ----------------------------------------------------------------------------
# Adaptive jobs on three cores
# ----------------------------------------------------------------------------

def scenario_core3_adapt(g, sc):
    # Every group puts one job on each core, and the attempt that ends each
    # job rotates over the groups, so every core ends a job at every k.
    check_three_cores(sc)
    g.adapt_start(sc)
    for list_size, first_list in ((8, 1), (8, 2), (4, 1), (8, 4), (2, 1), (8, 3)):
        count = len(g.attempt_sizes(first_list, list_size))
        for rotation in range(count):
            ends = [(rotation + core) % count + 1 for core in range(CORES)]
            sc.comment(f"L = {list_size}, L_1 = {first_list}: cores 0 to 2 end at attempts {ends}")
            ids = post_together(sc, 0, [lambda attempt=attempt, **kw: g.adapt_job(sc, list_size, first_list,
                                                                                attempt, **kw)
                                        for attempt in ends])
            g.settle(sc)
            expect_cores(sc, ids)

        sc.comment(f"L = {list_size}, L_1 = {first_list}: every attempt fails on one core")
        ids = post_together(sc, 0, [lambda **kw: g.adapt_job(sc, list_size, first_list, count, g.ST_CRC_FAIL, **kw),
                                    lambda **kw: g.adapt_job(sc, list_size, first_list, 1, **kw),
                                    lambda **kw: g.adapt_job(sc, list_size, first_list, count, **kw)])
        g.settle(sc)
        expect_cores(sc, ids)

    # A second job on each core waits behind an unfinished adaptive job, so
    # the admission hold and the start after an early finish are exercised
    # on all three cores together.
    sc.comment("two jobs per core, the second held behind the first")
    for _ in range(4):
        makers = []
        for _ in range(2 * CORES):
            list_size, first_list = ((8, 1), (8, 2), (4, 1), (8, 4))[int(sc.rng.integers(0, 4))]
            count = len(g.attempt_sizes(first_list, list_size))
            attempt = int(sc.rng.integers(1, count + 1))
            makers.append(lambda list_size=list_size, first_list=first_list, attempt=attempt, **kw:
                          g.adapt_job(sc, list_size, first_list, attempt, **kw))
        post_together(sc, 0, makers)
        g.settle(sc)
    sc.finish()


# ----------------------------------------------------------------------------
# Segmented UCI and PC payloads
# ----------------------------------------------------------------------------

SEGMENTED_CODES = ((360, 1088), (401, 1300), (500, 2000), (1013, 2200), (1706, 4000))
PC_CODES = ((12, 40), (15, 100), (19, 180), (12, 250), (17, 400), (19, 1000))


def scenario_core3_segmented(g, sc):
    check_three_cores(sc)
    g.adapt_start(sc)

    def segmented(index):
        a, e = SEGMENTED_CODES[index % len(SEGMENTED_CODES)]
        return lambda **kw: sc.decode(g.DEC_UCI, a, e, 8, snr_db=4.0, **kw)

    def parity(index):
        a, e = PC_CODES[index % len(PC_CODES)]
        return lambda **kw: sc.decode(g.DEC_UCI, a, e, int(sc.rng.integers(1, 9)), snr_db=3.0, **kw)

    # Segment 1 names the core of the record. Free cores are taken in
    # order, so the first segment lands on the lowest core left free.
    for index in range(len(SEGMENTED_CODES)):
        sc.comment("segments on cores 0 and 1, PC payload on core 2")
        first, second = post_together(sc, 0, [segmented(index), parity(index)])
        g.settle(sc)
        sc.emit("oncore", first, 0)
        sc.emit("oncore", second, 2)

        sc.comment("PC payload on core 0, segments on cores 1 and 2")
        first, second = post_together(sc, 0, [parity(index + 1), segmented(index + 1)])
        g.settle(sc)
        sc.emit("oncore", first, 0)
        sc.emit("oncore", second, 1)

        sc.comment("two PC payloads on cores 0 and 1, segment 1 on core 2")
        ids = post_together(sc, 0, [parity(index + 2), parity(index + 3), segmented(index + 2)])
        g.settle(sc)
        expect_cores(sc, ids)

        sc.comment("two segmented jobs, the second starting on core 2")
        first, second = post_together(sc, 0, [segmented(index + 3), segmented(index + 4)])
        g.settle(sc)
        sc.emit("oncore", first, 0)
        sc.emit("oncore", second, 2)

    # Three fixed-list blockers leave one job slot free on every core. The
    # segments go to the two cores whose blockers finish first and start 4
    # cycles after them, which checks the ranking by predicted finish. The
    # segmented job is posted only when every blocker has started, because a
    # blocker still bound and not admitted ranks its core last.
    list_size = sc.list_max
    count = len(g.attempt_sizes(1, list_size))
    long_code, mid_code = (501, 1024), (250, 800)
    layouts = (
        ((long_code, long_code, long_code), (0, 1)),
        ((long_code, mid_code, mid_code), (1, 2)),
        ((mid_code, long_code, mid_code), (0, 2)),
    )
    for codes, chosen in layouts:
        for targets in ((count, 1), (1, count), (0, 2)):
            sc.comment(f"blockers {codes}, segments behind cores {chosen}, ending at attempts {targets} (0: all fail)")
            clear_busy(g, sc)
            blockers = []
            for a, e in codes:
                blockers.append(sc.decode(g.DEC_UCI, a, e, list_size, 0, snr_db=10.0)[0])
                sc.wait(200)
            wait_all_busy(g, sc)
            llrs = g.segment_search(sc, 360, 1088, list_size, 1, targets)
            job_id, _ = sc.decode(g.DEC_UCI, 360, 1088, list_size, 0, llrs=llrs, first_list=1,
                                  flags=g.FLAG_SEGTIME)
            g.settle(sc)
            expect_cores(sc, blockers)
            sc.emit("segtime", job_id, blockers[chosen[0]], blockers[chosen[1]])
            sc.emit("oncore", job_id, chosen[0])
    # Pairs on shared LLRs fill both job slots of cores 0 and 1, so both
    # segments go to core 2, where segment 2 keeps its start.
    blocker_codes = []
    for _ in range(2):
        _, llrs = sc.noisy_job(g.DEC_UCI, *long_code, 10.0)
        addr = sc.alloc(long_code[1])
        sc.mem(addr, g.pack_bytes(llrs))
        blocker_codes.append((llrs, addr))
    for targets in ((1, count), (2, 0), (1, 1)):
        sc.comment(f"both segments on core 2, ending at attempts {targets} (0: all fail)")
        blockers = [sc.decode(g.DEC_UCI, *long_code, list_size, 0, llrs=llrs, in_addr=addr)[0]
                    for llrs, addr in blocker_codes for _ in range(2)]
        llrs = g.segment_search(sc, 360, 1088, list_size, 1, targets)
        job_id, _ = sc.decode(g.DEC_UCI, 360, 1088, list_size, 0, llrs=llrs, first_list=1)
        g.settle(sc)
        sc.emit("core", blockers[0], blockers[1], 1)
        sc.emit("core", blockers[2], blockers[3], 1)
        sc.emit("oncore", blockers[0], 0)
        sc.emit("oncore", blockers[2], 1)
        sc.emit("oncore", job_id, 2)
    sc.finish()


# ----------------------------------------------------------------------------
# Every path failing CRC
# ----------------------------------------------------------------------------

def scenario_core3_crc_fail(g, sc):
    check_three_cores(sc)
    sc.start()
    sc.setup()
    sc.comment("noise on CRC-11, CRC-6 and a segmented code, one job per core")
    for a, e in ((100, 400), (40, 1000), (15, 120), (500, 2000)):
        segments = 1 + gwparams.code_params(g.DEC_UCI, a, e)["segmented"]
        for list_size in (1, 8):
            ids = post_together(sc, 1, [lambda **kw: noise_decode(g, sc, a, e, list_size, **kw)
                                        for _ in range(CORES)])
            g.settle(sc)
            for job_id, core in zip(ids, burst_cores([segments] * CORES)):
                sc.emit("oncore", job_id, core)

    sc.comment("adaptive jobs failing every attempt, one per core")
    for list_size, first_list in ((8, 1), (8, 2), (4, 1)):
        count = len(g.attempt_sizes(first_list, list_size))
        ids = post_together(sc, 2, [lambda **kw: g.adapt_job(sc, list_size, first_list, count, g.ST_CRC_FAIL, **kw)
                                    for _ in range(CORES)])
        g.settle(sc)
        expect_cores(sc, ids)

    sc.comment("a passing job queued behind a failing one on every core")
    for _ in range(2):
        makers = [lambda **kw: noise_decode(g, sc, 100, 400, 8, **kw) for _ in range(CORES)]
        makers += [lambda **kw: sc.decode(g.DEC_UCI, 100, 400, 8, snr_db=6.0, **kw) for _ in range(CORES)]
        post_together(sc, 3, makers)
        g.settle(sc)
    g.expect_counters(sc)
    sc.finish()


# ----------------------------------------------------------------------------
# Unreachable deadline on a busy block
# ----------------------------------------------------------------------------

def deadline_probes(g, sc):
    # Deadlines come from a reference job timed on an idle core 0. Long
    # decodes keep the lower cores busy, so the probe runs on the next core
    # with the same post-to-finish time. The probe is posted only once every
    # blocker has started, because the construction of a blocker still in
    # progress holds up the probe's own and so its start.
    jitter = 4
    code, rntis, clean, in_addr = g.clean_timed_job(sc)
    reference = sc.decode(*code, 8, 0, llrs=clean, rntis=rntis, in_addr=in_addr)[0]
    g.settle(sc)
    for core in range(CORES):
        for delta, status in ((jitter, None), (-jitter - 1, g.ST_DEADLINE)):
            sc.comment(f"deadline {delta} cycles past the reference time, on core {core}")
            clear_busy(g, sc)
            blockers = [g.long_decode(sc, ring=2)[0] for _ in range(core)]
            for addr in busy_registers(g)[:core]:
                sc.poll(addr, 0, equal=False)
            sc.wait(100)
            job_id, words = sc.decode(*code, 8, 0, llrs=clean, rntis=rntis, in_addr=in_addr, post=False,
                                      status=status)
            sc.emit("postrel", 0, reference, delta & 0xFFFFFFFF, *words)
            g.settle(sc)
            expect_cores(sc, blockers)
            if status is None:
                sc.emit("slack", job_id, 0, 2 * jitter)
                sc.emit("oncore", job_id, core)


def scenario_core3_deadline(g, sc):
    from gwmodel import decoder
    check_three_cores(sc)
    g.timed_setup(sc)
    deadline_probes(g, sc)
    long_cycles = decoder.decode_cycles(g.DEC_UCI, 501, 1024, sc.shortcuts, fork=sc.fork)

    for round_index in range(2):
        sc.comment(f"round {round_index}: both job slots of every core taken by long decodes")
        clear_busy(g, sc)
        blockers = post_together(sc, 2, [lambda **kw: g.long_decode(sc, **kw) for _ in range(2 * CORES)])
        wait_all_busy(g, sc)

        sc.comment("deadlines already passed or too close at pool entry")
        for offset in (-100, -1, 0, 5, 20):
            sc.decode(g.DEC_UCI, 40, 200, 4, 0, deadline=offset & 0xFFFFFFFF, status=g.ST_DEADLINE)
        sc.encode(g.ENC_PBCH, 32, 864, 1, deadline=5, status=g.ST_DEADLINE)

        # A slot frees only when a blocker finishes, and the next start on
        # that core is then the finish of the blocker queued behind it.
        sc.comment("reachable at pool entry, not behind the blockers")
        for _ in range(2):
            sc.decode(g.DEC_UCI, 100, 400, 8, 0, deadline=long_cycles + 500, status=g.ST_DEADLINE)

        sc.comment("jobs with far deadlines run after the blockers")
        g.random_decode(sc, ring=3)
        g.random_decode(sc, ring=1, list_size=8)
        g.random_encode(sc, ring=3)
        sc.done()
        expect_cores(sc, blockers[:CORES])
    g.expect_counters(sc)
    sc.finish()


# ----------------------------------------------------------------------------
# LLR fetch error on a busy block
# ----------------------------------------------------------------------------

def llr_error_round(g, sc, failing):
    a, e = 60, 864
    keys = []
    for _ in range(CORES):
        addr = sc.alloc(e)
        _, llrs = sc.noisy_job(g.DEC_UCI, a, e, 4.0)
        sc.mem(addr, g.pack_bytes(llrs))
        keys.append((addr, llrs))

    def on_key(key, list_size=8, **kw):
        addr, llrs = keys[key]
        status = g.ST_LLR_FETCH if key == failing else None
        return sc.decode(g.DEC_UCI, a, e, list_size, llrs=llrs, in_addr=addr, status=status, **kw)[0]

    sc.comment("one long decode per core, staggered so that core 0 finishes first")
    blockers = []
    for _ in range(CORES):
        blockers.append(g.long_decode(sc, ring=2)[0])
        sc.wait(200)
    sc.wait(400)

    # The owners take the free slot of each core in the order of the
    # blockers' finishes. With slow recovery reads their halves are still
    # loading when the blockers end, so each sharer joins the half of its
    # owner on the same core while the later owners wait in read-ahead.
    sc.comment(f"owners on keys 0 to 2, error on the second recovery burst of key {failing}")
    sc.emit("lat", g.ID_REC, 3000, 3200)
    sc.emit("inject", 0, g.ID_REC, 2, keys[failing][0], keys[failing][0] + e, g.SLVERR)
    owners = [on_key(key, ring=0) for key in range(CORES)]
    sc.wait(100)
    sc.comment("sharers join when the blockers free their slots")
    sharers = [on_key(key, list_size=(4, 2, 1)[key], ring=0) for key in range(CORES)]
    sc.comment(f"a third job on key {failing} is not bound to the failed half and recovers again")
    addr, llrs = keys[failing]
    sc.decode(g.DEC_UCI, a, e, 2, 1, llrs=llrs, in_addr=addr)
    sc.comment("other jobs behind the error")
    g.random_decode(sc, ring=3)
    g.random_decode(sc, ring=3)
    sc.done()
    sc.emit("lat", g.ID_REC, 2, 24)
    expect_cores(sc, blockers)
    for key in range(CORES):
        if key != failing:
            sc.emit("oncore", owners[key], key)
            sc.emit("core", owners[key], sharers[key], 1)
    sc.rd(g.REG_ERR_STATUS, g.ERR_LLR_FETCH, g.ERR_LLR_FETCH)
    sc.wr(g.REG_ERR_STATUS, g.ERR_LLR_FETCH)

    sc.comment(f"key {failing} decodes again, the second job sharing the half of the first")
    first, second = post_together(sc, 0, [lambda **kw: sc.decode(g.DEC_UCI, a, e, size, llrs=llrs, in_addr=addr,
                                                                  **kw)
                                           for size in (8, 3)])
    g.settle(sc)
    sc.emit("oncore", first, 0)
    sc.emit("core", first, second, 1)


def scenario_core3_llr_error(g, sc):
    check_three_cores(sc)
    sc.start()
    sc.setup()
    for failing in range(CORES):
        llr_error_round(g, sc, failing)
    g.expect_counters(sc)
    sc.finish(err_allow=g.ERR_LLR_FETCH)


# ----------------------------------------------------------------------------
# Three completions in one cycle behind a full completion ring
# ----------------------------------------------------------------------------

TOOTH_CODE  = (12, 32)
ANCHOR_CODE = (40, 1000)
PAIR_CODE   = (360, 1088)
TEETH       = 14


def scenario_core3_cpl_full(g, sc):
    # Two anchor jobs on one set of LLRs share a half, so both job slots of
    # core 0 are taken before the segmented jobs lead and trail arrive. Their
    # segments fill cores 1 and 2, and the teeth of the comb can then only go
    # to core 0, each queued behind the one before, with finishes D + 4 apart.
    # Moving the post of lead one cycle per round walks its finish over every
    # phase of the comb, and one round lines up all three cores.
    from gwmodel import decoder
    check_three_cores(sc)
    size = 4
    sc.start(watchdog=20_000_000)
    sc.emit("lat", 0xFFFFFFFF, 6, 6)
    sc.setup(cpl_size=size)
    tooth = decoder.decode_cycles(g.DEC_UCI, *TOOTH_CODE, sc.shortcuts, fork=sc.fork)
    anchor = decoder.decode_cycles(g.DEC_UCI, *ANCHOR_CODE, sc.shortcuts, fork=sc.fork)
    pair = decoder.decode_cycles(g.DEC_UCI, *PAIR_CODE, sc.shortcuts, fork=sc.fork)
    period = tooth + g.ATTEMPT_GAP
    pair_llrs = [sc.noisy_job(g.DEC_UCI, *PAIR_CODE, 6.0)[1] for _ in range(2)]
    tooth_llrs = [sc.noisy_job(g.DEC_UCI, *TOOTH_CODE, 6.0)[1] for _ in range(4)]
    anchor_llrs = sc.noisy_job(g.DEC_UCI, *ANCHOR_CODE, 6.0)[1]
    anchor_addr = sc.alloc(ANCHOR_CODE[1])
    sc.mem(anchor_addr, g.pack_bytes(anchor_llrs))

    def anchor_job():
        return sc.decode(g.DEC_UCI, *ANCHOR_CODE, 8, 0, llrs=anchor_llrs, in_addr=anchor_addr)[0]

    def tooth_job(index, kick=True):
        return sc.decode(g.DEC_UCI, *TOOTH_CODE, 8, 0, llrs=tooth_llrs[index % len(tooth_llrs)], kick=kick)[0]

    def pair_job(index):
        return sc.decode(g.DEC_UCI, *PAIR_CODE, 8, 0, llrs=pair_llrs[index])[0]

    # Timing of a round
    first_offset = 120
    teeth_after = 60
    pause_after = max(0, pair - 5 * period)
    if first_offset + period + 16 + teeth_after >= anchor:
        raise RuntimeError("the teeth must be posted before the first anchor job frees its slot")

    # The finish of lead does not follow its post cycle for cycle, because
    # admission waits for result slots that the writer frees in its own
    # order, so one walk can step over the aligned phase. A second walk
    # with one more cycle of memory latency shifts the phases of both.
    for latency in (6, 7):
        sc.emit("lat", 0xFFFFFFFF, latency, latency)
        for offset in range(first_offset, first_offset + period + 16):
            sc.comment(f"lead posted {offset} cycles after the anchor jobs")
            anchors = [anchor_job(), anchor_job()]
            sc.wait(offset)
            lead = pair_job(0)
            trail = pair_job(1)

            # The teeth wait in the pool until the first anchor job finishes.
            sc.wait(teeth_after)
            comb = [tooth_job(index, kick=False) for index in range(TEETH - 2)]
            sc.emit("kick", 0)

            # The consumer stops about five teeth before the pair finishes, so
            # the ring is full when it does and at most eight results are held.
            sc.wait(max(0, pause_after - teeth_after))
            sc.emit("cpause", 1)
            sc.wait(3 * pair)
            sc.emit("rdsave", 0, g.REG_CPL_PROD)
            sc.wait(1000)
            sc.emit("rdsame", 0, g.REG_CPL_PROD)
            sc.rd(g.REG_STATUS, 0, 0x10)
            sc.emit("cpause", 0)
            g.settle(sc)

            # Placement that follows from the rule whatever the front-end timing
            sc.emit("core", anchors[0], anchors[1], 1)
            sc.emit("oncore", anchors[0], 0)
            sc.emit("oncore", lead, 1)
            sc.emit("oncore", trail, 1)
            sc.emit("oncore", comb[0], 0)
            sc.emit("oncore", comb[1], 0)
    sc.emit("donemeet", 3)
    g.expect_counters(sc)
    sc.finish()


# ----------------------------------------------------------------------------
# Reset with three cores running
# ----------------------------------------------------------------------------

def scenario_core3_reset(g, sc):
    check_three_cores(sc)
    sc.start()
    sc.emit("bp", 10, 10, 10, 10, 10)
    sc.setup()
    events = [g.EV_NOW, g.EV_R, g.EV_NOW, g.EV_B, g.EV_NOW, g.EV_R_INNER, g.EV_NOW, g.EV_AR]
    for round_index, event in enumerate(events):
        sc.comment(f"round {round_index}: long decodes on three cores, reset on event {event}")
        clear_busy(g, sc)
        post_together(sc, 0, [lambda **kw: g.long_decode(sc, **kw) for _ in range(CORES)])
        wait_all_busy(g, sc)
        for _ in range(3):
            g.random_decode(sc)
        g.random_encode(sc)
        if event == g.EV_NOW:
            sc.wait(int(sc.rng.integers(0, 1500)))
        nth = int(sc.rng.integers(1, 5))
        hold = int(sc.rng.integers(1, 8))
        if round_index % 2:
            coalesce = int(sc.rng.integers(2, 9))
            sc.emit("resetw", event, nth, hold, g.REG_IRQ_COALESCE, coalesce)
            sc.generation = {}
            sc.rd(g.REG_IRQ_COALESCE, coalesce)
        else:
            sc.reset(event, nth, hold)
        sc.rd(g.REG_CTRL, 0)
        sc.rd(g.REG_STATUS, 0x10, 0x1F1F)
        sc.rd(g.REG_ERR_STATUS, 0)
        for addr in busy_registers(g):
            sc.rd(addr, 0)
        sc.setup()

        sc.comment("one job per core after the reset")
        ids = post_together(sc, 1, [lambda **kw: g.random_decode(sc, **kw) for _ in range(CORES)])
        g.settle(sc)
        expect_cores(sc, ids)
    sc.finish()


# ----------------------------------------------------------------------------
# Result writer order under write back-pressure
# ----------------------------------------------------------------------------

# Hold windows of the write channels, as (start, length, B held), in cycles
# from the start of the check
WRITE_HOLDS = ((2_000, 3_000, 0), (9_000, 5_000, 1), (18_000, 2_500, 0), (25_000, 6_000, 0),
               (35_000, 4_000, 1))
WRITER_ROUNDS = 300
ROUND_WAIT = 60


def writer_codes(sc):
    if sc.build == "handset":
        return (0, 12, 64), (6, 12, 200)
    return (2, 12, 32), (4, 40, 108)


def ready_window(sc, job_id, source, decode=None):
    if decode is None:
        low, high = writer.ready_lag(source)
        group = 0
    else:
        job_type, a, e = decode
        low, high = writer.ready_lag(source, 1 << gwparams.code_params(job_type, a, e)["n_log2"])
        group = writer.code_group(job_type, a, e)
    sc.emit("rdywin", job_id, source, low, high, group)


def scenario_writer_order(g, sc, reject_ring=3, decode_rings=(0, 1, 2)):
    # Short decodes keep every core finishing while the write channels are
    # held, so the writer always has a core record ready when it picks.
    # Under a fixed source order that starves the encoder and the reject
    # queue until the decodes stop.
    cores = gwparams.BUILDS[sc.build]["cores"]
    decode_code, encode_code = writer_codes(sc)
    sc.start()
    # Sparse write handshakes make the writer slower than the cores, so
    # its result slots stay full and a core record is ready at every pick.
    sc.emit("lat", 0xFFFFFFFF, 4, 12)
    sc.emit("bp", 95, 95, 0, 0, 10)
    sc.setup(coalesce=8)
    sc.emit("cfg", "writerorder", writer.wait_bound(cores))
    sc.emit("cfg", "writerentries", writer.entry_bound(cores))
    for start, length, hold_b in WRITE_HOLDS:
        sc.emit("wrhold", start, length, 1, 0, hold_b)

    for round_index in range(WRITER_ROUNDS):
        ring = decode_rings[round_index % len(decode_rings)]
        for _ in range(3):
            job_id, _ = sc.decode(decode_code[0], *decode_code[1:], 8, ring, snr_db=6.0, kick=False)
            ready_window(sc, job_id, writer.CORE, decode_code)
        sc.emit("kick", ring)
        if round_index % 4 == 1:
            job_type, a, e = encode_code
            rnti = int(sc.rng.integers(1, 0xFFFF)) if job_type == g.ENC_DCI else 0
            job_id, _, _ = sc.encode(job_type, a, e, 3, rnti=rnti)
            ready_window(sc, job_id, writer.ENCODER)
        if round_index % 16 == 7:
            job_id, _ = sc.decode(decode_code[0], *decode_code[1:], 8, reject_ring, deadline=5,
                                  status=g.ST_DEADLINE)
            ready_window(sc, job_id, writer.REJECT)
        sc.wait(ROUND_WAIT)
    sc.done()
    sc.emit("writerorder")
    g.expect_counters(sc)
    sc.finish()


def scenario_writer_order_reject_ring(g, sc):
    # Ring 3 keeps the encodes and ring 1 holds nothing but the rejects, so
    # a reject does not wait for room in the pool.
    scenario_writer_order(g, sc, reject_ring=1, decode_rings=(0, 2))


# ----------------------------------------------------------------------------
# Registration
# ----------------------------------------------------------------------------

def register(g):
    for name, scenario in (
        ("core3_adapt",                scenario_core3_adapt),
        ("core3_segmented",            scenario_core3_segmented),
        ("core3_crc_fail",             scenario_core3_crc_fail),
        ("core3_deadline",             scenario_core3_deadline),
        ("core3_llr_error",            scenario_core3_llr_error),
        ("core3_cpl_full",             scenario_core3_cpl_full),
        ("core3_reset",                scenario_core3_reset),
        ("writer_order",               scenario_writer_order),
        ("writer_order_reject_ring",   scenario_writer_order_reject_ring),
    ):
        g.SCENARIOS[name] = lambda sc, scenario=scenario: scenario(g, sc)
