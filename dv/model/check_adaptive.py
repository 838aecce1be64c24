#!/usr/bin/env python3
# ============================================================================
# check_adaptive.py : adaptive list size in the model
# ============================================================================

import pathlib
import re
import sys

import numpy as np

from gwmodel import bler
from gwmodel import construct as con
from gwmodel import decoder
from gwmodel import encoder
from gwmodel import job
from gwmodel import params as prm
from gwmodel import scl

ROOT = pathlib.Path(__file__).resolve().parents[2]

failures = []


def check(condition, text):
    if not condition:
        failures.append(text)


def rejected(function, *args):
    try:
        function(*args)
    except ValueError:
        return True
    return False


# ----------------------------------------------------------------------------
# Attempt counts of the common settings
# ----------------------------------------------------------------------------

TABLE = {
    1: {2: 2, 4: 3, 8: 4, 16: 5},
    2: {2: None, 4: 2, 8: 3, 16: 4},
    3: {2: None, 4: 2, 8: 3, 16: 4},
    4: {2: None, 4: None, 8: 2, 16: 3},
    8: {2: None, 4: None, 8: None, 16: 2},
}

for first, row in TABLE.items():
    for list_size, count in row.items():
        label = "first {} L {}".format(first, list_size)
        if count is None:
            check(rejected(prm.attempt_count, first, list_size), label + " accepted")
            check(not prm.first_list_ok(first, list_size, 16), label + " passes first_list_ok")
        else:
            check(prm.attempt_count(first, list_size) == count, "{} gives {} attempts, not {}".format(
                label, prm.attempt_count(first, list_size), count))
    print("first {}: {}".format(first, [prm.attempt_count(first, size) if count else "--"
                                        for size, count in row.items()]))

check(prm.attempt_lists(3, 8) == (3, 6, 8), "attempts of 3 up to 8")
check(prm.attempt_lists(5, 16) == (5, 10, 16), "attempts of 5 up to 16")
check(prm.attempt_lists(15, 16) == (15, 16), "attempts of 15 up to 16")
check(prm.attempt_lists(0, 6) == (6,), "fixed list")
check(prm.next_list(4, 6) == 6 and prm.next_list(2, 8) == 4, "next list size")
for list_size in range(1, 17):
    check(prm.attempt_count(0, list_size) == 1, "fixed list L {} is one attempt".format(list_size))
    for first in range(1, 16):
        if first >= list_size:
            check(rejected(prm.attempt_lists, first, list_size), "first {} L {} accepted".format(first, list_size))
            continue
        sizes = prm.attempt_lists(first, list_size)
        check(sizes[-1] == list_size and len(set(sizes)) == len(sizes), "attempts {}".format(sizes))
        check(len(sizes) <= 5 < 1 << 3, "attempt count {} fits ATTEMPT_W".format(len(sizes)))

# ----------------------------------------------------------------------------
# D_w and F_k against a cycle-by-cycle timeline
# ----------------------------------------------------------------------------

for cycles in (160, 1071, 2617):
    for count in range(1, 6):
        start = 1000
        ends = []
        begin = start
        for _ in range(count):
            ends.append(begin + cycles)
            begin = ends[-1] + 4
        check(prm.attempt_cycles(cycles, count) == ends[-1] - start, "D_w of D {} a {}".format(cycles, count))
        first, list_size = (1, 1 << (count - 1)) if count > 1 else (0, 4)
        check(job.predicted_finish(start, cycles, first, list_size) == ends[-1],
              "predicted finish D {} a {}".format(cycles, count))
        for attempt, end in enumerate(ends, start=1):
            check(prm.finish_offset(cycles, attempt) == end - start, "F_k of D {} k {}".format(cycles, attempt))
            check(job.actual_finish(start, cycles, attempt) == end, "actual finish D {} k {}".format(cycles, attempt))
check(prm.attempt_cycles(1000, 1) == 1000 and prm.COST_TURNAROUND == 4, "one attempt takes D")

