#!/usr/bin/env python3
# ============================================================================
# recovery_cases.py : independent rate-recovery cases for tb_recovery
# ============================================================================

import argparse
import pathlib
import random

import numpy as np
from py3gpp.nrRateMatchPolar import subblock_interleaving

NMAX = {"handset": 512, "smallcell": 1024}
CHANNEL_ILV = {"handset": False, "smallcell": True}
CORES = {"handset": 2, "smallcell": 3}
EMAX = 8192
CH_MAX = 31

RM_REPEAT = 0
RM_PUNCT = 1
RM_SHORTEN = 2


def saturate(value):
    return max(-CH_MAX, min(CH_MAX, value))


# ----------------------------------------------------------------------------
# TS 38.212 rate recovery
# ----------------------------------------------------------------------------

def channel_order(e_len):
    """Position in e of every LLR in stream order (section 5.4.1.3)."""
    side = 1
    while side * (side + 1) // 2 < e_len:
        side += 1
    cell = {}
    k = 0
    for i in range(side):
        for j in range(side - i):
            if k < e_len:
                cell[(i, j)] = k
            k += 1
    order = []
    for j in range(side):
        for i in range(side - j):
            if (i, j) in cell:
                order.append(cell[(i, j)])
    return order


def recover(stream, n_size, rm_mode, ibil, shift):
    e_len = len(stream)
    channel = [saturate(int(x) >> shift) for x in stream]

    # circular-buffer index of every LLR in memory order
    if ibil:
        index = channel_order(e_len)
    else:
        index = list(range(e_len))

    # fold in memory order, first contribution taken as is
    y = [None] * n_size
    for position_in_memory, k in enumerate(index):
        if rm_mode == RM_REPEAT:
            position = k % n_size
        elif rm_mode == RM_PUNCT:
            position = k + n_size - e_len
        else:
            position = k
        value = channel[position_in_memory]
        y[position] = value if y[position] is None else saturate(y[position] + value)
    fill = 0 if rm_mode == RM_PUNCT else CH_MAX
    y = [fill if v is None else v for v in y]

    # y_n = d_J(n)
    pattern = subblock_interleaving(np.arange(n_size))
    d = [0] * n_size
    for n in range(n_size):
        d[int(pattern[n])] = y[n]
    return d


# ----------------------------------------------------------------------------
# Case list
# ----------------------------------------------------------------------------

