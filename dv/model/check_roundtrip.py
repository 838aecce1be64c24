#!/usr/bin/env python3
# ============================================================================
# check_roundtrip.py : encode and decode, and hand-derived 38.212 cases
# ============================================================================

import sys

import numpy as np

from gwmodel import construct as con
from gwmodel import decoder
from gwmodel import encoder
from gwmodel import params as prm
from gwmodel import ratematch
from gwmodel import tables

failures = []


def check(condition, text):
    if not condition:
        failures.append(text)


# ----------------------------------------------------------------------------
# Hand-derived cases
# ----------------------------------------------------------------------------

# triangular interleaver, E = 5: rows e0 e1 e2 / e3 e4, read by columns
check(list(encoder.channel_interleaver(5)) == [0, 3, 1, 4, 2], "channel interleaver E=5")

# sub-block interleaver at N = 32 is the 32-entry table itself
pattern = [0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
           12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31]
check(list(tables.subblock_pattern(32)) == pattern, "sub-block pattern N=32")

# puncturing N = 32, E = 20: J(0..11) plus u_0 .. u_12 (ceil(18 - 5) = 13)
params = {"n_log2": 5, "e_seg": 20, "k": 8, "n_pc": 0, "n_pc_wm": 0, "rm_mode": prm.RM_PUNCT}
leaf = con.leaf_types(params)
prefrozen = set(range(13)) | {16, 17}
usable = [index for index in tables.reliability(32) if index not in prefrozen]
check(set(np.flatnonzero(leaf == con.LEAF_INFO)) == set(usable[-8:]), "puncturing pre-freeze N=32 E=20")

# shortening N = 32, E = 28: J(28..31) = 27, 29, 30, 31
params = {"n_log2": 5, "e_seg": 28, "k": 24, "n_pc": 0, "n_pc_wm": 0, "rm_mode": prm.RM_SHORTEN}
leaf = con.leaf_types(params)
check(set(np.flatnonzero(leaf == con.LEAF_FROZEN)) >= {27, 29, 30, 31}, "shortening pre-freeze N=32 E=28")
check(int((leaf == con.LEAF_INFO).sum()) == 24, "shortening info count")

# segmentation: A = 1013 splits into 507 + 507 with one filler bit
params = prm.code_params(prm.DEC_UCI, 1013, 2000)
check(params["segmented"] and params["filler"] and params["a_seg"] == 507 and params["e_seg"] == 1000,
      "segmentation A=1013")
check(prm.code_params(prm.DEC_UCI, 360, 1087)["segmented"] == 0, "no segmentation A=360 E=1087")
check(prm.code_params(prm.DEC_UCI, 360, 1088)["segmented"] == 1, "segmentation A=360 E=1088")

# PC bits: A = 12 gives K = 18, row-weight PC only when E - K + 3 > 192
check(prm.code_params(prm.DEC_UCI, 12, 207)["n_pc_wm"] == 0, "n_PC_wm at E=207")
check(prm.code_params(prm.DEC_UCI, 12, 208)["n_pc_wm"] == 1, "n_PC_wm at E=208")

# every PC bit equals the register value of the encoder rule
code = con.build(prm.ENC_UCI, 15, 300)
u = encoder.place_bits(code, encoder.attach_crc(prm.ENC_UCI, np.ones(15, dtype=np.int64), code.crc_type))
register = np.zeros(5, dtype=np.int64)
for n in range(code.n_size):
    register = np.roll(register, -1)
    if code.leaf[n] == con.LEAF_PC:
        check(u[n] == register[0], "PC bit {}".format(n))
    elif code.leaf[n] == con.LEAF_INFO:
        register[0] ^= u[n]

# encoder time: DCI A=40 E=432 is 3 + 1 + 1 + 8 + 24 + 21 + 8 + 1 + 4 + 1 + 7
check(encoder.enc_cycles(prm.ENC_DCI, 40, 432) == 79, "encoder cycles DCI A=40 E=432")
# UCI A=1013 E=2000, two segments with A_seg = 507 and E_seg = 1000. The
# interleaver triangle has side 45, so its columns of 45 down to 1 rows take
# 16 x 1 + 16 x 2 + 13 x 3 = 87 groups of 16 rows, and 4 cycles drain them.
check(encoder.enc_cycles(prm.ENC_UCI, 1013, 2000) == 3 + 2 * (1 + 15 + 27 + 11 + 16 + 1 + 5 + 1 + 87 + 4),
      "encoder cycles UCI A=1013 E=2000")