# admission of the N = 1024 code of the small-cell build, D_w 4,214 at first list size 4
check(job.admit(0, 4214, 2105, 4, 8) == (prm.ST_OK, 4, 4214), "admission on the deadline")
check(job.admit(0, 3500, 2105, 4, 8) == (prm.ST_OK, 0, 2105), "fallback to one attempt")
check(job.admit(0, 2104, 2105, 4, 8)[0] == prm.ST_DEADLINE, "admission past D")
check(job.admit(0, 2104, 2105, 0, 8) == (prm.ST_DEADLINE, 0, 2105), "fixed-list job past D")

# segmented, D 1,000 and D_w 4,012 at first list size 1 and L 8
segmented = {
    (8128, None): (prm.ST_OK, 1, (100, 4116), (4112, 8128)),
    (8127, None): (prm.ST_OK, 0, (100, 1104), (1100, 2104)),
    (2103, None): (prm.ST_DEADLINE, 1, (100, 4116), (4112, 8128)),
    (4132, 120):  (prm.ST_OK, 1, (100, 120), (4112, 4132)),
    (4131, 120):  (prm.ST_OK, 0, (100, 120), (1100, 1120)),
    (1119, 120):  (prm.ST_DEADLINE, 1, (100, 120), (4112, 4132)),
}
for (deadline, second), wanted in segmented.items():
    got = job.admit_segmented(100, deadline, 1000, 1, 8, second)
    check(got == wanted, "segmented admission by {} with segment 2 at {}: {}".format(deadline, second, got))

# ----------------------------------------------------------------------------
# Descriptor and record fields against the register header
# ----------------------------------------------------------------------------

header = (ROOT / "sw" / "gw_regs.h").read_text()
for prefix, layout in (("GW_DESC_", job.DESCRIPTOR), ("GW_REC_", job.RECORD)):
    found = {}
    for name, part, value in re.findall(r"#define\s+{}(\w+)_(WORD|SHIFT|WIDTH)\s+(\d+)u".format(prefix), header):
        found.setdefault(name.lower(), {})[part] = int(value)
    fields = {name: (parts["WORD"], parts["SHIFT"], parts["WIDTH"]) for name, parts in found.items()}
    check(fields == layout, "{} fields differ from the header: {}".format(
        prefix, sorted(set(fields.items()) ^ set(layout.items()))))

words = job.descriptor_words(job_type=prm.DEC_UCI, list_size=8, llr_shift=7, first_list=15)
check(words[0] == 0xF7000082, "descriptor word 0 {:08x}".format(words[0]))
check(job.descriptor_fields(words)["first_list"] == 15, "first list size read back")
check(rejected(lambda: job.descriptor_words(first_list=16)), "first list size 16 packed")
words = job.record_words(metric=0xFFFFF, list_used=16, metric2=0x12345, list_used2=3)
check(words[3] == 0x10FFFFF and words[6] == 0x0312345, "record words 3 and 6")
check(job.record_fields(words)["list_used"] == 16, "list used 16 read back")

# ----------------------------------------------------------------------------
# INVALID rule in every build
# ----------------------------------------------------------------------------

UCI = (prm.DEC_UCI, 40, 100)
for build, values in sorted(prm.BUILDS.items()):
    list_max = values["list_max"]
    code = (prm.DEC_DCI, 40, 100) if build == "handset" else UCI
    for list_size in range(1, list_max + 1):
        field = prm.list_field(list_size)
        accepted = [first for first in range(16) if prm.fields_ok(*code, field, build=build, first_list=first)]
        check(accepted == list(range(list_size)), "{} L {} accepts first list sizes {}".format(
            build, list_size, accepted))
    encode = values["encode"][0]
    check(prm.fields_ok(encode, 40, 100, 0, build=build, first_list=15), build + " encode ignores the field")
