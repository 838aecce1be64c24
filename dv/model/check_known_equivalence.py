#!/usr/bin/env python3
# ============================================================================
# check_known_equivalence.py : shortcuts against the full tree, known bits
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

KINDS = ("dci", "pbch", "uci", "uci_pc", "uci_segmented")
FLAG_SETS = (con.SHORTCUTS_ALL, con.SHORTCUTS_SPC)

parser = argparse.ArgumentParser()
parser.add_argument("--codes", type=int, default=160)
parser.add_argument("--seed", type=int, default=9)
opts = parser.parse_args()

failures = []


def check(condition, text):
    if not condition:
        failures.append(text)


def state(decoder):
    finite = ~decoder.inf
    return (decoder.inf.tolist(), decoder.pm[finite].tolist(), int(decoder.offset),
            decoder.u.tolist(), decoder.syndrome.tolist(), decoder.mismatches[finite].tolist())


# ----------------------------------------------------------------------------
# Code draw per decode type
# ----------------------------------------------------------------------------

rng = np.random.default_rng(opts.seed)


def draw(kind):
    for _ in range(2000):
        if kind == "pbch":
            job_type, a, e = prm.DEC_PBCH, 32, 864
        elif kind == "dci":
            job_type, a = prm.DEC_DCI, int(rng.integers(12, 141))
            e = int(rng.integers(a + 24, 1400))
        elif kind == "uci_pc":
            job_type, a = prm.DEC_UCI, int(rng.integers(12, 20))
            e = int(rng.integers(a + 9, 600))
        elif kind == "uci_segmented":
            job_type, a = prm.DEC_UCI, int(rng.integers(360, 1000))
            e = int(rng.integers(max(1088, 2 * a + 40), 2100))
        else:
            job_type = prm.DEC_UCI
            a = int(np.exp(rng.uniform(np.log(20), np.log(700))))
            e = int(rng.integers(a + 14, min(2048, 3 * a + 200)))
        if not prm.fields_ok(job_type, a, e):
            continue
        params = prm.code_params(job_type, a, e)
        if kind == "uci_segmented" and not params["segmented"]:
            continue
        if kind == "uci" and params["segmented"]:
            continue
        return job_type, a, e, params
    raise RuntimeError("no {} code drawn".format(kind))


def random_mask(a):
    """Mask over a_0 .. a_31, from a single bit to every bit."""
    width = min(a, prm.KNOWN_W)
    style = rng.integers(0, 4)
    if style == 0:
        return 1 << int(rng.integers(0, width))
    if style == 1:
        return (1 << width) - 1
    return int(rng.integers(1, 1 << width))


# ----------------------------------------------------------------------------
# Random codes, masks and list sizes
# ----------------------------------------------------------------------------

tie_free = 0
tie_affected = []
differing = 0
known_leaves = 0
forced_ord = 0
by_kind = {kind: 0 for kind in KINDS}
per_list = {size: 0 for size in range(1, prm.LIST_FIELD + 1)}

for index in range(opts.codes):
    kind = KINDS[index % len(KINDS)]
    list_size = 1 + (index // len(KINDS)) % prm.LIST_FIELD
    flags = FLAG_SETS[(index // (len(KINDS) * prm.LIST_FIELD)) % 2]
    if index % 3 == 2:
        flags = tuple(bool(flag) for flag in rng.integers(0, 2, 4))
    job_type, a, e, params = draw(kind)

    payload = rng.integers(0, 2, a)
    mask = random_mask(a)
    value = sum(int(payload[i]) << i for i in range(min(a, prm.KNOWN_W)))
    if index % 4 == 3:
        value ^= int(rng.integers(0, 1 << prm.KNOWN_W)) & mask
    known = prm.known_of_segment(params, mask, value)

    fast = con.build(job_type, a, e, flags, con.LANES, con.COST_FORK, *known)
    full = con.build(job_type, a, e, con.SHORTCUTS_NONE, con.LANES, con.COST_FORK, *known)
    known_leaves += len(fast.known_positions)
    forced_ord += int(np.count_nonzero((fast.node_class[1:fast.n_size] != con.NODE_ORD)
                                       != (con.build(job_type, a, e, flags).node_class[1:fast.n_size]
                                           != con.NODE_ORD)))
    check(len(fast.known_positions) == bin(mask).count("1"),
          "A={} mask {:#x} gave {} known leaves".format(a, mask, len(fast.known_positions)))

    # continuous LLRs of a noisy codeword of segment 1, rounded to wide integers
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
                        for key in ("status", "slot", "metric", "gap", "payload", "mismatches"))

    label = "{} A={} E={} N={} L={} mask={:#x} shortcuts={}".format(
        kind, a, e, fast.n_size, list_size, mask, "".join(str(int(flag)) for flag in flags))
    if fast_decoder.ties or full_decoder.ties or fast_decoder.min_ties:
        tie_affected.append((label, fast_decoder.ties, full_decoder.ties, same))
        continue
    tie_free += 1
    by_kind[kind] += 1
    per_list[list_size] += 1
    if not same:
        differing += 1
        check(False, "differs on tie-free decode " + label)

print("known leaves: {}, nodes that lost their class: {}".format(known_leaves, forced_ord))
print("tie-free decodes: {}, differing: {}".format(tie_free, differing))
print("tie-free decodes by type: {}".format(" ".join("{}:{}".format(k, n) for k, n in by_kind.items())))
print("tie-free decodes by L: {}".format(" ".join("{}:{}".format(k, n) for k, n in per_list.items())))
print("tie-affected decodes: {}, of which differing: {}".format(
    len(tie_affected), sum(1 for entry in tie_affected if not entry[3])))
for kind, count in by_kind.items():
    check(count >= opts.codes // (4 * len(KINDS)), "only {} tie-free {} decodes".format(count, kind))
for size, count in per_list.items():
    check(count > 0, "no tie-free decode at L = {}".format(size))
check(forced_ord > 0, "no node lost its class to a known leaf")

for text in failures:
    print("failure:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
