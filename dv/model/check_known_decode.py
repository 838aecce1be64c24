#!/usr/bin/env python3
# ============================================================================
# check_known_decode.py : decodes with known payload bits
# ============================================================================

import argparse
import sys

import numpy as np

from gwmodel import bler
from gwmodel import construct as con
from gwmodel import decoder
from gwmodel import encoder
from gwmodel import params as prm
from gwmodel import ratematch
from gwmodel import scl

WIDE = scl.Widths(32, 52, 60, absolute=62)
KEYS = ("status", "rnti_idx", "slot", "metric", "gap", "cycles", "saturations", "peak_metric", "mismatches")

parser = argparse.ArgumentParser()
parser.add_argument("--jobs", type=int, default=120)
parser.add_argument("--seed", type=int, default=31)
opts = parser.parse_args()

failures = []


def check(condition, text):
    if not condition:
        failures.append(text)


def value_of(payload):
    return sum(int(payload[i]) << i for i in range(min(len(payload), prm.KNOWN_W)))


# ----------------------------------------------------------------------------
# Directed known leaf, N = 4, leaves 0 and 1 frozen, leaf 2 known, leaf 3 information
# ----------------------------------------------------------------------------

# y = (3, -1, -5, 2) gives alpha = -1 at leaf 2 after charges of 0 and 4 at
# the frozen leaves. Leaf 3 then sees -1 for v = 0 and 3 for v = 1.
leaves = [con.LEAF_FROZEN, con.LEAF_FROZEN, con.LEAF_INFO, con.LEAF_INFO]
for name, widths in (("fixed", scl.FIXED), ("wide", WIDE), ("float", scl.FLOAT)):
    for value, metric, count, last in ((0, 5, 1, 1), (1, 4, 0, 0)):
        code = con.Code.custom(leaves, con.SHORTCUTS_ALL, known_mask=1, known_value=value)
        result, state = scl.decode_segment(code, np.array([3, -1, -5, 2]), 1, (), widths)
        text = "directed v={} {}".format(value, name)
        check(code.node[1] == con.NODE_ORD and code.node[3] == con.NODE_ORD, text + " nodes")
        check(result["metric"] == metric and result["mismatches"] == count, text + " metric {} mismatches {}"
              .format(result["metric"], result["mismatches"]))
        check(list(state.u[0]) == [0, 0, value, last] and state.forks == 1, text + " u {}".format(list(state.u[0])))
        check(list(result["payload"]) == [value, last], text + " payload")

# PM charge and count on every list slot: all slots take v, no fork
code = con.Code.custom([con.LEAF_INFO, con.LEAF_INFO], con.SHORTCUTS_NONE, known_mask=2, known_value=2)
result, state = scl.decode_segment(code, np.array([-4, 2]), 2, (), scl.FIXED)
check(state.forks == 1 and list(state.u[:, 1]) == [1, 1], "directed L=2 known bit on both slots")
check(list(state.mismatches) == [1, 0] and list(state.pm + state.offset) == [6, 2],
      "directed L=2 counts {}".format(list(state.mismatches)))
check(result["mismatches"] == state.mismatches[result["slot"]], "directed L=2 count of the chosen slot")

# ----------------------------------------------------------------------------
# Clean channel, every decode type, random masks
# ----------------------------------------------------------------------------

rng = np.random.default_rng(opts.seed)
jobs = [(prm.DEC_PBCH, 32, 864), (prm.DEC_UCI, 1013, 2100), (prm.DEC_UCI, 501, 1200), (prm.DEC_UCI, 12, 21),
        (prm.DEC_UCI, 19, 400), (prm.DEC_DCI, 140, 164), (prm.DEC_DCI, 12, 200)]
while len(jobs) < opts.jobs:
    kind = len(jobs) % 4
    if kind == 0:
        jobs.append((prm.DEC_PBCH, 32, 864))
    elif kind == 1:
        a = int(rng.integers(12, 141))
        jobs.append((prm.DEC_DCI, a, int(rng.integers(a + 24, 1200))))
    elif kind == 2:
        a = int(rng.integers(12, 20))
        jobs.append((prm.DEC_UCI, a, int(rng.integers(a + 9, 500))))
    else:
        a = int(np.exp(rng.uniform(np.log(20), np.log(1706))))
        jobs.append((prm.DEC_UCI, a, int(rng.integers(a + 14, min(8192, 4 * a + 200)))))