check(prm.fields_ok(*UCI, 0, build="l16", first_list=15), "l16 field 0 (L = 16) takes first list size 15")
check(not prm.fields_ok(*UCI, 0, build="smallcell", first_list=1), "smallcell field 0 stays INVALID")
check(not prm.fields_ok(*UCI, 8, build="smallcell", first_list=8), "first list size 8 at L = 8")
print("INVALID rule checked in {} builds".format(len(prm.BUILDS)))

# ----------------------------------------------------------------------------
# Decodes against fixed-list decodes
# ----------------------------------------------------------------------------

FIELDS = ("status", "rnti_idx", "metric", "gap", "cycles")


def channel(rng, coded, snr_db):
    sigma = 10.0 ** (-snr_db / 20.0) / np.sqrt(2.0)
    received = 1.0 - 2.0 * coded + sigma * rng.standard_normal(len(coded))
    return np.clip(np.round(2.0 * received / (sigma * sigma) * 4), -128, 127).astype(np.int64)


def same(left, right, keys=FIELDS):
    return all(left[key] == right[key] for key in keys) and np.array_equal(left["payload"], right["payload"])


rng = np.random.default_rng(11)
jobs = [
    ("handset", prm.DEC_DCI, 60, 300, (8,)), ("handset", prm.DEC_DCI, 100, 864, (4, 8)),
    ("handset", prm.DEC_PBCH, 32, 864, (8,)), ("smallcell", prm.DEC_UCI, 200, 600, (8,)),
    ("smallcell", prm.DEC_UCI, 18, 120, (4,)), ("smallcell", prm.DEC_UCI, 400, 1400, (8,)),
    ("l16", prm.DEC_UCI, 120, 400, (16,)), ("layout", prm.DEC_UCI, 30, 100, (2,)),
]
endings = {}
segment_pairs = set()
single_passes = 0
for build, job_type, a, e, list_sizes in jobs:
    fork = prm.BUILDS[build]["fork"]
    lanes = prm.BUILDS[build]["lanes"]
    params = prm.code_params(job_type, a, e)
    code = con.build(job_type, a, e, con.SHORTCUTS_SPC, lanes, fork)
    rate_db = 10 * np.log10(params["k"] / params["e_seg"])
    for trial in range(24):
        list_size = list_sizes[trial % len(list_sizes)]
        first = [1, 2, 3, 0][trial % 4] if list_size > 2 else trial % 2
        rntis = ()
        rnti = 0
        if job_type == prm.DEC_DCI:
            rntis = tuple(int(value) for value in rng.integers(0, 1 << 16, 1 + trial % 4))
            rnti = rntis[-1] if trial % 5 else int(rng.integers(0, 1 << 16))
        payload = rng.integers(0, 2, a)
        memory = channel(rng, encoder.encode(job_type, payload, e, rnti), rate_db + rng.uniform(-1.0, 2.5))
        options = dict(rntis=rntis, shortcuts=con.SHORTCUTS_SPC, lanes=lanes, fork=fork)
        label = "{} type {} A {} E {} L {} first {} trial {}".format(build, job_type, a, e, list_size, first, trial)

        result = decoder.decode_adaptive(job_type, memory, a, e, list_size, first, **options)
        fixed = decoder.decode(job_type, memory, a, e, list_size, **options)
        check(same(decoder.decode(job_type, memory, a, e, list_size, first_list=0, **options), fixed),
              label + " first list size 0 differs from the fixed-list decode")

        # segment by segment against its own attempts
        _, pieces = decoder.segment_llrs(job_type, memory, a, e)
        for index, (piece, segment) in enumerate(zip(pieces, result["segments"])):
            y = decoder.recover_segment(params, piece)
            sizes = prm.attempt_lists(first, list_size)
            plain = [scl.decode_segment(code, y, size, rntis)[0] for size in sizes]
            passing = [k for k, item in enumerate(plain, start=1) if item["status"] == prm.ST_OK]
            attempt = passing[0] if passing else len(sizes)
            tag = "{} segment {}".format(label, index + 1)
            check(segment["attempt"] == attempt and segment["list_used"] == sizes[attempt - 1],
                  "{} ends at attempt {} L {}, not {} L {}".format(
                      tag, segment["attempt"], segment["list_used"], attempt, sizes[attempt - 1]))
            check(same(segment, plain[attempt - 1]), tag + " result differs from the fixed-list decode")
            check(segment["finish"] == prm.finish_offset(code.cycles, attempt), tag + " finish")
            check(segment["worst"] == prm.attempt_cycles(code.cycles, len(sizes)), tag + " worst case")
            if not passing:
                check(segment["status"] == prm.ST_CRC_FAIL and segment["list_used"] == list_size,
                      tag + " no pass but not CRC_FAIL at L")
            if sizes[attempt - 1] == 1:
                check(segment["gap"] == 32767, tag + " gap after list size 1")
                single_passes += int(bool(passing))
            if first:
                key = (attempt if passing else 0)
                endings[key] = endings.get(key, 0) + 1

        check(result["list_used"] == result["segments"][0]["list_used"], label + " list_used")
        check(result["attempt_count"] == prm.attempt_count(first, list_size), label + " attempt count")
        check(result["cycles"] == code.cycles, label + " cycles keep D")
        if params["segmented"]:
            check(result["list_used2"] == result["segments"][1]["list_used"], label + " list_used2")
            segment_pairs.add((result["attempt"], result["attempt2"]))
            both = all(item["status"] == prm.ST_OK for item in result["segments"])
            check(result["status"] == (prm.ST_OK if both else prm.ST_CRC_FAIL), label + " segmented status")

