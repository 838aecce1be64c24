# ============================================================================
# known.py : decode times with known payload bits, worst mask
# ============================================================================

import argparse
import itertools
import sys

from . import construct as con
from . import params as prm

# ----------------------------------------------------------------------------
# Named codes and builds
# ----------------------------------------------------------------------------

CODES = (
    ("PBCH",            prm.DEC_PBCH, 32,  864,  ("handset",)),
    ("DCI",             prm.DEC_DCI,  140, 864,  ("handset",)),
    ("UCI rate 1/2",    prm.DEC_UCI,  501, 1024, ("smallcell", "l16")),
)

# DCI codes of the 48-candidate blind search, A by aggregation level 8 and 4
BLIND_CODES = tuple((prm.DEC_DCI, a, e) for e in (864, 432) for a in (40, 70))
BLIND_CANDIDATES = 48
BLIND_PBCH_JOBS  = 4
BLIND_BUDGET     = 48000

LATENCY_BUDGET = 3500

SHORTCUT_SETS = (("SPC off", con.SHORTCUTS_ALL), ("SPC on", con.SHORTCUTS_SPC))

KNOWN_BITS = 32

# brute-force check: every mask inside the given bits
CHECK_CODES = (
    (prm.DEC_UCI,  12,  100,  ("smallcell", "l16", "layout"), 0xFFF),
    (prm.DEC_UCI,  24,  128,  ("smallcell", "l16", "layout"), 0xFFF000),
    (prm.DEC_DCI,  12,  54,   ("handset",),                   0xFFF),
    (prm.DEC_DCI,  13,  108,  ("handset",),                   0x1FFF),
    (prm.DEC_PBCH, 32,  864,  ("handset",),                   0x00000FFF),
    (prm.DEC_PBCH, 32,  864,  ("handset",),                   0x00FFF000),
    (prm.DEC_PBCH, 32,  864,  ("handset",),                   0xFFF00000),
    (prm.DEC_DCI,  140, 864,  ("handset",),                   0x0FF0000F),
    (prm.DEC_UCI,  501, 1024, ("smallcell", "l16"),           0xC0180223),
)


def build_of(name):
    build = prm.BUILDS[name]
    return build["lanes"], build["fork"]


def code_of(job_type, a, e, shortcuts, build, mask=0):
    """Code of segment 1 with payload bits a_i of the mask known, values 0."""
    lanes, fork = build_of(build)
    params = prm.code_params(job_type, a, e)
    mask33, value33 = prm.known_of_segment(params, mask, 0, False)
    return con.build(job_type, a, e, shortcuts, lanes, fork, known_mask=mask33, known_value=value33)


def full_mask(a):
    return (1 << min(a, KNOWN_BITS)) - 1


# ----------------------------------------------------------------------------
# Worst mask
# ----------------------------------------------------------------------------

def subtree_cost(code, v, stage):
    """Cost of node v as construction classified it."""
    if v >= code.n_size:
        return code.fork if code.leaf[v - code.n_size] == con.LEAF_INFO else con.COST_LEAF
    size = 1 << stage
    kind = code.node[v]
    if kind == con.NODE_RATE0:
        return con.COST_RATE0
    if kind == con.NODE_REP:
        return con.COST_REP_SUM + code.fork
    if kind == con.NODE_RATE1:
        return code.fork * size + con.COST_RATE1_TAIL
    if kind == con.NODE_SPC:
        return code.fork * (size - 1) + con.COST_SPC_ENTRY
    op = code.op_cost(stage)
    return 2 * op + subtree_cost(code, 2 * v, stage - 1) + subtree_cost(code, 2 * v + 1, stage - 1)


