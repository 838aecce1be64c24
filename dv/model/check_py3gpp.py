#!/usr/bin/env python3
# ============================================================================
# check_py3gpp.py : model encoder against py3gpp, bit for bit
# ============================================================================

import sys

import numpy as np
from py3gpp import helper
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

from gwmodel import construct as con
from gwmodel import encoder
from gwmodel import params as prm
from gwmodel import tables

failures = []


def check(condition, text):
    if not condition:
        failures.append(text)


rng = np.random.default_rng(7)

# ----------------------------------------------------------------------------
# CRC polynomials and remainders
# ----------------------------------------------------------------------------

for crc_type, name in tables.CRC_NAMES.items():
    for _ in range(20):
        bits = rng.integers(0, 2, int(rng.integers(1, 200)))
        reference = np.asarray(nrCRCEncode(bits, name)).ravel()
        model = np.concatenate([bits, encoder.crc_bits(bits, crc_type)])
        check(np.array_equal(reference, model), "CRC-{} of {} bits".format(name, len(bits)))

# ----------------------------------------------------------------------------
# Information sets without pre-freezing
# ----------------------------------------------------------------------------

for n_log2 in range(5, 11):
    n_size = 1 << n_log2
    for k in sorted(set(rng.integers(1, n_size, 12).tolist())):
        _, info = helper.generate_5g_ranking(k, n_size)
        order = tables.reliability(n_size)
        check(np.array_equal(np.sort(order[n_size - k:]), info), "info set N={} K={}".format(n_size, k))

# ----------------------------------------------------------------------------
# DCI and PBCH codewords, N = 512 and E >= 512
# ----------------------------------------------------------------------------

downlink = [(prm.ENC_PBCH, 32, 864)]
for _ in range(24):
    a = int(rng.integers(12, 141))
    downlink.append((prm.ENC_DCI, a, int(rng.integers(512, 2049))))
downlink += [(prm.ENC_DCI, 140, 512), (prm.ENC_DCI, 12, 512), (prm.ENC_DCI, 100, 576)]

count = 0
for job_type, a, e in downlink:
    params = prm.code_params(job_type, a, e)
    check(params["n_log2"] == 9 and params["rm_mode"] == prm.RM_REPEAT, "N for {} {} {}".format(job_type, a, e))
    payload = rng.integers(0, 2, a)
    rnti = int(rng.integers(0, 1 << 16)) if job_type == prm.ENC_DCI else 0
    if job_type == prm.ENC_DCI:
        extended = np.concatenate([np.ones(24, dtype=np.int64), payload])
        crc_input = np.asarray(nrCRCEncode(extended, "24C", mask=rnti)).ravel()[24:]
    else:
        crc_input = np.asarray(nrCRCEncode(payload, "24C")).ravel()
    coded = nrPolarEncode(crc_input, e, nmax=9, iil=True)
    reference = np.asarray(nrRateMatchPolar(coded, len(crc_input), e)).ravel()
    model = encoder.encode(job_type, payload, e, rnti)
    check(np.array_equal(reference, model), "codeword type {} A={} E={} RNTI={:04x}".format(job_type, a, e, rnti))
    count += 1

# ----------------------------------------------------------------------------
# UCI at N = 512 without PC bits, before the channel interleaver
# ----------------------------------------------------------------------------

for _ in range(12):
    a = int(rng.integers(20, 54))
    e = int(rng.integers(512, 1088))
    params = prm.code_params(prm.ENC_UCI, a, e)
    if params["n_log2"] != 9 or params["segmented"]:
        continue
    payload = rng.integers(0, 2, a)
    crc_input = np.asarray(nrCRCEncode(payload, "11")).ravel()
    reference = np.asarray(nrRateMatchPolar(nrPolarEncode(crc_input, e, nmax=9), len(crc_input), e)).ravel()
    code = con.build(prm.ENC_UCI, a, e)
    u = encoder.place_bits(code, encoder.attach_crc(prm.ENC_UCI, payload, code.crc_type))
    selected = encoder.bit_selection(encoder.polar_transform(u), e, params["rm_mode"])
    check(np.array_equal(reference, selected), "UCI rate-matched bits A={} E={}".format(a, e))
    full = encoder.encode(prm.ENC_UCI, payload, e)
    check(np.array_equal(full, selected[encoder.channel_interleaver(e)]), "UCI interleaved A={} E={}".format(a, e))
    count += 1

print("{} codewords compared with py3gpp".format(count))
for text in failures:
    print("mismatch:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
