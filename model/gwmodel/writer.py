# ============================================================================
# writer.py : record order rule of the result writer
# ============================================================================

import dataclasses
import itertools
import sys

CORE, ENCODER, REJECT = range(3)
SOURCE_NAMES = ("core", "encoder", "reject")

# ----------------------------------------------------------------------------
# Ready windows seen from the ports
# ----------------------------------------------------------------------------

# The specification gives no latency from an actual finish, a coded-bit
# response or a pool leave to the ready cycle at the writer. These lags are
# assumed upper bounds, so a window is wide rather than wrong. Records of
# one code share the lag of their core (traceback and record build depend
# on the code alone), which orders them by their finishes.
DECODE_LAG_BASE = 200
ENCODER_LAG = 16
REJECT_LAG = 64

# Pool entry and the earliest reject after it
ENTRY_DELAY = 2
REJECT_SETTLE = 8

# Records that wait in a queue in front of the writer enter it only when
# an entry is free, so their latest ready cycle moves behind the record
# that held the entry.
QUEUE_DEPTH = {ENCODER: 1, REJECT: 3}

# An AW request reaches the port two cycles after it is offered at the
# earliest, and the completion entry passes two register slices.
PORT_DELAY = 2
SLICE_LAG = 4


def result_slots(cores):
    return 8 if cores == 3 else 4


def wait_bound(cores):
    """Records taken ahead of a ready record, the one in the writer included."""
    return 2 * cores + 5


def entry_bound(cores):
    """Completion entries of other records from the ready cycle up to its own."""
    return wait_bound(cores) + result_slots(cores)


def ready_lag(source, n=None):
    """Lag from the observed anchor to the ready cycle, as (low, high)."""
    if source == CORE:
        return 1, 2 * n + DECODE_LAG_BASE
    if source == ENCODER:
        return 1, ENCODER_LAG
    return ENTRY_DELAY + REJECT_SETTLE, REJECT_LAG


def code_group(job_type, a, e):
    """Nonzero key shared by records whose lag from the finish is equal."""
    return 1 + (job_type << 26 | a << 15 | e) % 0x7FFFFFFE


# ----------------------------------------------------------------------------
# Records and the rule
# ----------------------------------------------------------------------------

@dataclasses.dataclass
class Record:
    name: object
    source: int
    earliest: int
    latest: int
    core: int = 0
    slot: int = None
    group: int = 0
    anchor: int = None
    written: int = None
    end: int = None
    high: int = 0
    ring: int = 0
    place: int = 0
    fetched: int = None
    room: int = None

    def rank(self):
        if self.source == CORE:
            return (CORE, self.core, self.slot)
        return (self.source, 0, 0)


def rank_before(first, second):
    """True or False when the source order decides, None when it cannot."""
    a, b = first.rank(), second.rank()
    if a[:2] != b[:2]:
        return a[:2] < b[:2]
    if a[2] is None or b[2] is None or a[2] == b[2]:
        return None
    return a[2] < b[2]


def goes_before(first, second):
    """True when first must be written before second, False for the reverse, None when undecided."""
    if first.group and first.group == second.group and first.anchor is not None and second.anchor is not None:
        if first.anchor != second.anchor:
            return first.anchor < second.anchor
        return rank_before(first, second)
    if first.latest < second.earliest:
        return True
    if second.latest < first.earliest:
        return False
    if first.earliest == first.latest == second.earliest == second.latest:
        return rank_before(first, second)
    return None


def exact_order(records):
    """Write order of records whose ready cycles are known exactly (earliest)."""
    return sorted(records, key=lambda record: (record.earliest, record.rank()[:2],
                                                record.rank()[2] if record.rank()[2] is not None else 0))


def legal_orders(records, limit=10000):
    """Every write order that the rule allows, up to limit orders."""
    orders = []
    for order in itertools.permutations(records):
        if all(goes_before(order[j], order[i]) is not True
               for i in range(len(order)) for j in range(i + 1, len(order))):
            orders.append(list(order))
            if len(orders) >= limit:
                break
    return orders


# ----------------------------------------------------------------------------
# Observed order
# ----------------------------------------------------------------------------

def queue_holds(records):
    """Latest ready cycle of each queued record while the record depth places ahead holds its entry."""
    holds = {}
    for source, depth in QUEUE_DEPTH.items():
        queued = sorted((record for record in records if record.source == source), key=lambda r: r.written)
        for index in range(depth, len(queued)):
            holds[id(queued[index])] = queued[index - depth].written + queued[index].high
    return holds


