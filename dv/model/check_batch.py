#!/usr/bin/env python3
# ============================================================================
# check_batch.py : batch decoder against the frame-by-frame decoder
# ============================================================================

import sys

import numpy as np

from gwmodel import bler
from gwmodel import construct as con
from gwmodel import encoder
from gwmodel import params as prm
from gwmodel import ratematch
from gwmodel import scl

failures = []


def check(condition, text):
    if not condition:
        failures.append(text)


CODES = [
    (prm.DEC_DCI, 100, 512), (prm.DEC_UCI, 501, 1024), (prm.DEC_UCI, 14, 60),
    (prm.DEC_PBCH, 32, 864), (prm.DEC_UCI, 40, 100), (prm.DEC_DCI, 40, 300),
]
FLAGS = [con.SHORTCUTS_ALL, con.SHORTCUTS_NONE, (True, False, True)]
SPC_FLAGS = [con.SHORTCUTS_SPC, (False, True, False, True)]
KEYS = ("status", "rnti_idx", "slot", "metric", "gap", "cycles", "saturations", "peak_metric")

rng = np.random.default_rng(21)
frames = 0
lists = set()
saturations = 0
for round_index in range(18):
    job_type, a, e = CODES[round_index % len(CODES)]
    flags = FLAGS[round_index % len(FLAGS)] if round_index < 12 else SPC_FLAGS[round_index % len(SPC_FLAGS)]
    code = con.build(job_type, a, e, flags)
    params = prm.code_params(job_type, a, e)
    list_size = int(rng.choice([1, 2, 3, 4, 8, 11, 16]))
    lists.add(list_size)
    rntis = (bler.RNTI, 0x1234) if job_type == prm.DEC_DCI else ()

    # frames from well below to well above 1 % BLER
    ys = []
    for _ in range(8):
        ebn0 = rng.uniform(-1.0, 4.0)
        sigma = bler.noise_sigma(ebn0, a, e)
        coded = encoder.encode(job_type, rng.integers(0, 2, a), e, bler.RNTI)
        received = 1.0 - 2.0 * coded + sigma * rng.standard_normal(e)
        memory = bler.demodulate(received, sigma, float(rng.choice([1.0, 3.0, 8.0])))
        ys.append(ratematch.recover(memory, params["n_log2"], params["rm_mode"], params["uplink"],
                                    int(rng.integers(0, 3))))

    widths_list = [scl.FIXED]
    if round_index % 4 == 0:
        widths_list += [scl.FLOAT, scl.FLOAT_LLR] if round_index < 12 else [scl.FLOAT]
    for widths in widths_list:
        rows = [np.asarray(y, dtype=np.float64) * 0.37 for y in ys] if widths.floating else ys
        batch = scl.decode_batch(code, np.array(rows), list_size, rntis, widths)
        for index, (y, got) in enumerate(zip(rows, batch)):
            want, _ = scl.decode_segment(code, y, list_size, rntis, widths)
            same = all(want[key] == got[key] for key in KEYS) and np.array_equal(want["payload"], got["payload"])
            check(same, "N={} A={} E={} L={} shortcuts {} {} frame {}".format(
                code.n_size, a, e, list_size, flags, "float" if widths.floating else "fixed", index))
            frames += 1
            saturations += got["saturations"]

print("{} frames compared, list sizes {}, {} metric saturations".format(frames, sorted(lists), saturations))
check(max(lists) == 16, "no batch at L = 16")
for text in failures[:20]:
    print("failure:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