def worst_mask(job_type, a, e, shortcuts, build, bits=None):
    """Largest D over every mask inside bits (a_0 .. a_min(A,32)-1), and one mask that gives it.

    A node without a known leaf keeps the type and cost of the zero mask, and
    a node with one is ordinary, so the best extra cost of a subtree with k
    known leaves combines those of its two children as a knapsack.
    """
    code = code_of(job_type, a, e, shortcuts, build)
    params = prm.code_params(job_type, a, e)
    mask33, _ = prm.known_of_segment(params, full_mask(a) if bits is None else bits, 0, False)

    # payload bit of each leaf that can be known
    shift = params["filler"]
    bit_of_leaf = {}
    for leaf in code.info_positions:
        index = int(code.leaf_crc[leaf])
        if index <= KNOWN_BITS and (mask33 >> index) & 1:
            bit_of_leaf[int(leaf)] = index - shift

    def table(v, stage):
        """best[k] = largest cost of node v with k known leaves, and the leaves that give it."""
        if v >= code.n_size:
            leaf = v - code.n_size
            best = [(subtree_cost(code, v, 0), ())]
            if leaf in bit_of_leaf:
                best.append((con.COST_LEAF, (leaf,)))
            return best
        base = [(subtree_cost(code, v, stage), ())]
        left = table(2 * v, stage - 1)
        right = table(2 * v + 1, stage - 1)
        if len(left) == 1 and len(right) == 1:
            return base
        op = code.op_cost(stage)
        best = base + [None] * (len(left) + len(right) - 2)
        for kl, (cost_left, leaves_left) in enumerate(left):
            for kr, (cost_right, leaves_right) in enumerate(right):
                k = kl + kr
                if k == 0:
                    continue
                cost = 2 * op + cost_left + cost_right
                if best[k] is None or cost > best[k][0]:
                    best[k] = (cost, leaves_left + leaves_right)
        return best

    best = table(1, code.n_log2)
    cost, leaves = max(best, key=lambda item: item[0])
    mask = 0
    for leaf in leaves:
        mask |= 1 << bit_of_leaf[leaf]
    return cost + con.COST_SELECT, mask


def submasks(bits):
    mask = 0
    while True:
        yield mask
        mask = (mask - bits) & bits
        if mask == 0:
            return


def brute_force(job_type, a, e, shortcuts, build, bits):
    """Largest D over every mask inside bits by construction, and the first mask that gives it."""
    best = (-1, 0)
    for mask in submasks(bits):
        cycles = code_of(job_type, a, e, shortcuts, build, mask).cycles
        if cycles > best[0]:
            best = (cycles, mask)
    return best


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------

def decode_times():
    rows = []
    for name, job_type, a, e, builds in CODES:
        for build in builds:
            for shortcut_name, shortcuts in SHORTCUT_SETS:
                worst, mask = worst_mask(job_type, a, e, shortcuts, build)
                row = {
                    "code": name, "a": a, "e": e, "build": build, "shortcuts": shortcut_name,
                    "n": 1 << prm.code_params(job_type, a, e)["n_log2"],
                    "zero": code_of(job_type, a, e, shortcuts, build).cycles,
                    "eight": code_of(job_type, a, e, shortcuts, build, 0xFF).cycles,
                    "all": code_of(job_type, a, e, shortcuts, build, full_mask(a)).cycles,
                    "worst": worst, "worst_mask": mask,
                    "worst_built": code_of(job_type, a, e, shortcuts, build, mask).cycles,
                }
                rows.append(row)
    return rows


