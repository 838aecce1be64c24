#!/usr/bin/env python3
# ============================================================================
# check_l16.py : model paths at list sizes up to 16
# ============================================================================

import sys
import time

import numpy as np

from gwmodel import bler
from gwmodel import construct as con
from gwmodel import decoder
from gwmodel import encoder
from gwmodel import params as prm
from gwmodel import ratematch
from gwmodel import scl

DECODE_LIMIT = 3500
FORK_L16     = prm.BUILDS["l16"]["fork"]

failures = []
started = time.monotonic()


def check(condition, text):
    if not condition:
        failures.append(text)


# ----------------------------------------------------------------------------
# List field of the descriptor
# ----------------------------------------------------------------------------

UCI = (prm.DEC_UCI, 20, 100)

check(prm.list_field(16) == 0 and prm.list_field(8) == 8, "list field of 16 and 8")
check(prm.list_size_of(0, 16) == 16 and prm.list_size_of(0, 8) == 0, "field 0 is 16 only where LMAX is 16")
check(all(prm.list_size_of(field, list_max) == field for field in range(1, 16) for list_max in (2, 8, 16)),
      "fields 1 to 15 keep their value")

for build in sorted(prm.BUILDS):
    list_max = prm.BUILDS[build]["list_max"]
    job = (prm.BUILDS[build]["decode"][0], 32, 864) if build == "handset" else UCI
    accepted = [field for field in range(16) if prm.fields_ok(*job, field, build=build)]
    wanted = list(range(1, min(list_max, 15) + 1)) + ([0] if list_max >= 16 else [])
    check(sorted(accepted) == sorted(wanted), "{} accepts list fields {}".format(build, accepted))
    check(prm.fields_ok(*job, 16, build=build) == (list_max >= 16), "{} list size 16".format(build))
    check(not prm.fields_ok(*job, 17, build=build), "{} list size 17".format(build))
    print("{:9} LMAX {:2}: list fields accepted {}".format(build, list_max, sorted(accepted)))
check(not prm.fields_ok(*UCI, 0), "field 0 without a build")
check(not prm.fields_ok(*UCI, 9), "field 9 without a build")
check(prm.fields_ok(prm.ENC_DCI, 40, 200, 0, build="l16"), "encode jobs ignore the list field")

for list_size in (0, 17):
    try:
        scl.ListDecoder(con.build(*UCI), list_size)
        check(False, "list decoder accepts L = {}".format(list_size))
    except ValueError:
        pass

# ----------------------------------------------------------------------------
# Cost table at the build's fork cost
# ----------------------------------------------------------------------------

F, I = con.LEAF_FROZEN, con.LEAF_INFO
base = con.Code.custom([F] * 16, con.SHORTCUTS_SPC, fork=FORK_L16)
costs = {
    "information leaf": ([F] * 15 + [I], con.SHORTCUTS_NONE, FORK_L16 - con.COST_LEAF),
    "repetition of 8":  ([F] * 8 + [F] * 7 + [I], con.SHORTCUTS_ALL, con.COST_REP_SUM + FORK_L16 - con.COST_RATE0),
    "Rate-1 of 8":      ([F] * 8 + [I] * 8, con.SHORTCUTS_ALL, FORK_L16 * 8 + 1 - con.COST_RATE0),
    "SPC of 8":         ([F] * 8 + [F] + [I] * 7, con.SHORTCUTS_SPC, FORK_L16 * 7 + 4 - con.COST_RATE0),
}
for name, (leaf, flags, extra) in costs.items():
    code = con.Code.custom(leaf, flags, fork=FORK_L16)
    reference = con.Code.custom([F] * 16, flags, fork=FORK_L16)
    check(code.cycles - reference.cycles == extra, "{} costs {} over the frozen code, not {}".format(
        name, code.cycles - reference.cycles, extra))
check(FORK_L16 == 4, "fork cost of the L=16 build")
check(base.cycles - base.root_cost == con.COST_SELECT == 6, "selection cost")

# ----------------------------------------------------------------------------
# Decode time of the rate-1/2 N = 1,024 code in the L=16 build
# ----------------------------------------------------------------------------

