# ============================================================================
# gen_place.py : placement and utilization scenarios of three cores
# ============================================================================

import numpy as np

from gwmodel import decoder, params as gwparams, schedule

LONG_CODE = (501, 1024)
SHORT_CODE = (12, 32)
UTIL_CODE = (40, 120)
SLOT_JOBS = 69
USER_TAGS = 12
DECODE_LIMIT = 3500

# first three codes of each burst round, chosen so that the later three
# land on the cores in a different order each round
BURST_ROUNDS = (
    (LONG_CODE, (300, 700), (200, 600)),
    ((450, 1000), LONG_CODE, (100, 400)),
    ((100, 400), (300, 700), LONG_CODE),
)
TIMER_BASES = (0x0000_0000, 0x9000_0000)
REG_CNT_BUSY2 = 0x060

# per-core utilization in 0.1 %
UTIL_BUDGET = 900
UTIL_TOLERANCE = 30

# cycles between the two finishes a deadline must tell apart
DEADLINE_MARGIN = 400

# ring draws of a utilization scenario before the seed is given up
RING_DRAWS = 16

g = None


# ----------------------------------------------------------------------------
# Model jobs
# ----------------------------------------------------------------------------

def cores_of(sc):
    return gwparams.BUILDS[sc.build]["cores"]


def model_job(sc, job_id, code, post, ring=0, deadline=None):
    a, e = code
    cycles = decoder.decode_cycles(g.DEC_UCI, a, e, sc.shortcuts, fork=sc.fork)
    code = gwparams.code_params(g.DEC_UCI, a, e)
    job = schedule.Job(job_id, cycles, 1 << code["n_log2"], e, ring=ring, post=post, k=code["k"])
    if deadline is not None:
        job.deadline = post + deadline
    return job


class UnstablePlacement(RuntimeError):
    pass


def predict(jobs, num_cores, placed=True):
    """Run the schedule model over every front end of the sweep, and keep the cores only if they agree."""
    runs = [schedule.run(schedule.copy_jobs(jobs), num_cores, front) for front in schedule.sweep()]
    nominal = runs[0]
    for run in runs[1:]:
        for mine, other in zip(nominal, run):
            if mine.rejected or other.rejected:
                raise RuntimeError(f"job {mine.ident}: core {mine.core} or {other.core}, rejected {mine.rejected} or "
                                   f"{other.rejected}, depending on the front-end timing")
            if placed and mine.core != other.core:
                raise UnstablePlacement(f"job {mine.ident} on core {mine.core} or {other.core} depending on the "
                                        f"front-end timing")
    return nominal, runs


def check_cores(sc, jobs):
    for job in jobs:
        sc.emit("oncore", job.ident, job.core)


def post_together(sc, rings):
    for ring in sorted(set(rings)):
        sc.emit("kick", ring)


def uci(sc, code, ring=0, snr_db=8.0, **extra):
    return sc.decode(g.DEC_UCI, *code, 8, ring, snr_db=snr_db, **extra)[0]


# ----------------------------------------------------------------------------
# Placement traffic
# ----------------------------------------------------------------------------

def burst_round(sc, codes, timeline):
    """Three jobs posted together on an idle block, then three more while they run."""
    sc.comment(f"codes {codes} posted together on an idle block")
    jobs = []
    for code in codes:
        jobs.append(model_job(sc, uci(sc, code, kick=False), code, timeline))
    sc.emit("kick", 0)

    later = timeline + 1200
    sc.wait(1200)
    sc.comment("three more while the first three run, one per core")
    for code in (SHORT_CODE, (100, 400), (200, 600)):
        jobs.append(model_job(sc, uci(sc, code, kick=False), code, later))
    sc.emit("kick", 0)
    g.settle(sc)
    return jobs


