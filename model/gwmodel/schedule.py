# ============================================================================
# schedule.py : job placement and core timing over the cost table
# ============================================================================

import dataclasses
import math

ADMIT_LATENCY = 8
TURNAROUND = 4
JOB_SLOTS = 2
POOL_SIZE = 16
SLOT_CYCLES = 48000


# ----------------------------------------------------------------------------
# Front-end assumptions
# ----------------------------------------------------------------------------

@dataclasses.dataclass(frozen=True)
class FrontEnd:
    # These times are not visible at the ports. They are estimates from the
    # architecture plan (recovery at 8 LLRs per cycle into the core buffer and
    # up to 16 from memory, construction at 8 reliability entries per cycle),
    # so a placement test must give the same cores over every `sweep` entry.
    latency: int = 6
    fetch: int = 8
    recovery_start: int = 4
    construct_extra: int = 16
    release: int = 16

    def fetch_first(self):
        return self.latency + self.fetch

    def recovery(self, n, e):
        return max(n // 8, math.ceil(e / 16)) + self.recovery_start

    def construction(self, n):
        return n // 8 + int(math.log2(n)) + self.construct_extra


def sweep():
    """Front ends from half to twice the nominal times."""
    nominal = FrontEnd()
    variants = [nominal]
    for scale in (0.5, 2.0, 3.0):
        variants.append(FrontEnd(**{field.name: max(1, round(getattr(nominal, field.name) * scale))
                                    for field in dataclasses.fields(FrontEnd)}))
    variants.append(dataclasses.replace(nominal, latency=40))
    return variants


def shortest_decode(n):
    return 2 * (max(1, n // 2 // 64) + 2) + 10


# ----------------------------------------------------------------------------
# Jobs and cores
# ----------------------------------------------------------------------------

@dataclasses.dataclass
class Job:
    ident: int
    cycles: int
    n: int
    e: int
    ring: int = 0
    post: int = 0
    k: int = 0
    deadline: int = 1 << 40
    order: int = 0
    core: int = -1
    entered: int = -1
    bound: int = -1
    ready: int = -1
    start: int = -1
    finish: int = -1
    rejected: bool = False


class Core:

    def __init__(self, number, release):
        self.number = number
        self.release = release
        self.waiting = []
        self.admitted = []

    def used_slots(self, now):
        # a slot and its half are taken again only after the release delay
        holding = [job for job in self.admitted if now <= job.finish + self.release]
        return len(self.waiting) + len(holding)

    def free_now(self, now):
        return not self.waiting and not any(now < job.finish for job in self.admitted)

    def last_finish(self, now):
        # only the last admitted job, and only while it is unfinished
        if self.admitted and now < self.admitted[-1].finish:
            return self.admitted[-1].finish
        return None


def place(cores, now):
    """Core for a job that joins no half, or None when none has room."""
    open_cores = [core for core in cores if core.used_slots(now) < JOB_SLOTS]
    if not open_cores:
        return None
    free = [core for core in open_cores if core.free_now(now)]
    if free:
        return free[0]
    running = [core for core in open_cores if not core.waiting]
    if running:
        return min(running, key=lambda core: (core.last_finish(now), core.number))
    return open_cores[0]


# ----------------------------------------------------------------------------
# Cycle model
# ----------------------------------------------------------------------------

def run(jobs, num_cores, front=FrontEnd(), limit=2_000_000):
    """Place and time every job, posted at job.post, and return the jobs."""
    cores = [Core(number, front.release) for number in range(num_cores)]
    for order, job in enumerate(jobs):
        job.order = order
    unfetched = sorted(jobs, key=lambda job: (job.post, job.order))
    pool = []
    recovery_free = construct_free = 0
    next_fetch = None
    now = 0

    while now < limit:
        # descriptor fetch
        if unfetched and unfetched[0].post <= now and len(pool) < POOL_SIZE:
            if next_fetch is None:
                next_fetch = max(now, unfetched[0].post) + front.fetch_first()
            if now >= next_fetch:
                job = unfetched.pop(0)
                job.entered = now
                pool.append(job)
                next_fetch = now + front.fetch if unfetched else None

        # deadline check in the pool, against the shortest decode of the job's N
        for job in list(pool):
            if now + ADMIT_LATENCY + shortest_decode(job.n) > job.deadline:
                job.rejected = True
                pool.remove(job)

        # selection and placement, one job per cycle
        if pool:
            job = min(pool, key=lambda job: (job.ring, job.deadline, job.order))
            core = place(cores, now)
            if core is not None:
                pool.remove(job)
                job.core = core.number
                job.bound = now
                core.waiting.append(job)
                idle = now >= recovery_free
                recovery_done = max(now, recovery_free) + front.recovery(job.n, job.e)
                recovery_done += front.latency if idle else 0
                recovery_free = recovery_done
                construct_done = max(now, construct_free) + front.construction(job.n)
                construct_free = construct_done
                job.ready = max(recovery_done, construct_done)

        # admission in bind order per core
        for core in cores:
            if core.waiting and core.waiting[0].ready <= now:
                job = core.waiting.pop(0)
                previous = core.last_finish(now)
                start = now + ADMIT_LATENCY
                if previous is not None:
                    start = max(start, previous + TURNAROUND)
                if start + job.cycles > job.deadline:
                    job.rejected = True
                    continue
                job.start = start
                job.finish = start + job.cycles
                core.admitted.append(job)

        if not unfetched and not pool and all(not core.waiting for core in cores):
            break
        now += 1
    else:
        raise RuntimeError("schedule model did not finish")
    return jobs


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------

def utilization(jobs, num_cores):
    """Busy share of each core from its first start to its last finish, and over the whole span."""
    ran = [job for job in jobs if not job.rejected]
    per_core = []
    for core in range(num_cores):
        own = [job for job in ran if job.core == core]
        if not own:
            per_core.append({"jobs": 0, "busy": 0, "span": 0, "share": 0.0})
            continue
        busy = sum(job.cycles for job in own)
        span = max(job.finish for job in own) - min(job.start for job in own)
        per_core.append({"jobs": len(own), "busy": busy, "span": span, "share": busy / span})
    span = max(job.finish for job in ran) - min(job.start for job in ran)
    whole = sum(job.cycles for job in ran) / (num_cores * span)
    return per_core, whole


def decoded_within(jobs, begin, window=SLOT_CYCLES):
    return sum(1 for job in jobs if not job.rejected and job.finish - begin <= window)


def copy_jobs(jobs):
    return [dataclasses.replace(job) for job in jobs]
