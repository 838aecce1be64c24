#!/usr/bin/env python3
# ============================================================================
# check_equivalence.py : node shortcuts against the full-tree walk
# ============================================================================

import argparse
import sys

import numpy as np

from gwmodel import construct as con
from gwmodel import encoder
from gwmodel import params as prm
from gwmodel import ratematch
from gwmodel import scl

# integer LLRs wide enough that nothing saturates
LLR_SCALE     = 1 << 12
SHORTENED_LLR = 1 << 24
WIDE          = scl.Widths(32, 52, 60, absolute=62)

parser = argparse.ArgumentParser()
parser.add_argument("--codes", type=int, default=160)
parser.add_argument("--per-list", type=int, default=6, help="tie-free decodes wanted per list size")
parser.add_argument("--seed", type=int, default=5)
opts = parser.parse_args()

failures = []


def check(condition, text):
    if not condition:
        failures.append(text)


def state(decoder):
    finite = ~decoder.inf
    return (decoder.inf.tolist(), decoder.pm[finite].tolist(), int(decoder.offset),
            decoder.u.tolist(), decoder.syndrome.tolist())


# ----------------------------------------------------------------------------
# Random codes of every build at wide widths, L from 1 to 16
# ----------------------------------------------------------------------------

rng = np.random.default_rng(opts.seed)
builds = [("handset", prm.DEC_DCI, (6, 7, 8, 9)), ("handset", prm.DEC_PBCH, (9,)),
          ("smallcell", prm.DEC_UCI, (5, 6, 7, 8, 9, 10))]
L16_CODES = ("l16", prm.DEC_UCI, (5, 6, 7, 8, 9, 10))
LISTS = tuple(range(1, prm.LIST_FIELD + 1))
tie_free = 0
tie_affected = []
mismatches = 0
sizes = {}
shortcut_nodes = 0
per_list = {size: 0 for size in LISTS}


def draw(index, list_size):
    """Code of a build that carries the list size, UCI of the L=16 build above 8."""
    build, job_type, n_choices = builds[index % len(builds)] if list_size <= 8 else L16_CODES
    n_log2 = int(rng.choice(n_choices))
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
            return build, job_type, a, e
    check(False, "no code drawn for {} N={}".format(build, 1 << n_log2))
    return None


def compare(index, build, job_type, a, e, list_size):
    global tie_free, mismatches, shortcut_nodes
    params = prm.code_params(job_type, a, e)
    fork = prm.BUILDS[build]["fork"]
    flags = con.SHORTCUTS_ALL if index % 2 == 0 else tuple(bool(flag) for flag in rng.integers(0, 2, 3))
    fast = con.build(job_type, a, e, flags, fork=fork)
    full = con.build(job_type, a, e, con.SHORTCUTS_NONE, fork=fork)
    shortcut_nodes += int(np.count_nonzero(fast.node[1:fast.n_size]))

    # continuous LLRs of a noisy codeword, rounded to wide integers
    payload = rng.integers(0, 2, a)
    coded = encoder.encode(job_type, payload, e)[:params["e_seg"]]
    snr = 10 ** ((10 * np.log10(params["k"] / params["e_seg"]) + rng.uniform(-1, 3)) / 10)
    sigma = np.sqrt(1 / (2 * snr))
    llr = 2 * (1 - 2 * coded + sigma * rng.standard_normal(len(coded))) / sigma ** 2
    y = ratematch.recover_float(llr, params["n_log2"], params["rm_mode"], params["uplink"])
    y = np.where(y >= ratematch.SHORTENED_FLOAT, SHORTENED_LLR, np.round(y * LLR_SCALE)).astype(np.int64)

    fast_result, fast_decoder = scl.decode_segment(fast, y, list_size, (), WIDE)
    full_result, full_decoder = scl.decode_segment(full, y, list_size, (), WIDE)
    same = state(fast_decoder) == state(full_decoder)
    same = same and all(np.array_equal(fast_result[key], full_result[key])
                        for key in ("status", "slot", "metric", "gap", "payload"))
    sizes[fast.n_size] = sizes.get(fast.n_size, 0) + 1

    label = "{} type {} A={} E={} N={} L={} shortcuts={}".format(
        build, job_type, a, e, fast.n_size, list_size, "".join(str(int(f)) for f in flags))
    if fast_decoder.ties or full_decoder.ties:
        tie_affected.append((label, fast_decoder.ties, full_decoder.ties, same))
    else:
        tie_free += 1
        per_list[list_size] += 1
        if not same:
            mismatches += 1
            check(False, "mismatch on tie-free decode " + label)


# L in turn, then more codes for list sizes short of tie-free decodes
for index in range(opts.codes):
    list_size = LISTS[index % len(LISTS)]
    drawn = draw(index, list_size)
    if drawn is not None:
        compare(index, *drawn, list_size)
index = opts.codes
for list_size in LISTS:
    while per_list[list_size] < opts.per_list and index < 4 * opts.codes:
        drawn = draw(index, list_size)
        if drawn is not None:
            compare(index, *drawn, list_size)
        index += 1

print("codes by N: {}".format(dict(sorted(sizes.items()))))
print("nodes marked as shortcuts: {}".format(shortcut_nodes))
print("tie-free decodes: {}, mismatches: {}".format(tie_free, mismatches))
print("tie-free decodes by L: {}".format(" ".join("{}:{}".format(size, count) for size, count in per_list.items())))
for list_size, count in per_list.items():
    check(count >= opts.per_list, "only {} tie-free decodes at L = {}".format(count, list_size))
print("tie-affected decodes: {}, of which differing: {}".format(
    len(tie_affected), sum(1 for entry in tie_affected if not entry[3])))
for label, ties_fast, ties_full, same in tie_affected:
    print("  tie: {} forks with ties {} / {}, {}".format(label, ties_fast, ties_full, "same" if same else "differ"))
check(tie_free >= opts.codes // 2, "too few tie-free decodes ({})".format(tie_free))

# ----------------------------------------------------------------------------
# Directed ties at production widths
# ----------------------------------------------------------------------------

# Rate-0 node 2 and Rate-1 node 3 over four leaves, node 3 gets alpha = (b + a)
leaves = [con.LEAF_FROZEN, con.LEAF_FROZEN, con.LEAF_INFO, con.LEAF_INFO]
directed = [
    # L, y, shortcut list (x, PM), full-tree list (x, PM)
    (1, [0, 0, 0, -3], [((0, 1), 0)], [((1, 1), 0)]),
    (2, [0, 0, 3, 3], [((0, 0), 0), ((0, 1), 3)], [((0, 0), 0), ((1, 0), 3)]),
]
for list_size, y, expect_fast, expect_full in directed:
    walks = []
    for flags, expected in ((con.SHORTCUTS_ALL, expect_fast), (con.SHORTCUTS_NONE, expect_full)):
        code = con.Code.custom(leaves, flags)
        decoder = scl.ListDecoder(code, list_size, scl.FIXED).run(np.array(y))
        listed = []
        for slot in range(list_size):
            u = decoder.u[slot, 2:4]
            x = encoder.polar_transform(u)
            listed.append(((int(x[0]), int(x[1])), int(decoder.pm[slot] + decoder.offset)))
        walks.append(listed)
        check(listed == expected, "DR-1 L={} shortcuts={} gave {}".format(list_size, flags[1], listed))
        check(decoder.ties > 0, "DR-1 L={} tie not flagged".format(list_size))
    print("DR-1 L={} alpha=({}, {}): shortcut {} full tree {}".format(
        list_size, y[2] + y[0], y[3] + y[1], walks[0], walks[1]))

for text in failures:
    print("failure:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