def settle_latest(records):
    """Final latest ready cycles, each ring walked in ring order, and the rejects that cannot be bounded."""
    # A ring has room once every job two or more places ahead has left the
    # pool, which is by its latest ready cycle. Entries of higher-priority
    # rings in between are not visible and not counted.
    holds = queue_holds(records)
    unbounded = []
    for ring in sorted({record.ring for record in records}):
        on_ring = sorted((record for record in records if record.ring == ring), key=lambda r: r.place)
        places = [record.place for record in on_ring]
        if len(set(places)) != len(places):
            raise ValueError(f"ring {ring}: a place is taken twice")
        entry_ahead = latest_ahead = left_by = None
        for index, record in enumerate(on_ring):
            room = max(value for value in (record.fetched, entry_ahead, left_by) if value is not None)
            record.room = room
            if record.source == REJECT:
                if record.place != index:
                    unbounded.append(record.name)
                record.latest = room + record.high
            if id(record) in holds:
                record.latest = max(record.latest, holds[id(record)])
            if record.written is not None:
                record.latest = min(record.latest, record.written - PORT_DELAY)
            if latest_ahead is not None:
                left_by = latest_ahead if left_by is None else max(left_by, latest_ahead)
            latest_ahead = record.latest
            entry_ahead = room + ENTRY_DELAY
    return unbounded


@dataclasses.dataclass
class Report:
    violations: list
    skipped: int
    compared: int
    waits: dict
    entries: dict


def check(records):
    """Violations, undecided pairs and waits of records with their write cycles and ends."""
    written = sorted(records, key=lambda record: record.written)
    violations = []
    skipped = compared = 0
    for i, first in enumerate(written):
        for second in written[i + 1:]:
            verdict = goes_before(second, first)
            if verdict is None:
                skipped += 1
                continue
            compared += 1
            if verdict:
                violations.append((first, second))
    # A record whose first AW came after the ready cycle was taken later or
    # held by the writer then. One more may have been held with its AW out.
    waits = {}
    entries = {}
    for i, record in enumerate(written):
        ahead = written[:i]
        sure = sum(1 for other in ahead if other.written > record.latest)
        most = min(i, 1 + sum(1 for other in ahead if other.written >= record.earliest))
        waits[record.name] = (sure, most)
        sure = sum(1 for other in ahead if other.end - SLICE_LAG > record.latest)
        most = sum(1 for other in ahead if other.end >= record.earliest)
        entries[record.name] = (sure, most)
    return Report(violations, skipped, compared, waits, entries)


# ----------------------------------------------------------------------------
# Log of a testbench run
# ----------------------------------------------------------------------------

def read_log(lines):
    """Records from the WRITER lines of a tb_top log."""
    records = []
    for line in lines:
        fields = line.split()
        if not fields or fields[0] != "WRITER":
            continue
        if len(fields) != 13:
            raise ValueError(f"WRITER line with {len(fields) - 1} values, expected 12: {line.strip()}")
        name, source, core, group, anchor, low, high, written, end, ring, place, fetched = (
            int(value) for value in fields[1:13])
        records.append(Record(name, source, anchor + low, anchor + high, core=core, group=group, anchor=anchor,
                              written=written, end=end, high=high, ring=ring, place=place, fetched=fetched))
    return records


def main(argv):
    if len(argv) != 3:
        print("usage: writer.py LOG CORES", file=sys.stderr)
        return 2
    with open(argv[1]) as log:
        records = read_log(log)
    if not records:
        print("no WRITER lines in the log", file=sys.stderr)
        return 1
    unbounded = settle_latest(records)
    for name in unbounded:
        print(f"record {name}: a job ahead on its ring is not in the log", file=sys.stderr)
    report = check(records)
    cores = int(argv[2])
    bound = wait_bound(cores)
    print(f"{len(records)} records, {report.compared} pairs compared, {report.skipped} undecided")
    for first, second in report.violations[:20]:
        print(f"violation: record {first.name} ({SOURCE_NAMES[first.source]}) written before "
              f"record {second.name} ({SOURCE_NAMES[second.source]})")
    for source in (CORE, ENCODER, REJECT):
        own = [(report.waits[record.name], record.name) for record in records if record.source == source]
        if own:
            (sure, most), name = max(own)
            entry = max(report.entries[record.name] for record in records if record.source == source)
            print(f"{SOURCE_NAMES[source]}: longest wait {sure} (at most {most}) at record {name}, bound {bound}, "
                  f"entries {entry[0]} (at most {entry[1]}), bound {entry_bound(cores)}")
    rejects = [(record.room - record.fetched, record.name) for record in records if record.source == REJECT]
    if rejects:
        shift, name = max(rejects, key=lambda item: item[0])
        print(f"reject room cycle up to {shift} cycles after the last descriptor beat at record {name}")
    worst = max(sure for sure, _ in report.waits.values())
    worst_entries = max(sure for sure, _ in report.entries.values())
    failed = report.violations or unbounded or worst > bound or worst_entries > entry_bound(cores)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