job_type, a, e = prm.DEC_UCI, 501, 1024
params = prm.code_params(job_type, a, e)
rng = np.random.default_rng(11)
payload = rng.integers(0, 2, a)
coded = encoder.encode(job_type, payload, e)
memory = np.where(coded == 1, -24, 24) + rng.integers(-8, 9, e)
for name, flags in (("shortcuts", con.SHORTCUTS_ALL), ("shortcuts and SPC", con.SHORTCUTS_SPC)):
    planned = decoder.decode_cycles(job_type, a, e, flags, fork=FORK_L16)
    for list_size in (8, 16):
        result = decoder.decode(job_type, memory, a, e, list_size, shortcuts=flags, fork=FORK_L16)
        check(result["status"] == prm.ST_OK and np.array_equal(result["payload"], payload),
              "N = 1024 decode at L = {} with {}".format(list_size, name))
        check(result["cycles"] == planned, "decode and decode_cycles differ at L = {}".format(list_size))
        check(result["cycles"] <= DECODE_LIMIT, "N = 1024 at L = {} with {} takes {} cycles, above {}".format(
            list_size, name, result["cycles"], DECODE_LIMIT))
        print("N = {} A = {} E = {} L = {:2} fork {} with {}: {} cycles (limit {})".format(
            1 << params["n_log2"], a, e, list_size, FORK_L16, name, result["cycles"], DECODE_LIMIT))

# ----------------------------------------------------------------------------
# Selection over 16 slots, hand-built final lists
# ----------------------------------------------------------------------------


def final_list(code, pm, passing, live=16):
    state = scl.ListDecoder(code, 16, scl.FIXED)
    state.pm = np.array(pm, dtype=np.int64)
    state.inf = np.arange(16) >= live
    state.syndrome = np.where(np.isin(np.arange(16), passing), 0, 5)
    return state.select()


uci = con.build(*UCI)
pm = [0, 3, 5, 9, 11, 12, 14, 20, 22, 25, 31, 40, 40, 44, 50, 4095]
directed = [
    # passing slots, live slots, wanted (status, slot, gap)
    ((15,), 16, (prm.ST_OK, 15, -4095)),
    ((12, 13), 16, (prm.ST_OK, 12, -40)),
    ((11, 12), 16, (prm.ST_OK, 11, -40)),
    ((9, 14), 16, (prm.ST_OK, 9, -25)),
    ((), 16, (prm.ST_CRC_FAIL, 0, 3)),
    ((14,), 14, (prm.ST_CRC_FAIL, 0, 3)),
    ((0,), 1, (prm.ST_OK, 0, 32767)),
]
for passing, live, wanted in directed:
    result = final_list(uci, pm, passing, live)
    got = (result["status"], result["slot"], result["gap"])
    check(got == wanted, "16 slots passing {} live {}: got {} wanted {}".format(passing, live, got, wanted))

# RNTI match on slot 14 of 16 for the third RNTI
dci = con.build(prm.DEC_DCI, 40, 200)
state = scl.ListDecoder(dci, 16, scl.FIXED)
state.pm = np.arange(16, dtype=np.int64) * 2
state.inf = np.zeros(16, dtype=bool)
state.syndrome = np.full(16, dci.crc_expected ^ 0x0101, dtype=np.int64)
state.syndrome[14] = dci.crc_expected ^ 0x4A3B
result = state.select((0x1111, 0x2222, 0x4A3B, 0x3333))
check((result["status"], result["slot"], result["rnti_idx"], result["gap"]) == (prm.ST_OK, 14, 2, -28),
      "DCI RNTI on slot 14 gave {}".format((result["status"], result["slot"], result["rnti_idx"], result["gap"])))

# ----------------------------------------------------------------------------
# Every L from 1 to 16: batch against single frames, and high slots chosen
# ----------------------------------------------------------------------------

def noisy_rows(code, job_type, a, e, count, low, high):
    params = prm.code_params(job_type, a, e)
    ys = []
    for _ in range(count):
        sigma = bler.noise_sigma(rng.uniform(low, high), a, e)
        coded = encoder.encode(job_type, rng.integers(0, 2, a), e, bler.RNTI)
        received = 1.0 - 2.0 * coded + sigma * rng.standard_normal(e)
        ys.append(ratematch.recover(bler.demodulate(received, sigma, 4.0), params["n_log2"], params["rm_mode"],
                                    params["uplink"], 0))
    return np.array(ys)


