#!/usr/bin/env python3
# ============================================================================
# gen_enc_cases.py : encoder unit-test cases from py3gpp and the model
# ============================================================================

import argparse
import pathlib
import sys

import numpy as np

ENC_DCI, ENC_PBCH, ENC_UCI = 4, 5, 6
CRC_LEN = {ENC_DCI: 24, ENC_PBCH: 24}


def interleaver_groups(e_seg):
    """Row groups of 16 over the columns of the channel interleaver triangle."""
    side = 1
    while side * (side + 1) // 2 < e_seg:
        side += 1
    return sum(-(-(side - column) // 16) for column in range(side))


def spec_cycles(uplink, segmented, a_seg, e_seg, crc_len, n_log2):
    """Encoder compute time of the interface specification, section 3.8."""
    rows = max(1, (1 << n_log2) // 64)
    transform = max(1, n_log2 - 5)
    out = interleaver_groups(e_seg) + 4 if uplink else -(-e_seg // 64)
    per_segment = 1 + a_seg // 32 + a_seg % 32 + crc_len + (0 if uplink else 21) + rows + 1 + transform + 1 + out
    return 3 + (2 * per_segment if segmented else per_segment)


def map_words(leaf_types, n):
    """Node-map words holding the leaf entries (leaf i is node N + i)."""
    words = {}
    for leaf, kind in enumerate(leaf_types):
        node = n + leaf
        words.setdefault(node // 64, 0)
        words[node // 64] |= int(kind) << (2 * (node % 64))
    return words


def to_hex(bits):
    value = 0
    for index, bit in enumerate(bits):
        value |= int(bit) << index
    return f"{value:x}"


def channel_interleave(bits):
    """TS 38.212 section 5.4.1.3, written out from its pseudo-code."""
    e_len = len(bits)
    side = 1
    while side * (side + 1) // 2 < e_len:
        side += 1
    table = {}
    k = 0
    for row in range(side):
        for column in range(side - row):
            if k < e_len:
                table[row, column] = bits[k]
            k += 1
    return np.array([table[row, column] for column in range(side) for row in range(side - column)
                     if (row, column) in table])


def py3gpp_uci_case(rng, a_len, e_len):
    """An uplink case with N = 1024, repetition and no PC bits.

    py3gpp 0.6.0 raises on ibil=True, so its rate-matched bits go through
    the channel interleaver above."""
    from py3gpp.helper import generate_5g_ranking
    from py3gpp.nrCRCEncode import nrCRCEncode
    from py3gpp.nrPolarEncode import nrPolarEncode
    from py3gpp.nrRateMatchPolar import nrRateMatchPolar
    from gwmodel import params as gwparams

    p = gwparams.code_params(ENC_UCI, a_len, e_len)
    if p["n_log2"] != 10 or p["segmented"] or p["n_pc"] or e_len < 1024:
        raise ValueError(f"A = {a_len}, E = {e_len} is not a code that py3gpp encodes alike")
    payload = rng.integers(0, 2, a_len)
    bits = np.asarray(nrCRCEncode(payload, "11")).ravel()
    k = len(bits)
    coded = channel_interleave(np.asarray(nrRateMatchPolar(nrPolarEncode(bits, e_len, nmax=10), k, e_len)).ravel())
    _, info = generate_5g_ranking(k, 1024)
    leaf_types = np.zeros(1024, int)
    leaf_types[info] = 1
    cycles = spec_cycles(True, False, a_len, e_len, 11, 10)
    return payload, 0, map_words(leaf_types, 1024), coded, cycles


def py3gpp_case(rng, job_type, a_len, e_len):
    """A downlink case with N = 512 and repetition, which py3gpp covers."""
    from py3gpp.helper import generate_5g_ranking
    from py3gpp.nrCRCEncode import nrCRCEncode
    from py3gpp.nrPolarEncode import nrPolarEncode
    from py3gpp.nrRateMatchPolar import nrRateMatchPolar

    if job_type == ENC_UCI:
        return py3gpp_uci_case(rng, a_len, e_len)
    payload = rng.integers(0, 2, a_len)
    rnti = int(rng.integers(0, 1 << 16)) if job_type == ENC_DCI else 0
    if job_type == ENC_DCI:
        with_ones = np.concatenate([np.ones(24, int), payload])
        bits = nrCRCEncode(with_ones, "24C", mask=rnti)[24:, 0]
    else:
        bits = nrCRCEncode(payload, "24C")[:, 0]
    k = len(bits)
    coded = nrRateMatchPolar(nrPolarEncode(bits, e_len, nmax=9, iil=True), k, e_len)
    _, info = generate_5g_ranking(k, 512)
    leaf_types = np.zeros(512, int)
    leaf_types[info] = 1
    cycles = spec_cycles(False, False, a_len, e_len, 24, 9)
    return payload, rnti, map_words(leaf_types, 512), coded, cycles


def model_case(rng, job_type, a_len, e_len):
    """Any case through the reference model (gwmodel)."""
    from gwmodel import construct, encoder, params as gwparams

    payload = rng.integers(0, 2, a_len)
    rnti = int(rng.integers(0, 1 << 16)) if job_type == ENC_DCI else 0
    p = gwparams.code_params(job_type, a_len, e_len)
    coded = encoder.encode(job_type, payload, e_len, rnti=rnti)
    leaf_types = construct.leaf_types(p)
    crc_len = {0: 24, 1: 11, 2: 6}[p["crc_type"]]
    cycles = spec_cycles(p["uplink"], p["segmented"], p["a_seg"], p["e_seg"], crc_len, p["n_log2"])
    return payload, rnti, map_words(leaf_types, 1 << p["n_log2"]), coded, cycles


def edge_codes(job_type, build):
    """(A, E) one below and at the puncture/shorten edge, and at E = N."""
    from gwmodel import params as gwparams

    codes = []
    for a_len in (30, 60, 100):
        k = gwparams.code_params(job_type, a_len, 400)["k"]
        edge = -(-16 * k // 7)
        codes += [(a_len, edge - 1), (a_len, edge), (a_len, edge + 1)]
    for n in (128, 256):
        codes += [(40, n - 1), (40, n), (40, n + 1)]
    return [(a_len, e_len) for a_len, e_len in codes if gwparams.fields_ok(job_type, a_len, e_len, build=build)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--source", choices=["py3gpp", "model"], default="py3gpp")
    parser.add_argument("--count", type=int, default=12)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--types", default="4,5")
    parser.add_argument("--edges", metavar="BUILD", help="codes at the rate-matching edges of a build, in place of "
                        "random ones (the first type only)")
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    rng = np.random.default_rng(opts.seed)
    types = [int(t) for t in opts.types.split(",")]
    out = pathlib.Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)
    edges = edge_codes(types[0], opts.edges) if opts.edges else []
    lines = []
    for index in range(len(edges) if edges else opts.count):
        job_type = types[index % len(types)]
        if edges:
            job_type = types[0]
            a_len, e_len = edges[index]
        elif job_type == ENC_PBCH:
            a_len, e_len = 32, 864
        elif job_type == ENC_DCI:
            a_len = int(rng.integers(12, 141))
            lo = 512 if opts.source == "py3gpp" else a_len + 24
            e_len = int(rng.integers(max(lo, a_len + 24), 1729))
            if opts.source == "model" and index == 0:
                e_len = 8192
        elif opts.source == "py3gpp":
            a_len = int(rng.integers(60, 300))
            e_len = int(rng.integers(1100, 8193)) if index else 8192
        else:
            band = index % 3
            if band == 0:
                a_len = int(rng.integers(12, 20))
                e_len = int(rng.integers(a_len + 12, 400))
            elif band == 1:
                a_len = int(rng.integers(20, 360))
                e_len = int(rng.integers(a_len + 30, 2000))
            else:
                a_len = int(rng.integers(360, 1707))
                e_len = int(rng.integers(max(1088, a_len + 40), 8193))
        make = py3gpp_case if opts.source == "py3gpp" else model_case
        payload, rnti, words, coded, cycles = make(rng, job_type, a_len, e_len)
        lines.append(f"case {index}")
        lines.append(f"job {job_type} {a_len} {e_len} {rnti:x}")
        for addr in sorted(words):
            lines.append(f"map {addr} {words[addr]:x}")
        lines.append(f"payload {to_hex(payload)}")
        lines.append(f"expect {cycles} {len(coded)} {to_hex(coded)}")
        lines.append("end")
    (out / "enc.txt").write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