def stale_sequence(sc, timeline):
    """Two long jobs and a short one, then B and C while core 2 holds a stale finish."""
    sc.comment("long jobs on cores 0 and 1, a short one on core 2 that finishes early")
    jobs = [model_job(sc, uci(sc, code, kick=False), code, timeline) for code in (LONG_CODE, LONG_CODE, SHORT_CODE)]
    sc.emit("kick", 0)
    sc.wait(1200)

    # C's deadline lies between its finish on core 0 and its finish behind B
    # on core 2, both from the model, with a margin on each side. C is on
    # ring 1, so B on ring 0 is selected first whatever the deadlines.
    later = timeline + 1200
    b_job = model_job(sc, 0, LONG_CODE, later, ring=0)
    c_job = model_job(sc, 0, LONG_CODE, later, ring=1)
    trial = jobs + [b_job, c_job]
    nominal, runs = predict(trial, cores_of(sc))
    right = max(run[4].finish for run in runs) - c_job.post
    wrong = min(run[3].finish for run in runs) + schedule.TURNAROUND + c_job.cycles - c_job.post
    if wrong - right < 2 * DEADLINE_MARGIN:
        raise RuntimeError(f"job C finishes {right} or {wrong} cycles after its post, too close to tell apart")
    deadline = right + DEADLINE_MARGIN

    sc.comment(f"B goes to core 2, C with a deadline {deadline} cycles out must not follow B")
    b_job.ident = uci(sc, LONG_CODE, ring=0, kick=False)
    c_job.ident = uci(sc, LONG_CODE, ring=1, kick=False, deadline=deadline)
    c_job.deadline = c_job.post + deadline
    post_together(sc, (0, 1))
    jobs += [b_job, c_job]

    sc.wait(800)
    sc.comment("a later job goes to the core that finishes first")
    jobs.append(model_job(sc, uci(sc, (100, 400)), (100, 400), later + 800))
    g.settle(sc)
    return jobs


def placement_traffic(sc):
    jobs = []
    for codes in BURST_ROUNDS[:2]:
        jobs += burst_round(sc, codes, 0)
    jobs += stale_sequence(sc, 0)
    return jobs


def expect_placement(sc, jobs):
    """Model each idle-to-idle round on its own, since the block is idle between them."""
    rounds, current = [], []
    for job in jobs:
        if current and job.post < current[-1].post:
            rounds.append(current)
            current = []
        current.append(job)
    rounds.append(current)
    for group in rounds:
        nominal, _ = predict(group, cores_of(sc))
        for job, modelled in zip(group, nominal):
            job.core = modelled.core
            job.start, job.finish = modelled.start, modelled.finish
            if modelled.rejected:
                raise RuntimeError(f"job {job.ident} is rejected in the model")
    return jobs


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------

def scenario_core3_burst(sc):
    sc.start()
    sc.emit("lat", 0xFFFFFFFF, 6, 6)
    sc.setup()
    jobs = expect_placement(sc, [job for codes in BURST_ROUNDS for job in burst_round(sc, codes, 0)])
    for index in range(0, len(jobs), 6):
        first, second, third = jobs[index:index + 3]
        sc.emit("core", first.ident, second.ident, 0)
        sc.emit("core", first.ident, third.ident, 0)
        sc.emit("core", second.ident, third.ident, 0)
        sc.emit("startgap", first.ident, second.ident, 2, -400, second.start - first.start + 400)
        sc.emit("startgap", first.ident, third.ident, 2, -400, third.start - first.start + 400)
        for later in jobs[index + 3:index + 6]:
            for other in jobs[index + 3:index + 6]:
                if later.ident < other.ident:
                    sc.emit("core", later.ident, other.ident, 0)
    check_cores(sc, jobs)

    # Both segments are admitted in one decision on two idle cores, with the
    # same code each, so their done pulses fall in one cycle.
    sc.comment("segmented job on an idle block, its segments on two cores at once")
    a, e = 400, 1100
    code = gwparams.code_params(g.DEC_UCI, a, e)
    if not code["segmented"] or code["filler"]:
        raise RuntimeError("the segment pair needs a segmented code without a filler bit")
    sc.decode(g.DEC_UCI, a, e, 8, 0, snr_db=8.0)
    g.settle(sc)
    sc.emit("donemeet", 2)
    sc.finish()