def same_result(want, got):
    keys = ("status", "rnti_idx", "slot", "metric", "gap", "saturations", "peak_metric")
    return all(want[key] == got[key] for key in keys) and np.array_equal(want["payload"], got["payload"])


frames = 0
for list_size in range(1, 17):
    job_type, a, e = ((prm.DEC_UCI, 120, 256), (prm.DEC_DCI, 60, 288), (prm.DEC_UCI, 501, 1024))[list_size % 3]
    flags = (con.SHORTCUTS_ALL, con.SHORTCUTS_SPC, con.SHORTCUTS_NONE)[list_size % 3]
    code = con.build(job_type, a, e, flags, fork=FORK_L16)
    rntis = (bler.RNTI,) if job_type == prm.DEC_DCI else ()
    ys = noisy_rows(code, job_type, a, e, 6, -1.0, 1.5)
    for widths in (scl.FIXED, scl.FLOAT):
        rows = ys.astype(np.float64) * 0.37 if widths.floating else ys
        batch = scl.decode_batch(code, rows, list_size, rntis, widths)
        for index, got in enumerate(batch):
            want, state = scl.decode_segment(code, rows[index], list_size, rntis, widths)
            check(same_result(want, got), "batch L = {} {} frame {}".format(
                list_size, "float" if widths.floating else "fixed", index))
            check(state.pm.shape == (list_size,) and state.u.shape == (list_size, code.n_size),
                  "per-path arrays at L = {}".format(list_size))
            frames += 1
print("{} frames at L = 1 to 16 against the batch decoder".format(frames))

# near 1 dB the list of short codes often rescues a frame on a path far down
high_slots = {}
searched = 0
for job_type, a, e in ((prm.DEC_UCI, 40, 128), (prm.DEC_DCI, 60, 288)):
    code = con.build(job_type, a, e, con.SHORTCUTS_SPC, fork=FORK_L16)
    rntis = (bler.RNTI, 0x0042) if job_type == prm.DEC_DCI else ()
    found = 0
    for _ in range(8):
        ys = noisy_rows(code, job_type, a, e, 50, 0.8, 1.2)
        searched += len(ys)
        for index, got in enumerate(scl.decode_batch(code, ys, 16, rntis)):
            if got["status"] != prm.ST_OK or got["slot"] < 8:
                continue
            want, _ = scl.decode_segment(code, ys[index], 16, rntis)
            check(same_result(want, got), "slot {} frame of A = {} E = {}".format(got["slot"], a, e))
            high_slots[got["slot"]] = high_slots.get(got["slot"], 0) + 1
            found += 1
        if found >= 4:
            break
print("L = 16: frames passing on slots 8 to 15 {} in {} frames".format(dict(sorted(high_slots.items())), searched))
check(sum(high_slots.values()) >= 8, "too few frames chose a slot above 7")

# ----------------------------------------------------------------------------
# Metric saturation count, batch against single frames on a narrow metric
# ----------------------------------------------------------------------------

NARROW = scl.Widths(6, 8, 9)
code = con.build(prm.DEC_UCI, 501, 1024, con.SHORTCUTS_SPC, fork=FORK_L16)
ys = noisy_rows(code, prm.DEC_UCI, 501, 1024, 8, 4.0, 8.0)
events = 0
for widths in (NARROW, scl.FIXED):
    for index, got in enumerate(scl.decode_batch(code, ys, 16, (), widths)):
        want, state = scl.decode_segment(code, ys[index], 16, (), widths)
        check(same_result(want, got), "saturation count frame {} at {} bits".format(index, widths.metric))
        check(want["peak_metric"] <= widths.pm_max or want["saturations"] > 0, "peak above the limit unsaturated")
        events += want["saturations"] if widths is NARROW else 0
print("9-bit metric at L = 16: {} saturation events in {} frames".format(events, len(ys)))
check(events > 0, "no saturation counted on a 9-bit metric")

print("run time {:.1f} s".format(time.monotonic() - started))
for text in failures[:40]:
    print("failure:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