print("adaptive jobs by attempt that passes (0 for none): {}".format(dict(sorted(endings.items()))))
print("segmented jobs ending at attempts {}".format(sorted(segment_pairs)))
check(all(endings.get(key, 0) for key in (0, 1, 2, 3)), "too few jobs ending at attempts 1 to 3 or failing")
check(any(left != right for left, right in segment_pairs), "no segmented job whose segments end apart")
check(single_passes >= 5, "only {} passes at list size 1".format(single_passes))
print("{} passes at list size 1, each with gap 32767".format(single_passes))

# ----------------------------------------------------------------------------
# All attempts failing
# ----------------------------------------------------------------------------

# noise only, so no attempt passes the 11-bit CRC
for list_size, first in ((8, 1), (16, 3), (4, 2)):
    fork = prm.BUILDS["l16"]["fork"]
    memory = rng.integers(-40, 41, 400)
    result = decoder.decode_adaptive(prm.DEC_UCI, memory, 120, 400, list_size, first, fork=fork)
    label = "noise L {} first {}".format(list_size, first)
    check(result["status"] == prm.ST_CRC_FAIL, label + " status")
    check(result["list_used"] == list_size, label + " list used")
    check(result["attempt"] == result["attempt_count"] == prm.attempt_count(first, list_size), label + " attempt")
    check(result["finish"] == result["worst"], label + " finish")
    check(same(result, decoder.decode(prm.DEC_UCI, memory, 120, 400, list_size, fork=fork)), label + " result")
check(rejected(decoder.decode_adaptive, prm.DEC_UCI, np.zeros(400), 120, 400, 4, 4), "first list size 4 at L 4")

# ----------------------------------------------------------------------------
# Error-rate sweep against frame-by-frame attempts
# ----------------------------------------------------------------------------