def scenario_core3_stale(sc):
    sc.start()
    sc.emit("lat", 0xFFFFFFFF, 6, 6)
    sc.setup()
    jobs = expect_placement(sc, stale_sequence(sc, 0))
    check_cores(sc, jobs)
    x0, x1, x2, b_job, c_job, d_job = jobs
    if (b_job.core, c_job.core, d_job.core) != (2, 0, 1):
        raise RuntimeError(f"model places B, C and D on {b_job.core}, {c_job.core} and {d_job.core}")
    sc.emit("core", c_job.ident, x0.ident, 1)
    sc.emit("core", c_job.ident, b_job.ident, 0)
    sc.emit("startgap", x0.ident, c_job.ident, 0, schedule.TURNAROUND, schedule.TURNAROUND)
    sc.finish()


def scenario_core3_place_base(sc):
    # Each pass starts from a reset with the same testbench seed and the same
    # descriptors, so only the timer start differs and every record and
    # completion must move by exactly the difference of the starts.
    sc.start()
    mix_seed = int(sc.rng.integers(1, 1 << 31))
    tb_seed = int(sc.rng.integers(1, 1 << 31))
    base = sc.next_addr
    runs = []
    for timer in TIMER_BASES:
        sc.emit("lat", 0xFFFFFFFF, 6, 6)
        sc.reset(g.EV_NOW, 0, 3)
        sc.emit("cfg", "timer", timer, 48000)
        sc.emit("cfg", "seed", tb_seed)
        sc.rng = np.random.default_rng(mix_seed)
        sc.next_addr = base
        sc.comment(f"pass with the cycle count from {timer:08x}")
        sc.setup()
        jobs = expect_placement(sc, placement_traffic(sc))
        check_cores(sc, jobs)
        runs.append(jobs)
    for first, second in zip(*runs):
        sc.emit("samerel", first.ident, second.ident, TIMER_BASES[1] - TIMER_BASES[0])
    sc.finish()


def user_code(sc):
    if sc.rng.random() < 0.2:
        return g.uci_code(sc, int(sc.rng.integers(9, 11)), (100, 359))
    return g.uci_code(sc, int(sc.rng.integers(5, 9)), (12, 80))


def scenario_core3_users(sc):
    sc.start()
    sc.emit("lat", 0xFFFFFFFF, 4, 12)
    sc.setup()
    count = 60
    codes = [user_code(sc) for _ in range(count)]
    rings = [int(ring) for ring in sc.rng.integers(0, 4, count)]
    ranks = sc.rng.permutation(count)

    # deadlines in a random order, all past the model's last finish
    trial = [model_job(sc, index, code, 0, ring) for index, (code, ring) in enumerate(zip(codes, rings))]
    _, runs = predict(trial, cores_of(sc), placed=False)
    last = max(job.finish for run in runs for job in run)
    base = 2 * last + 2000
    step = 50

    sc.comment(f"{count} users over four rings, deadlines {base} to {base + step * count} cycles out")
    sc.emit("mark")
    first = sc.next_job
    segments = []
    for index, (code, ring, rank) in enumerate(zip(codes, rings, ranks)):
        a, e = code
        list_size = sc.random_list()
        _, llrs = sc.noisy_job(g.DEC_UCI, a, e, float(sc.rng.choice([1.0, 3.0, 6.0])))
        extra = {}
        if index < USER_TAGS:
            extra = {"tag": index, "gen": 1, "in_addr": sc.arm(index, e)}
            segments.append((index, llrs))
        sc.decode(g.DEC_UCI, a, e, list_size, ring, llrs=llrs, kick=False, deadline=base + step * int(rank),
                  shift=int(sc.rng.choice([0, 0, 1])), **extra)
    post_together(sc, rings)
    for tag, llrs in segments:
        sc.stream(1 + tag, tag, llrs, gap=5)
    sc.done(2_000_000)
    for core in range(cores_of(sc)):
        sc.emit("corejobs", first, sc.next_job - 1, core, 1, count)
    sc.emit("util", first, sc.next_job - 1)
    sc.rd(g.REG_CNT["DEADLINE"], 0)
    sc.finish()


