#!/usr/bin/env python3
# ============================================================================
# check_spc.py : SPC shortcut against the full-tree walk
# ============================================================================

import argparse
import sys
import time
import types

import numpy as np

from gwmodel import construct as con
from gwmodel import encoder
from gwmodel import params as prm
from gwmodel import ratematch
from gwmodel import scl

# integer LLRs wide enough that nothing saturates, as in check_equivalence.py
LLR_SCALE     = 1 << 12
SHORTENED_LLR = 1 << 24
WIDE          = scl.Widths(32, 52, 60, absolute=62)

SIZES = (4, 8, 16, 32, 64)
LISTS = tuple(range(1, prm.LIST_FIELD + 1))
HANDSET_LISTS = tuple(size for size in LISTS if size <= prm.BUILDS["handset"]["list_max"])

parser = argparse.ArgumentParser()
parser.add_argument("--codes", type=int, default=240, help="random codes decoded in both walks")
parser.add_argument("--per-pair", type=int, default=3, help="tie-free decodes wanted per node size and L")
parser.add_argument("--node-cases", type=int, default=40, help="single-node cases per node size and L")
parser.add_argument("--seed", type=int, default=7)
opts = parser.parse_args()

failures = []
started = time.monotonic()


def check(condition, text):
    if not condition:
        failures.append(text)


def word(bits):
    return "".join(str(int(bit)) for bit in bits)


# ----------------------------------------------------------------------------
# Random codes of both builds, SPC walk against the full tree
# ----------------------------------------------------------------------------

BUILDS = [("handset", prm.DEC_DCI, (6, 7, 8, 9)), ("handset", prm.DEC_PBCH, (9,)),
          ("smallcell", prm.DEC_UCI, (5, 6, 7, 8, 9, 10))]
L16_CODES = ("l16", prm.DEC_UCI, (5, 6, 7, 8, 9, 10))


def code_source(index, list_size):
    """Build and code kind for a list size, UCI of the L=16 build above 8."""
    return BUILDS[index % len(BUILDS)] if list_size <= 8 else L16_CODES


def draw_code(rng, job_type, n_log2):
    for _ in range(2000):
        if job_type == prm.DEC_PBCH:
            a, e = 32, 864
        elif job_type == prm.DEC_DCI:
            a = int(rng.integers(12, 141))
            e = int(rng.integers(a + 24, max(a + 25, 3 << n_log2)))
        else:
            a = int(np.exp(rng.uniform(np.log(12), np.log(min(1706, (1 << n_log2) - 3)))))
            e = int(rng.integers(a + 14, (3 << n_log2) + 1))
        if prm.fields_ok(job_type, a, e) and prm.code_params(job_type, a, e)["n_log2"] == n_log2:
            return a, e
    return None


def noisy_llrs(rng, job_type, a, e):
    """Continuous LLRs of a noisy codeword, rounded to wide integers."""
    params = prm.code_params(job_type, a, e)
    payload = rng.integers(0, 2, a)
    coded = encoder.encode(job_type, payload, e)[:params["e_seg"]]
    snr = 10 ** ((10 * np.log10(params["k"] / params["e_seg"]) + rng.uniform(-1, 3)) / 10)
    sigma = np.sqrt(1 / (2 * snr))
    llr = 2 * (1 - 2 * coded + sigma * rng.standard_normal(len(coded))) / sigma ** 2
    y = ratematch.recover_float(llr, params["n_log2"], params["rm_mode"], params["uplink"])
    return np.where(y >= ratematch.SHORTENED_FLOAT, SHORTENED_LLR, np.round(y * LLR_SCALE)).astype(np.int64)