def directed(build):
    nmax_log2 = NMAX[build].bit_length() - 1
    ilv = [0, 1] if CHANNEL_ILV[build] else [0]
    cases = []
    for n_log2 in range(5, nmax_log2 + 1):
        n_size = 1 << n_log2
        for ibil in ilv:
            cases.append((n_log2, n_size, RM_REPEAT, ibil))
            cases.append((n_log2, n_size + 1, RM_REPEAT, ibil))
            cases.append((n_log2, min(EMAX, 3 * n_size + 5), RM_REPEAT, ibil))
            cases.append((n_log2, n_size - 1, RM_PUNCT, ibil))
            cases.append((n_log2, n_size - 1, RM_SHORTEN, ibil))
            cases.append((n_log2, n_size // 2 + 3, RM_PUNCT, ibil))
            cases.append((n_log2, n_size // 2 + 3, RM_SHORTEN, ibil))
    for ibil in ilv:
        cases.append((nmax_log2, EMAX, RM_REPEAT, ibil))
        cases.append((8, EMAX, RM_REPEAT, ibil))
        cases.append((5, 1000, RM_REPEAT, ibil))
    cases.append((5, 18, RM_PUNCT, 0))
    cases.append((5, 18, RM_SHORTEN, 0))
    return cases


def rate_set(build, kind):
    """Runs of four equal jobs, so the interval between done pulses is the rate."""
    nmax_log2 = NMAX[build].bit_length() - 1
    if kind == "short":
        ilv = [0, 1] if CHANNEL_ILV[build] else [0]
        configs = [(5, 32, RM_REPEAT, ibil) for ibil in ilv]
        configs += [(6, 54, RM_PUNCT, ibil) for ibil in ilv]
        configs += [(7, 108, RM_SHORTEN, ibil) for ibil in ilv]
    elif kind == "uplink256":
        configs = [(8, 256, RM_REPEAT, 1)]
    elif kind == "uplink_repeat":
        configs = [(5, 34, RM_REPEAT, 1), (5, 67, RM_REPEAT, 1), (6, 67, RM_REPEAT, 1),
                   (6, 95, RM_REPEAT, 1)]
    elif kind == "uplink_sweep":
        configs = [(5, e_len, RM_REPEAT, 1) for e_len in range(33, 129)]
        configs += [(6, e_len, RM_REPEAT, 1) for e_len in range(65, 257)]
    else:
        ibil = 1 if kind == "uplink" else 0
        configs = [(8, 256, RM_REPEAT, ibil)] if kind == "downlink" else []
        configs += [(9, 864, RM_REPEAT, ibil), (9, 400, RM_PUNCT, ibil), (9, 480, RM_SHORTEN, ibil),
                    (nmax_log2, 1 << nmax_log2, RM_REPEAT, ibil), (nmax_log2, EMAX, RM_REPEAT, ibil),
                    (8, EMAX, RM_REPEAT, ibil)]
    return [config for config in configs for _ in range(4)]


def merge_set():
    """Repetition with the channel interleaver where three or four lanes of one
    take fold onto one position, each with LLRs that pin the sums at +31, at
    -31, or swing between them."""
    configs = [(5, 500, RM_REPEAT, 1), (5, 700, RM_REPEAT, 1), (5, 8192, RM_REPEAT, 1),
               (6, 3000, RM_REPEAT, 1), (6, 6000, RM_REPEAT, 1), (6, 8192, RM_REPEAT, 1)]
    return [config + (style,) for config in configs for style in ("high", "low", "swing")]


def draw_stream(rng, e_len, style):
    if style == "high":
        return [min(127, max(-128, int(rng.gauss(90, 60)))) for _ in range(e_len)]
    if style == "low":
        return [min(127, max(-128, int(rng.gauss(-90, 60)))) for _ in range(e_len)]
    if style == "swing":
        return [rng.choice([-1, 1]) * rng.randint(100, 127) for _ in range(e_len)]
    scale = rng.choice([8, 40, 128])
    return [max(-128, min(127, int(rng.gauss(0, scale)))) for _ in range(e_len)]


def deep_set(build, count, rng):
    """Short jobs whose write-out takes about twice their load, so the reads
    of the waiting jobs return while older ones still wait for a staging set,
    and an error can meet a job two or more places behind the oldest open one."""
    ilv = [0, 1] if CHANNEL_ILV[build] else [0]
    specs = []
    for _ in range(count):
        n_log2 = rng.choice([6, 7])
        e_len = rng.randint((1 << n_log2) // 2 + 1, (1 << n_log2) - 1)
        specs.append((n_log2, e_len, rng.choice([RM_PUNCT, RM_SHORTEN]), rng.choice(ilv)))
    return specs


def random_case(build, rng):
    nmax_log2 = NMAX[build].bit_length() - 1
    n_log2 = rng.randint(5, nmax_log2)
    n_size = 1 << n_log2
    ibil = rng.randint(0, 1) if CHANNEL_ILV[build] else 0
    rm_mode = rng.choice([RM_REPEAT, RM_PUNCT, RM_SHORTEN])
    if rm_mode == RM_REPEAT:
        e_len = rng.randint(n_size, min(EMAX, n_size * rng.choice([1, 2, 4, 9])))
    else:
        e_len = rng.randint(max(16, n_size // 2), n_size - 1)
    return (n_log2, e_len, rm_mode, ibil)


def write_case(out, index, spec, rng, cores):
    n_log2, e_len, rm_mode, ibil = spec[:4]
    style = spec[4] if len(spec) > 4 else "gauss"
    n_size = 1 << n_log2
    # The two-core draw is kept so that the cases of those builds stay as
    # they were. A third core takes every third case.
    core = rng.randint(0, 1)
    if cores > 2 and index % 3 == 2:
        core = 2
    half = rng.randint(0, 1)
    shift = rng.choice([0, 0, 1, 2, 3, 7])
    base = rng.randrange(0x1000, 0x40000, 16)
    if rng.random() < 0.3:
        # start just below a 4 KB boundary
        base = (rng.randrange(1, 64) << 12) - 16 * rng.randint(1, 4)
    llr_addr = base + rng.randint(0, 15)
    stream = draw_stream(rng, e_len, style)

    out.append(f"case {index}")
    out.append(f"req {core} {half} {llr_addr:x} {e_len} {n_log2} {rm_mode} {ibil} {shift}")
    first = llr_addr & ~15
    last = (llr_addr + e_len + 15) & ~15
    image = {}
    for offset, value in enumerate(stream):
        image[llr_addr + offset] = value & 0xFF
    for beat in range(first, last, 16):
        word = 0
        for byte in range(16):
            word |= image.get(beat + byte, rng.randrange(256)) << (8 * byte)
        out.append(f"mem {beat:x} {word:032x}")
    d = recover(stream, n_size, rm_mode, ibil, shift)
    for group in range(n_size // 8):
        word = 0
        for lane in range(8):
            word |= (d[8 * group + lane] & 0x3F) << (6 * lane)
        out.append(f"expect {group} {word:012x}")
    out.append("end")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, choices=sorted(NMAX))
    parser.add_argument("--count", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rate", choices=["downlink", "uplink", "uplink256", "uplink_repeat", "uplink_sweep",
                                           "short"])
    parser.add_argument("--deep", action="store_true")
    parser.add_argument("--merge", action="store_true")
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    rng = random.Random(opts.seed)
    if opts.rate:
        specs = rate_set(opts.build, opts.rate)
    elif opts.deep:
        specs = deep_set(opts.build, opts.count, rng)
    elif opts.merge:
        specs = merge_set()
    else:
        specs = directed(opts.build) + [random_case(opts.build, rng) for _ in range(opts.count)]
    lines = []
    for index, spec in enumerate(specs):
        write_case(lines, index, spec, rng, CORES[opts.build])
    out = pathlib.Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "recovery.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