def stable_rings(sc, count):
    """Ring draw whose placement does not depend on the front-end timing."""
    # A refused draw is followed by the next one from the same generator, so
    # a seed whose first draw is stable keeps the stimulus it always had.
    for draw in range(1, RING_DRAWS + 1):
        rings = [int(ring) for ring in sc.rng.integers(0, 4, count)]
        trial = [model_job(sc, index, UTIL_CODE, 0, ring) for index, ring in enumerate(rings)]
        try:
            nominal, _ = predict(trial, cores_of(sc))
        except UnstablePlacement as refusal:
            sc.comment(f"ring draw {draw} refused, {refusal}")
            continue
        return rings, nominal
    raise RuntimeError(f"none of {RING_DRAWS} ring draws has a placement independent of the front-end timing")


def scenario_core3_util(sc, count):
    sc.start()
    sc.emit("lat", 0xFFFFFFFF, 6, 6)
    sc.setup()
    rings, nominal = stable_rings(sc, count)
    per_core, whole = schedule.utilization(nominal, cores_of(sc))
    expected = min(int(core["share"] * 1000) for core in per_core)
    minimum = UTIL_BUDGET if count >= 60 else expected - UTIL_TOLERANCE
    for core, figures in enumerate(per_core):
        sc.comment(f"model: core {core} runs {figures['jobs']} jobs, {100 * figures['share']:.1f} % busy")
    sc.comment(f"model: {100 * whole:.1f} % busy over the whole span")

    sc.emit("mark")
    first = sc.next_job
    for ring in rings:
        uci(sc, UTIL_CODE, ring, snr_db=4.0, kick=False)
    post_together(sc, rings)
    sc.done()
    for core, figures in enumerate(per_core):
        sc.emit("corejobs", first, sc.next_job - 1, core, figures["jobs"], figures["jobs"])
    sc.emit("utilmin", minimum, expected, int(whole * 1000))
    sc.emit("util", first, sc.next_job - 1)
    sc.finish()


def scenario_core3_slot1024(sc):
    sc.start(watchdog=6_000_000)
    sc.emit("lat", 0xFFFFFFFF, 6, 6)
    sc.setup()
    rings = [index % 2 for index in range(SLOT_JOBS)]
    trial = [model_job(sc, index, LONG_CODE, 0, ring) for index, ring in enumerate(rings)]
    figures = {}
    for cores in (3, 2):
        nominal, _ = predict(trial, cores)
        figures[cores] = schedule.decoded_within(nominal, 0)
    sc.comment(f"model: {figures[3]} jobs decoded in one slot with three cores, {figures[2]} with two")
    if figures[3] >= SLOT_JOBS:
        raise RuntimeError("every posted job fits the slot, so the count would not be limited by the cores")

    sc.emit("mark")
    first = sc.next_job
    for ring in rings:
        uci(sc, LONG_CODE, ring, snr_db=4.0, kick=False)
    post_together(sc, rings)
    sc.done(3_000_000)
    sc.emit("slotjobs", first, sc.next_job - 1, schedule.SLOT_CYCLES, figures[3], figures[2])
    for job in range(first, sc.next_job):
        sc.emit("cycmax", job, DECODE_LIMIT)
    sc.emit("util", first, sc.next_job - 1)
    sc.finish()


def scenario_core3_busy2(sc):
    sc.start()
    sc.setup()
    sc.rd(REG_CNT_BUSY2, 0)
    sc.emit("mark")
    first = sc.next_job
    for _ in range(3):
        g.long_decode(sc, ring=0, kick=False)
    sc.emit("kick", 0)
    sc.done()
    sc.emit("util", first, sc.next_job - 1)
    if cores_of(sc) < 3:
        sc.rd(REG_CNT_BUSY2, 0)
    else:
        sc.rd(REG_CNT_BUSY2, 0, mask=0)
    sc.wr(REG_CNT_BUSY2, 0x1234)
    sc.rd(REG_CNT_BUSY2, 0)
    sc.finish()


def register(module):
    global g
    g = module
    g.SCENARIOS.update({
        "core3_burst":      scenario_core3_burst,
        "core3_stale":      scenario_core3_stale,
        "core3_place_base": scenario_core3_place_base,
        "core3_users":      scenario_core3_users,
        "core3_util60":     lambda sc: scenario_core3_util(sc, 60),
        "core3_util40":     lambda sc: scenario_core3_util(sc, 40),
        "core3_slot1024":   scenario_core3_slot1024,
        "core3_busy2":      scenario_core3_busy2,
    })