def spc_nodes(code, marked=False):
    """Sizes of the SPC shortcut nodes that the walk visits, or of every node marked SPC."""
    if marked:
        return [code.n_size >> (int(v).bit_length() - 1)
                for v in np.flatnonzero(code.node[:code.n_size] == con.NODE_SPC)]
    sizes = []
    pending = [(1, code.n_size)]
    while pending:
        v, size = pending.pop()
        if code.node[v] == con.NODE_SPC:
            sizes.append(size)
        elif code.node[v] == con.NODE_ORD and size > 2:
            pending += [(2 * v, size // 2), (2 * v + 1, size // 2)]
    return sizes


def state(decoder):
    finite = ~decoder.inf
    return (decoder.inf.tolist(), decoder.pm[finite].tolist(), int(decoder.offset),
            decoder.u.tolist(), decoder.syndrome.tolist())


coverage = {(m, size): 0 for m in SIZES for size in LISTS}
node_counts = {build: {m: 0 for m in SIZES} for build in ("handset", "smallcell", "l16")}
tie_free = 0
tie_affected = []
mismatches = 0
decodes = 0


def compare(job_type, a, e, flags, list_size, rng, build):
    """Decodes one code in both walks, returns True when it was tie-free."""
    global tie_free, mismatches, decodes
    fork = prm.BUILDS[build]["fork"]
    fast = con.build(job_type, a, e, flags, fork=fork)
    full = con.build(job_type, a, e, con.SHORTCUTS_NONE, fork=fork)
    check(len(fast.info_table) == fast.k == len(full.info_table),
          "A={} E={} info entries {} for K = {}".format(a, e, len(fast.info_table), fast.k))
    y = noisy_llrs(rng, job_type, a, e)
    fast_result, fast_decoder = scl.decode_segment(fast, y, list_size, (), WIDE)
    full_result, full_decoder = scl.decode_segment(full, y, list_size, (), WIDE)
    same = state(fast_decoder) == state(full_decoder)
    same = same and all(np.array_equal(fast_result[key], full_result[key])
                        for key in ("status", "slot", "metric", "gap", "payload"))
    decodes += 1
    sizes = spc_nodes(fast)
    label = "{} type {} A={} E={} N={} L={} enables={} SPC nodes {}".format(
        build, job_type, a, e, fast.n_size, list_size, word(fast.shortcuts), sizes)
    tied = fast_decoder.ties or full_decoder.ties or fast_decoder.min_ties
    if tied:
        tie_affected.append((label, fast_decoder.ties, fast_decoder.min_ties, full_decoder.ties, same))
        return False
    tie_free += 1
    if not same:
        mismatches += 1
        check(False, "mismatch on tie-free decode " + label)
    for m in set(sizes):
        coverage[(m, list_size)] += 1
    for m in sizes:
        node_counts[build][m] += 1
    return True


rng = np.random.default_rng(opts.seed)
for index in range(opts.codes):
    list_size = int(rng.choice(LISTS))
    build, job_type, n_choices = code_source(index, list_size)
    n_log2 = int(rng.choice(n_choices))
    drawn = draw_code(rng, job_type, n_log2)
    if drawn is None:
        check(False, "no code drawn for {} N={}".format(build, 1 << n_log2))
        continue
    others = tuple(bool(flag) for flag in rng.integers(0, 2, 3))
    compare(job_type, *drawn, others + (True,), list_size, rng, build)
random_decodes = decodes

# node sizes and list sizes that the random draw left short
for (m, list_size), seen in sorted(coverage.items()):
    attempts = 0
    while coverage[(m, list_size)] < opts.per_pair and attempts < 600:
        attempts += 1
        build, job_type, n_choices = code_source(2 if m == 64 else attempts, list_size)
        n_log2 = int(rng.choice([n for n in n_choices if 1 << n > m]))
        drawn = draw_code(rng, job_type, n_log2)
        if drawn is None:
            continue
        others = tuple(bool(flag) for flag in rng.integers(0, 2, 3))
        if m not in spc_nodes(con.build(job_type, *drawn, others + (True,))):
            continue
        compare(job_type, *drawn, others + (True,), list_size, rng, build)

# handset codes reach 64-leaf SPC nodes only near the highest rates, so
# one such DCI code per L is drawn on purpose
for list_size in HANDSET_LISTS:
    for _ in range(400):
        a = int(rng.integers(67, 141))
        e = a + 24 + int(rng.integers(1, 4))
        if not prm.fields_ok(prm.DEC_DCI, a, e, build="handset"):
            continue
        if 64 not in spc_nodes(con.build(prm.DEC_DCI, a, e, con.SHORTCUTS_SPC)):
            continue
        if compare(prm.DEC_DCI, a, e, con.SHORTCUTS_SPC, list_size, rng, "handset"):
            break
    else:
        check(False, "no tie-free handset decode with a 64-leaf SPC node at L = {}".format(list_size))

print("random codes: {} decodes in both walks ({} drawn at random, {} drawn for node sizes)".format(
    decodes, random_decodes, decodes - random_decodes))
check(node_counts["handset"][64] >= len(HANDSET_LISTS), "handset decodes with a 64-leaf SPC node")
print("tie-free decodes: {}, mismatches: {}".format(tie_free, mismatches))
print("tie-affected decodes: {}, of which differing: {}".format(
    len(tie_affected), sum(1 for entry in tie_affected if not entry[4])))
for label, ties_fast, min_ties, ties_full, same in tie_affected:
    print("  tie: {} fork ties {} / {}, minimum ties {}, {}".format(
        label, ties_fast, ties_full, min_ties, "same" if same else "differ"))
for build, counts in node_counts.items():
    print("SPC shortcut nodes in tie-free {} decodes by size: {}".format(build, counts))
print("tie-free decodes holding an SPC node of m leaves, by L:")
print("  {:>4} ".format("m") + " ".join("{:>4}".format("L" + str(size)) for size in LISTS))
for m in SIZES:
    print("  {:>4} ".format(m) + " ".join("{:>4}".format(coverage[(m, size)]) for size in LISTS))
    for size in LISTS:
        check(coverage[(m, size)] >= opts.per_pair,
              "only {} tie-free decodes with an SPC node of {} leaves at L = {}".format(coverage[(m, size)], m, size))
check(tie_free >= decodes // 2, "too few tie-free decodes ({})".format(tie_free))
print("random codes done after {:.1f} s".format(time.monotonic() - started))

# ----------------------------------------------------------------------------
# Single SPC node against a full-tree walk of its leaves
# ----------------------------------------------------------------------------


def f_minsum(a, b):
    magnitude = np.minimum(np.abs(a), np.abs(b))
    return np.where((a < 0) ^ (b < 0), -magnitude, magnitude)


def leaf_llr(alpha, u, leaf):
    """LLR of one leaf from the node LLRs and the decided u bits, by the SC recursion."""
    a = alpha
    start = 0
    while a.shape[1] > 1:
        half = a.shape[1] // 2
        left, right = a[:, :half], a[:, half:]
        if leaf < start + half:
            a = f_minsum(left, right)
        else:
            beta = encoder.polar_transform(u[:, start:start + half]).astype(bool)
            a = np.where(beta, right - left, right + left)
            start += half
    return a[:, 0]


def tree_walk(alpha, pm, inf):
    """Full tree of an SPC node, leaf 0 frozen and leaves 1 to m - 1 forked."""
    slots, m = alpha.shape
    u = np.zeros((slots, m), dtype=np.int8)
    origin = np.arange(slots)
    tied = False
    for leaf in range(m):
        llr = leaf_llr(alpha, u, leaf)
        cost = np.abs(llr)
        if leaf == 0:
            pm = np.where(inf, pm, pm + np.where(llr < 0, cost, 0))
            continue
        metric = np.empty(2 * slots, dtype=np.int64)
        metric[0::2] = pm + np.where(llr < 0, cost, 0)
        metric[1::2] = pm + np.where(llr < 0, 0, cost)
        infinite = np.repeat(inf, 2)
        ranked = sorted(range(2 * slots), key=lambda c: (bool(infinite[c]), int(metric[c]), c))
        finite = sorted(int(metric[c]) for c in range(2 * slots) if not infinite[c])
        tied = tied or any(x == y for x, y in zip(finite, finite[1:]))
        order = np.array(ranked[:slots])
        parent = order >> 1
        pm, inf = metric[order], infinite[order]
        u, alpha, origin = u[parent], alpha[parent], origin[parent]
        u[:, leaf] = order & 1
    return pm, inf, encoder.polar_transform(u), origin, tied


def model_node(alpha, pm, inf):
    """The model's SPC shortcut on one node, entered with the given list."""
    slots, m = alpha.shape
    code = types.SimpleNamespace(n_size=m, entry_column=np.zeros(m - 1, dtype=np.int64))
    decoder = scl.ListDecoder(code, slots, WIDE)
    decoder.pm = pm.copy()
    decoder.inf = inf.copy()
    x, ancestor = decoder.spc(0, m, alpha.copy())
    check(np.array_equal(encoder.polar_transform(x), decoder.u), "u = x G_m")
    return decoder.pm + decoder.offset, decoder.inf, x, ancestor, bool(decoder.ties or decoder.min_ties)


def entering_list(rng, m, list_size):
    """Live paths with ascending metrics and node LLRs near a codeword."""
    live = int(rng.integers(1, list_size + 1))
    inf = np.arange(list_size) >= live
    pm = np.sort(np.round(rng.exponential(2.0, list_size) * LLR_SCALE).astype(np.int64))
    pm[0] = 0
    mean = rng.uniform(0.5, 3.0)
    base = mean * (1 - 2 * rng.integers(0, 2, m)) + rng.standard_normal(m)
    if rng.random() < 0.5:
        rows = np.repeat(base[None, :], list_size, axis=0)
    else:
        rows = base[None, :] + 0.7 * rng.standard_normal((list_size, m))
    return np.round(rows * LLR_SCALE).astype(np.int64), pm, inf


node_tie_free = 0
node_ties = 0
node_ties_differing = 0
node_mismatches = 0
node_seen = {(m, size): 0 for m in SIZES for size in LISTS}
for m in SIZES:
    for list_size in LISTS:
        # ties grow with L, so a short pair draws up to twice the cases
        drawn = 0
        while drawn < opts.node_cases or (node_seen[(m, list_size)] < opts.node_cases // 2
                                          and drawn < 2 * opts.node_cases):
            drawn += 1
            alpha, pm, inf = entering_list(rng, m, list_size)
            want = tree_walk(alpha, pm, inf)
            got = model_node(alpha, pm, inf)
            live = ~want[1]
            same = (np.array_equal(want[1], got[1]) and np.array_equal(want[0][live], got[0][live])
                    and np.array_equal(want[2][live], got[2][live]) and np.array_equal(want[3][live], got[3][live]))
            if want[4] or got[4]:
                node_ties += 1
                node_ties_differing += not same
                continue
            node_tie_free += 1
            node_seen[(m, list_size)] += 1
            if not same:
                node_mismatches += 1
                check(False, "single node m={} L={} alpha={} pm={} live={}".format(
                    m, list_size, alpha[0].tolist(), pm.tolist(), int(live.sum())))

print("single nodes: {} tie-free cases, {} mismatches, {} with ties ({} differing)".format(
    node_tie_free, node_mismatches, node_ties, node_ties_differing))
print("  fewest tie-free cases for one node size and L: {}".format(min(node_seen.values())))
check(min(node_seen.values()) >= opts.node_cases // 2, "single-node cases short of tie-free draws")
print("single nodes done after {:.1f} s".format(time.monotonic() - started))

# ----------------------------------------------------------------------------
# SR-SPC-2: the fixed rule and the two rejected rules on the review's vectors
# ----------------------------------------------------------------------------


def rule_list(alpha, list_size, rule):
    """(word, metric) list of one path entering a node, under a node rule.

    fixed:    parity flip at entry on p, forks on every position but p
    natural:  forks on x_0 to x_(m-2) in code-bit order, x_(m-1) set by parity
    no_skip:  parity flip at entry, forks on positions 0 to m - 2, none on
              m - 1, and the fork on p keeps its path only
    plain:    the fixed rule charging only abs(alpha_j) for a flip
    """
    m = len(alpha)
    hard = [int(value < 0) for value in alpha]
    cost = [abs(int(value)) for value in alpha]

    def prune(candidates):
        candidates.sort(key=lambda item: (item[0], item[1]))
        return [(metric, bits) for metric, _, bits in candidates[:list_size]]

    if rule == "natural":
        paths = [(0, [])]
        for j in range(m - 1):
            candidates = []
            for index, (metric, bits) in enumerate(paths):
                for bit in (0, 1):
                    candidates.append((metric + (cost[j] if bit != hard[j] else 0), 2 * index + bit, bits + [bit]))
            paths = prune(candidates)
        out = []
        for metric, bits in paths:
            last = sum(bits) & 1
            out.append((word(bits + [last]), metric + (cost[m - 1] if last != hard[m - 1] else 0)))
        return sorted(out, key=lambda item: (item[1], item[0]))

    p = min(range(m), key=lambda i: (cost[i], i))
    x = list(hard)
    metric = 0
    if sum(hard) & 1:
        x[p] ^= 1
        metric = cost[p]
    positions = list(range(m - 1)) if rule == "no_skip" else [j for j in range(m) if j != p]
    paths = [(metric, x)]
    for j in positions:
        candidates = []
        for index, (metric, bits) in enumerate(paths):
            candidates.append((metric, 2 * index, bits))
            if j == p:
                continue
            if rule == "plain":
                penalty = cost[j]
            elif bits[p] == hard[p]:
                penalty = cost[j] + cost[p]
            else:
                penalty = cost[j] - cost[p]
            flipped = list(bits)
            flipped[j] ^= 1
            flipped[p] ^= 1
            candidates.append((metric + penalty, 2 * index + 1, flipped))
        paths = prune(candidates)
    return sorted(((word(bits), metric) for metric, bits in paths), key=lambda item: (item[1], item[0]))


def tree_list(alpha, list_size):
    alpha = np.array([alpha] * list_size, dtype=np.int64)
    inf = np.arange(list_size) > 0
    pm, inf, x, _, _ = tree_walk(alpha, np.zeros(list_size, dtype=np.int64), inf)
    return sorted(((word(x[slot]), int(pm[slot])) for slot in range(list_size) if not inf[slot]),
                  key=lambda item: (item[1], item[0]))


def decoder_list(alpha, list_size, flags):
    """Whole-decoder run, Rate-0 node 2 and SPC node 3 of N = 8, node 3 entered with alpha."""
    leaf = [con.LEAF_FROZEN] * 4 + [con.LEAF_FROZEN] + [con.LEAF_INFO] * 3
    code = con.Code.custom(leaf, flags)
    decoder = scl.ListDecoder(code, list_size, scl.FIXED).run(np.array([0, 0, 0, 0] + list(alpha)))
    listed = []
    for slot in range(list_size):
        if not decoder.inf[slot]:
            listed.append((word(encoder.polar_transform(decoder.u[slot, 4:8])), int(decoder.absolute(slot))))
    return code, sorted(listed, key=lambda item: (item[1], item[0]))


DIRECTED = [
    # L, alpha, rejected rule that fails here
    (1, (1, 3, 4, -2), "natural"),
    (2, (1, 5, 6, 2), "no_skip"),
    (4, (1, 2, 3, 5), "plain"),
]
for list_size, alpha, rejected in DIRECTED:
    tree = tree_list(alpha, list_size)
    fixed = rule_list(alpha, list_size, "fixed")
    other = rule_list(alpha, list_size, rejected)
    spc_code, spc_walk = decoder_list(alpha, list_size, con.SHORTCUTS_SPC)
    full_code, full_walk = decoder_list(alpha, list_size, con.SHORTCUTS_NONE)
    check(spc_code.node[3] == con.NODE_SPC and full_code.node[3] == con.NODE_ORD, "SR-SPC-2 node marks")
    check(fixed == tree == spc_walk == full_walk,
          "SR-SPC-2 L={} alpha={}: tree {} fixed rule {} model {} / {}".format(
              list_size, alpha, tree, fixed, spc_walk, full_walk))
    check(other != tree, "SR-SPC-2 L={} alpha={}: rule {} matches the tree".format(list_size, alpha, rejected))
    print("SR-SPC-2 L={} alpha={}: full tree {}, fixed rule {}, rule '{}' {}".format(
        list_size, alpha, tree, fixed, rejected, other))

# the review's tie: equal magnitudes at positions 1 and 2, flagged in the SPC walk
for list_size, want_spc, want_full in ((1, [("1100", 4)], [("1010", 4)]),
                                       (2, [("1010", 4), ("1100", 4)], [("1010", 4), ("1100", 4)])):
    _, spc_walk = decoder_list((-6, 4, 4, 8), list_size, con.SHORTCUTS_SPC)
    _, full_walk = decoder_list((-6, 4, 4, 8), list_size, con.SHORTCUTS_NONE)
    check(spc_walk == want_spc and full_walk == want_full,
          "tie L={} gave {} and {}".format(list_size, spc_walk, full_walk))
    alpha = np.array([[-6, 4, 4, 8]] * list_size)
    check(model_node(alpha, np.zeros(list_size, dtype=np.int64), np.arange(list_size) > 0)[4], "tie not flagged")
    print("tie L={} alpha=(-6, 4, 4, 8): SPC walk {}, full tree {}".format(list_size, spc_walk, full_walk))

# how often each rule leaves the tree on random tie-free single-path nodes
RULE_CASES = 2000
rule_miss = {"fixed": 0, "natural": 0, "no_skip": 0, "plain": 0}
rule_tie_free = 0
while rule_tie_free < RULE_CASES:
    m = int(rng.choice((4, 8, 16)))
    list_size = int(rng.choice(LISTS))
    alpha = np.round((rng.uniform(0.5, 3.0) * (1 - 2 * rng.integers(0, 2, m)) + rng.standard_normal(m))
                     * LLR_SCALE).astype(np.int64)
    inf = np.arange(list_size) > 0
    *_, tied = tree_walk(np.repeat(alpha[None, :], list_size, axis=0), np.zeros(list_size, dtype=np.int64), inf)
    magnitudes = np.sort(np.abs(alpha))
    if tied or magnitudes[0] == magnitudes[1]:
        continue
    rule_tie_free += 1
    tree = tree_list(alpha, list_size)
    for rule in rule_miss:
        rule_miss[rule] += rule_list(alpha, list_size, rule) != tree
print("rules against the tree on {} random tie-free single-path nodes (m 4 to 16, L 1 to {}): {}".format(
    rule_tie_free, max(LISTS), ", ".join("{} {} differ".format(rule, count) for rule, count in rule_miss.items())))
check(rule_miss["fixed"] == 0, "fixed rule differs from the tree")
check(all(rule_miss[rule] > 0 for rule in ("natural", "no_skip", "plain")), "a rejected rule never differs")

# ----------------------------------------------------------------------------
# SR-SPC-1: information entries of the DCI code A = 140, E = 864
# ----------------------------------------------------------------------------

dci = con.build(prm.DEC_DCI, 140, 864, con.SHORTCUTS_SPC)
params = dci.params
sizes = spc_nodes(dci)
by_size = {m: sizes.count(m) for m in sorted(set(sizes))}
print("SR-SPC-1 DCI A=140 E=864: K={} N={} rate matching {} PC {}, {} information entries with SPC on, "
      "{} with SPC off, SPC shortcut nodes by size {} ({} in all, {} nodes marked in the map)".format(
          params["k"], dci.n_size, params["rm_mode"], params["n_pc"], len(dci.info_table),
          len(con.build(prm.DEC_DCI, 140, 864, con.SHORTCUTS_ALL).info_table), by_size, len(sizes),
          len(spc_nodes(dci, marked=True))))
check(params["k"] == 164 and dci.n_size == 512 and params["rm_mode"] == prm.RM_REPEAT and params["n_pc"] == 0,
      "SR-SPC-1 code parameters")
check(len(dci.info_table) == 164, "SR-SPC-1 information entries {}".format(len(dci.info_table)))
check(sorted(dci.entry_leaf.tolist()) == dci.info_positions.tolist(), "SR-SPC-1 one entry per information leaf")

# clean codeword through the fixed-point decoder with SPC on
dci_rng = np.random.default_rng(17)
for list_size in (1, 8):
    payload = dci_rng.integers(0, 2, 140)
    coded = encoder.encode(prm.DEC_DCI, payload, 864, 0x4A3B)
    y = ratematch.recover(np.where(coded == 1, -40, 40), 9, prm.RM_REPEAT, False, 0)
    result, _ = scl.decode_segment(dci, y, list_size, (0x4A3B,), scl.FIXED)
    check(result["status"] == prm.ST_OK and np.array_equal(result["payload"], payload),
          "SR-SPC-1 clean DCI codeword at L = {} with SPC on".format(list_size))

# ----------------------------------------------------------------------------
# Node rules and the cost of the shortcut against the walk
# ----------------------------------------------------------------------------

F, I, PC = con.LEAF_FROZEN, con.LEAF_INFO, con.LEAF_PC
check(con.Code.custom([F] * 6 + [F, I], con.SHORTCUTS_SPC).node[7] == con.NODE_REP, "two-leaf node F I is repetition")
check(con.Code.custom([F] * 4 + [F, I, I, I], con.SHORTCUTS_ALL).node[3] == con.NODE_ORD, "SPC enable off")
check(con.Code.custom([F] * 4 + [F, I, I, I], con.SHORTCUTS_SPC).node[3] == con.NODE_SPC, "SPC node of 4 leaves")
check(con.Code.custom([F, I, I, I], con.SHORTCUTS_SPC).node[1] == con.NODE_ORD, "the root is never a shortcut")
check(con.Code.custom([F, F, PC, F] + [F, I, I, I], con.SHORTCUTS_SPC).node[3] == con.NODE_SPC, "after the last PC")
check(con.Code.custom([F, F, F, F] + [F, PC, I, I], con.SHORTCUTS_SPC).node[3] == con.NODE_ORD, "PC leaf inside")
check(con.Code.custom([F, F, F, F, F, F, PC, F] + [F] + [I] * 7, con.SHORTCUTS_SPC).node[3] == con.NODE_SPC,
      "SPC node after a PC leaf")
check(con.Code.custom([F, F, F, PC, F, F, F, F] + [F, I, I, I] * 2, con.SHORTCUTS_SPC).node[6] == con.NODE_SPC,
      "SPC node first leaf after the last PC")
check(con.Code.custom([F] * 4 + [F, I, I, I] + [F, F, F, PC] + [F] * 4, con.SHORTCUTS_SPC).node[5] == con.NODE_ORD,
      "SPC node before the last PC position")
check(con.Code.custom([F] * 32 + [F] + [I] * 31, con.SHORTCUTS_SPC, lanes=16).node[3] == con.NODE_ORD,
      "SPC node above P = 16 leaves")

print("cost of an SPC node of m leaves, shortcut against the walk over the eight Rate-0, Rate-1 and repetition "
      "enable settings:")
for lanes in (64, 16):
    for m in [size for size in SIZES if size <= lanes]:
        walks = []
        for bits in range(8):
            others = tuple(bool(bits >> index & 1) for index in range(3))
            leaf = [F] * m + [F] + [I] * (m - 1)
            on = con.Code.custom(leaf, others + (True,), lanes=lanes)
            off = con.Code.custom(leaf, others + (False,), lanes=lanes)
            check(on.node[3] == con.NODE_SPC, "node 3 of N = {} is an SPC shortcut".format(2 * m))
            walks.append(off.cycles - on.cycles + 3 * m + 1)
            check(len(on.info_table) == len(off.info_table) == m - 1, "m - 1 entries for m = {}".format(m))
        check(min(walks) > 3 * m + 1, "P={} m={} walk {} against shortcut {}".format(lanes, m, min(walks), 3 * m + 1))
        print("  P = {:2}, m = {:2}: shortcut {:3} cycles, walk {} to {} cycles".format(
            lanes, m, 3 * m + 1, min(walks), max(walks)))

print("run time {:.1f} s".format(time.monotonic() - started))
for text in failures[:40]:
    print("failure:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