# ----------------------------------------------------------------------------
# Clean-channel round trips over every rate-matching mode
# ----------------------------------------------------------------------------

rng = np.random.default_rng(11)
jobs = [(prm.DEC_PBCH, 32, 864)]
for _ in range(40):
    a = int(rng.integers(12, 141))
    jobs.append((prm.DEC_DCI, a, int(rng.integers(a + 24, 1200))))
for _ in range(50):
    a = int(np.exp(rng.uniform(np.log(12), np.log(1706))))
    jobs.append((prm.DEC_UCI, a, int(rng.integers(a + 14, min(8192, 4 * a + 200)))))
jobs += [(prm.DEC_UCI, 12, 18 + 3), (prm.DEC_UCI, 19, 400), (prm.DEC_UCI, 1706, 8192),
         (prm.DEC_UCI, 1013, 2100), (prm.DEC_DCI, 140, 164)]

modes = set()
decodes = 0
for job_type, a, e in jobs:
    if not prm.fields_ok(job_type, a, e):
        continue
    params = prm.code_params(job_type, a, e)
    modes.add((params["rm_mode"], params["segmented"], params["n_pc"] > 0))
    payload = rng.integers(0, 2, a)
    rnti = int(rng.integers(0, 1 << 16))
    coded = encoder.encode(job_type, payload, e, rnti)
    memory = np.where(coded == 1, -100, 100)
    shortcuts = [con.SHORTCUTS_ALL, con.SHORTCUTS_NONE][decodes % 2]
    list_size = int(rng.choice([1, 2, 8]))
    result = decoder.decode(job_type, memory, a, e, list_size, (rnti ^ 1, rnti), 2, shortcuts)
    decodes += 1
    text = "type {} A={} E={} L={} shortcuts={}".format(job_type, a, e, list_size, shortcuts[0])
    check(result["status"] == prm.ST_OK, text + " status")
    check(np.array_equal(result["payload"], payload), text + " payload")
    if job_type == prm.DEC_DCI:
        check(result["rnti_idx"] == 1, text + " RNTI index")
    check(result["cycles"] == decoder.decode_cycles(job_type, a, e, shortcuts), text + " cycles")

    # a wrong RNTI must fail
    if job_type == prm.DEC_DCI:
        wrong = decoder.decode(job_type, memory, a, e, list_size, (rnti ^ 0x8000,), 2, shortcuts)
        check(wrong["status"] == prm.ST_CRC_FAIL, text + " wrong RNTI")

check((prm.RM_PUNCT, 0, False) in modes and (prm.RM_SHORTEN, 0, False) in modes
      and (prm.RM_REPEAT, 0, False) in modes and (prm.RM_REPEAT, 1, False) in modes
      and any(mode[2] for mode in modes), "mode coverage {}".format(sorted(modes)))

# ----------------------------------------------------------------------------
# Recovery details
# ----------------------------------------------------------------------------

y = ratematch.recover(np.array([127, -128, 20, -20]), 5, prm.RM_SHORTEN, 0, 1)
check(list(y[tables.subblock_pattern(32)][:4]) == [31, -31, 10, -10], "shift and saturation")
check(set(y[tables.subblock_pattern(32)][4:]) == {31}, "shortened positions +31")
y = ratematch.recover(np.full(40, 20), 5, prm.RM_REPEAT, 0, 0)
check(list(y[tables.subblock_pattern(32)][:9]) == [31] * 8 + [20], "repetition folding saturates")
y = ratematch.recover(np.full(20, 5), 5, prm.RM_PUNCT, 0, 0)
check(list(y[tables.subblock_pattern(32)][:12]) == [0] * 12, "punctured positions 0")

print("{} round trips, modes {}".format(decodes, sorted(modes)))
for text in failures:
    print("mismatch:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