FRAMES = 60
for n_size, ebn0, list_size in ((512, 1.2, 4), (1024, 1.3, 8)):
    seed = [5, n_size, 1]
    task = (str(n_size), ebn0, seed, FRAMES, (bler.LLR_SCALE,), 0, list_size, ("fixed", "adaptive"), False, 1, 0)
    _, _, shared = bler.run_chunk(task)
    _, _, alone = bler.run_chunk(task[:7] + (("adaptive",),) + task[8:])

    job_type, a, e = bler.CODES[str(n_size)]
    params = prm.code_params(job_type, a, e)
    code = con.build(job_type, a, e, con.SHORTCUTS_ALL)
    sweep_rng = np.random.default_rng(seed)
    sigma = bler.noise_sigma(ebn0, a, e)
    errors, attempts, false_pass = 0, 0, 0
    for _ in range(FRAMES):
        payload = sweep_rng.integers(0, 2, a)
        received = 1.0 - 2.0 * encoder.encode(job_type, payload, e, bler.RNTI) + sigma * sweep_rng.standard_normal(e)
        y = decoder.recover_segment(params, bler.demodulate(received, sigma, bler.LLR_SCALE))
        result = decoder.decode_attempts(code, y, list_size, (bler.RNTI,) if job_type == prm.DEC_DCI else (),
                                         first_list=1)
        failed = bler.frame_failed(result, payload)
        errors += failed
        attempts += result["attempt"]
        false_pass += int(failed and result["status"] == prm.ST_OK)
    label = "sweep N {} at {} dB".format(n_size, ebn0)
    for counts in (shared, alone):
        got = (counts["adaptive"], counts["adaptive:attempts"], counts["adaptive:false_pass"])
        check(got == (errors, attempts, false_pass), "{} counts {}, frame by frame {}".format(
            label, got, (errors, attempts, false_pass)))
    print("{}: {} errors, {} attempts, {} early wrong passes in {} frames".format(
        label, errors, attempts, false_pass, FRAMES))

# noise-only frames, the adaptive decoder passes whenever the fixed list does
for name in ("crc6", "crc11"):
    seed = [5, 7, 1]
    _, counts = bler.noise_chunk((name, 2.0, seed, 40, 8, 1, 0))
    job_type, a, e = bler.NOISE_CODES[name]
    params = prm.code_params(job_type, a, e)
    code = con.build(job_type, a, e, con.SHORTCUTS_ALL)
    sigma = bler.noise_sigma(2.0, a, e)
    noise_rng = np.random.default_rng(seed)
    ys = [decoder.recover_segment(params, bler.demodulate(sigma * noise_rng.standard_normal(e), sigma, bler.LLR_SCALE))
          for _ in range(40)]
    tally = {"fixed": 0, "adaptive": 0, "attempts": 0}
    for y in ys:
        result = decoder.decode_attempts(code, y, 8, first_list=1)
        fixed = scl.decode_segment(code, y, 8)[0]
        tally["adaptive"] += int(result["status"] == prm.ST_OK)
        tally["fixed"] += int(fixed["status"] == prm.ST_OK)
        tally["attempts"] += result["attempt"]
        check(fixed["status"] != prm.ST_OK or result["status"] == prm.ST_OK, name + " fixed passes alone")
    got = {key: counts[key] for key in tally}
    check(got == tally, "noise {} counts {}, frame by frame {}".format(name, got, tally))
    bounds, bits = bler.noise_bounds(name, 8, 1)
    check(bounds["adaptive"]["slots"] == 15 and bounds["fixed"]["slots"] == 8 and bits == {"crc6": 6}.get(name, 11),
          name + " bound terms")
    print("noise {}: {} fixed and {} adaptive passes in 40 frames".format(name, tally["fixed"], tally["adaptive"]))

# ----------------------------------------------------------------------------
# L=16 build
# ----------------------------------------------------------------------------

l16 = prm.BUILDS["l16"]
check(l16["list_max"] == 16 and l16["fork"] == 4, "l16 build values")
longest = decoder.decode_cycles(prm.DEC_UCI, 501, 1024, con.SHORTCUTS_ALL, fork=l16["fork"])
check(longest == 2617, "D of the N = 1024 code in the l16 build is {}".format(longest))
check(prm.attempt_cycles(longest, prm.attempt_count(1, 16)) == 5 * 2617 + 16, "D_w of five attempts")
print("l16: D {} and D_w {} at first list size 1, L 16".format(
    longest, prm.attempt_cycles(longest, prm.attempt_count(1, 16))))

for text in failures[:40]:
    print("failure:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