decodes = wrong_fail = wrong_counted = wrong_missed = 0
for index, (job_type, a, e) in enumerate(jobs):
    if not prm.fields_ok(job_type, a, e):
        continue
    params = prm.code_params(job_type, a, e)
    payload = rng.integers(0, 2, a)
    rnti = int(rng.integers(0, 1 << 16))
    coded = encoder.encode(job_type, payload, e, rnti)
    memory = np.where(coded == 1, -100, 100)
    width = min(a, prm.KNOWN_W)
    mask = (1 << width) - 1 if index % 5 == 0 else int(rng.integers(1, 1 << width))
    value = value_of(payload)
    flags = (con.SHORTCUTS_ALL, con.SHORTCUTS_SPC, con.SHORTCUTS_NONE)[index % 3]
    list_size = int(rng.choice([1, 2, 4, 8, 16]))
    first_list = 1 if index % 4 == 1 and list_size > 1 else 0
    label = "type {} A={} E={} L={} L1={} mask={:#x}".format(job_type, a, e, list_size, first_list, mask)

    widths_list = [scl.FIXED, WIDE]
    if index % 6 == 0:
        widths_list += [scl.FLOAT, scl.FLOAT_EXACT]
        if flags != con.SHORTCUTS_SPC:
            widths_list.append(scl.FLOAT_LLR)
    for widths in widths_list:
        shift = 2 if widths is scl.FIXED else 0
        result = decoder.decode(job_type, memory, a, e, list_size, (rnti ^ 1, rnti), shift, flags, widths,
                                first_list=first_list, known_mask=mask, known_value=value | ~mask & 0xFFFFFFFF)
        decodes += 1
        check(result["status"] == prm.ST_OK and np.array_equal(result["payload"], payload), label + " decode")
        check(result["mismatches"] == 0, label + " mismatches {}".format(result["mismatches"]))
        check(result["cycles"] == decoder.decode_cycles(job_type, a, e, flags, known_mask=mask, known_value=value),
              label + " cycles")
        if params["segmented"]:
            check(result["mismatches2"] == 0 and result["cycles2"] == decoder.decode_cycles(job_type, a, e, flags),
                  label + " segment 2")
        else:
            check("mismatches2" not in result, label + " mismatches2 on a single segment")
        for segment in result["segments"]:
            check(segment["mismatches"] == 0, label + " segment mismatches")

    # wrong values on every known bit
    wrong = decoder.decode(job_type, memory, a, e, list_size, (rnti ^ 1, rnti), 2, flags,
                           first_list=first_list, known_mask=mask, known_value=value ^ mask)
    if wrong["status"] != prm.ST_OK:
        wrong_fail += 1
    elif wrong["mismatches"] > 0:
        wrong_counted += 1
    else:
        wrong_missed += 1
        check(False, label + " wrong values passed without a mismatch")
    check(0 <= wrong["mismatches"] <= bin(mask).count("1"), label + " count beyond the known bits")
print("clean decodes: {}, wrong values: {} CRC_FAIL, {} OK with mismatches, {} unnoticed".format(
    decodes, wrong_fail, wrong_counted, wrong_missed))

# ----------------------------------------------------------------------------
# Noisy frames, every slot replayed along its own decisions
# ----------------------------------------------------------------------------

def leaf_alphas(alpha, u):
    """Min-sum alpha of every leaf with the earlier bits fixed to u, and the code bits."""
    if len(alpha) == 1:
        return [int(alpha[0])], np.array(u[:1])
    half = len(alpha) // 2
    a, b = alpha[:half], alpha[half:]
    left = np.where((a < 0) ^ (b < 0), -1, 1) * np.minimum(np.abs(a), np.abs(b))
    left_alphas, left_x = leaf_alphas(left, u[:half])
    right_alphas, right_x = leaf_alphas(b + (1 - 2 * left_x) * a, u[half:])
    return left_alphas + right_alphas, np.concatenate([left_x ^ right_x, right_x])