def blind_search():
    rows = []
    for shortcut_name, shortcuts in SHORTCUT_SETS:
        worst = {}
        for job_type, a, e in BLIND_CODES:
            worst[(a, e)] = worst_mask(job_type, a, e, shortcuts, "handset")[0]
        pbch = worst_mask(prm.DEC_PBCH, 32, 864, shortcuts, "handset")[0]
        largest = max(worst.values())

        # two cores, each with half the candidates and half the PBCH jobs back to back
        cores = prm.BUILDS["handset"]["cores"]
        per_core = (-(-BLIND_CANDIDATES // cores) * (largest + prm.COST_TURNAROUND)
                    + -(-BLIND_PBCH_JOBS // cores) * (pbch + prm.COST_TURNAROUND))
        rows.append({"shortcuts": shortcut_name, "worst": worst, "largest": largest, "pbch": pbch,
                     "per_core": per_core})
    return rows


def print_tables(times, blind):
    print("Decode time D in cycles with known payload bits a_0 and up")
    print("{:13} {:>5} {:>5} {:>5} {:10} {:8} {:>6} {:>6} {:>6} {:>6}  {}".format(
        "code", "A", "E", "N", "build", "", "0", "8", "32", "worst", "worst mask"))
    for row in times:
        print("{:13} {:5d} {:5d} {:5d} {:10} {:8} {:6d} {:6d} {:6d} {:6d}  0x{:08X}".format(
            row["code"], row["a"], row["e"], row["n"], row["build"], row["shortcuts"], row["zero"],
            row["eight"], row["all"], row["worst"], row["worst_mask"]))
    print()
    print("Blind search, handset build, worst mask on every job")
    for row in blind:
        codes = ", ".join("A={} E={}: {}".format(a, e, d) for (a, e), d in sorted(row["worst"].items()))
        print("  {:8} {}; PBCH {}; per core {} x (D + 4) + {} x (PBCH + 4) = {} of {} cycles".format(
            row["shortcuts"], codes, row["pbch"], -(-BLIND_CANDIDATES // 2), -(-BLIND_PBCH_JOBS // 2),
            row["per_core"], BLIND_BUDGET))


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

def check(times, blind, brute):
    failures = []
    for row in times:
        if row["worst_built"] != row["worst"]:
            failures.append("{} {} {}: worst mask 0x{:08X} builds to {}, search gave {}".format(
                row["code"], row["build"], row["shortcuts"], row["worst_mask"], row["worst_built"], row["worst"]))
        if row["worst"] < max(row["zero"], row["eight"], row["all"]):
            failures.append("{} {} {}: worst {} below a named mask".format(
                row["code"], row["build"], row["shortcuts"], row["worst"]))
        if row["n"] == 1024 and row["worst"] > LATENCY_BUDGET:
            failures.append("{} {} {}: worst D {} above {}".format(
                row["code"], row["build"], row["shortcuts"], row["worst"], LATENCY_BUDGET))
    for row in blind:
        if row["per_core"] > BLIND_BUDGET:
            failures.append("blind search {}: {} cycles per core above {}".format(
                row["shortcuts"], row["per_core"], BLIND_BUDGET))

    if brute:
        for (job_type, a, e, builds, bits), (shortcut_name, shortcuts) in itertools.product(CHECK_CODES,
                                                                                             SHORTCUT_SETS):
            for build in builds:
                search = worst_mask(job_type, a, e, shortcuts, build, bits)
                exhaustive = brute_force(job_type, a, e, shortcuts, build, bits)
                built = code_of(job_type, a, e, shortcuts, build, search[1]).cycles
                zero = code_of(job_type, a, e, shortcuts, build).cycles
                status = "ok" if search[0] == exhaustive[0] == built else "MISMATCH"
                print("every mask in 0x{:08X}, type {} A={} E={} {} {}: search {} (0x{:X}), "
                      "construction {} (0x{:X}), zero mask {} {}".format(
                          bits, job_type, a, e, build, shortcut_name, search[0], search[1], exhaustive[0],
                          exhaustive[1], zero, status))
                if status != "ok":
                    failures.append("type {} A={} E={} {} {}: search {} against {}".format(
                        job_type, a, e, build, shortcut_name, search[0], exhaustive[0]))
    return failures


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m gwmodel.known")
    parser.add_argument("--brute-force", action="store_true",
                        help="compare the worst-mask search with every mask of small codes")
    opts = parser.parse_args(argv)

    times = decode_times()
    blind = blind_search()
    print_tables(times, blind)
    failures = check(times, blind, opts.brute_force)
    for failure in failures:
        print("FAIL " + failure)
    print("known: {}".format("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