replayed = 0
for round_index in range(15):
    job_type, a, e = [(prm.DEC_PBCH, 32, 864), (prm.DEC_DCI, 40, 200), (prm.DEC_UCI, 17, 120),
                      (prm.DEC_UCI, 80, 200), (prm.DEC_UCI, 501, 1200)][round_index % 5]
    params = prm.code_params(job_type, a, e)
    payload = rng.integers(0, 2, a)
    mask = int(rng.integers(1, 1 << min(a, prm.KNOWN_W)))
    value = value_of(payload) ^ (int(rng.integers(0, 1 << prm.KNOWN_W)) & mask if round_index % 3 == 0 else 0)
    known = prm.known_of_segment(params, mask, value)
    code = con.build(job_type, a, e, con.SHORTCUTS_NONE, con.LANES, con.COST_FORK, *known)
    sigma = bler.noise_sigma(rng.uniform(-1.0, 2.0), a, e)
    coded = encoder.encode(job_type, payload, e, bler.RNTI)
    memory = bler.demodulate(1.0 - 2.0 * coded + sigma * rng.standard_normal(len(coded)), sigma, 4.0)
    y = ratematch.recover(memory[:params["e_seg"]], params["n_log2"], params["rm_mode"], params["uplink"])
    list_size = (1, 2, 4, 8, 16)[round_index % 5]
    result, state = scl.decode_segment(code, y, list_size, (bler.RNTI,), WIDE)
    for slot in np.flatnonzero(~state.inf):
        alphas, _ = leaf_alphas(np.asarray(y, dtype=np.int64), state.u[slot].astype(np.int64))
        alphas = np.array(alphas)
        hard = (alphas < 0).astype(np.int64)
        metric = int(np.where(state.u[slot] != hard, np.abs(alphas), 0).sum())
        counts = int((hard[code.known_positions] != code.leaf_value[code.known_positions]).sum())
        label = "replay round {} L={} slot {}".format(round_index, list_size, slot)
        check(state.pm[slot] + state.offset == metric, label + " metric {} replayed {}".format(
            state.pm[slot] + state.offset, metric))
        check(state.mismatches[slot] == counts, label + " count {} replayed {}".format(state.mismatches[slot], counts))
        check((state.u[slot][code.known_positions] == code.leaf_value[code.known_positions]).all(),
              label + " known bits not forced")
        replayed += 1
print("slots replayed: {}".format(replayed))

# ----------------------------------------------------------------------------
# Noisy frames, batch against frame by frame, counts of the chosen path
# ----------------------------------------------------------------------------

CODES = [(prm.DEC_PBCH, 32, 864), (prm.DEC_DCI, 60, 300), (prm.DEC_UCI, 14, 60), (prm.DEC_UCI, 200, 512)]
frames = counted = 0
for round_index in range(12):
    job_type, a, e = CODES[round_index % len(CODES)]
    params = prm.code_params(job_type, a, e)
    flags = (con.SHORTCUTS_ALL, con.SHORTCUTS_SPC, con.SHORTCUTS_NONE)[round_index % 3]
    payloads = rng.integers(0, 2, (6, a))
    mask = int(rng.integers(1, 1 << min(a, prm.KNOWN_W)))
    known = prm.known_of_segment(params, mask, value_of(payloads[0]))
    code = con.build(job_type, a, e, flags, con.LANES, con.COST_FORK, *known)
    list_size = int(rng.choice([1, 2, 4, 8, 16]))
    rntis = (bler.RNTI,) if job_type == prm.DEC_DCI else ()

    ys = []
    for payload in payloads:
        sigma = bler.noise_sigma(rng.uniform(-1.0, 3.0), a, e)
        coded = encoder.encode(job_type, payload, e, bler.RNTI)
        memory = bler.demodulate(1.0 - 2.0 * coded + sigma * rng.standard_normal(e), sigma, 4.0)
        ys.append(ratematch.recover(memory, params["n_log2"], params["rm_mode"], params["uplink"]))
    for widths in (scl.FIXED, scl.FLOAT):
        batch = scl.decode_batch(code, ys, list_size, rntis, widths)
        for frame, y in enumerate(ys):
            single, state = scl.decode_segment(code, y, list_size, rntis, widths)
            frames += 1
            counted += int(single["mismatches"] > 0)
            label = "batch round {} frame {} {}".format(round_index, frame, "float" if widths.floating else "fixed")
            check(all(np.array_equal(single[key], batch[frame][key]) for key in KEYS + ("payload",)), label)
            check(single["mismatches"] == state.mismatches[single["slot"]], label + " count of another slot")
print("noisy frames: {}, with mismatches on the chosen path: {}".format(frames, counted))
check(counted > 0, "no noisy frame with a mismatch")

for text in failures:
    print("failure:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
