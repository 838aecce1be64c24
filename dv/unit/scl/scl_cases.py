#!/usr/bin/env python3
# ============================================================================
# scl_cases.py : walk, timing and penalty cases for tb_scl
# ============================================================================

import argparse
import copy
import pathlib
import random
import re

import numpy as np

LANES = 64
LANES_LOG2 = 6
LMAX = 8
FORK = 3
FILE_SLOTS = 8
PM_MAX = 4095
LLR_MAX = 127
CH_MAX = 31

NODE_ORD, NODE_RATE0, NODE_RATE1, NODE_REP, NODE_SPC = 0, 1, 2, 3, 4
NODE_BITS = 3
SPC_MIN = 4
LEAF_FROZEN, LEAF_INFO, LEAF_PC, LEAF_KNOWN = 0, 1, 2, 3
LEAF_VALUE_BIT = 2
KNOWN_W = 32
DEC_FROZEN, DEC_PC, DEC_RATE0, DEC_FORK = 0, 1, 2, 3

ROOT = pathlib.Path(__file__).resolve().parents[3]


def build_sizes(build):
    """NMAX_DEC, LANES, LMAX and FORK_CYCLES from the build's configuration package."""
    text = (ROOT / "rtl" / "common" / f"gw_cfg_{build}_pkg.sv").read_text()
    sizes = {}
    for name in ("NMAX_DEC", "LANES", "LMAX", "FORK_CYCLES"):
        match = re.search(rf"localparam\s+int\s+unsigned\s+{name}\s*=\s*(\d+)\s*;", text)
        if match is None:
            raise SystemExit(f"{name} not found in the {build} configuration")
        sizes[name] = int(match.group(1))
    return sizes["NMAX_DEC"], sizes["LANES"], sizes["LMAX"], sizes["FORK_CYCLES"]


# ----------------------------------------------------------------------------
# Code and node map
# ----------------------------------------------------------------------------

def make_leaves(rng, n):
    size = 1 << n
    scores = [bin(i).count("1") + rng.uniform(-1.5, 1.5) for i in range(size)]
    order = sorted(range(size), key=lambda i: scores[i], reverse=True)
    info_count = rng.randint(size // 8, (size * 3) // 4)
    leaves = [LEAF_FROZEN] * size
    for i in order[:info_count]:
        leaves[i] = LEAF_INFO
    if size > LANES and rng.random() < 0.6:
        # whole lane-vector blocks, so the largest shortcuts appear
        for block in rng.sample(range(size // LANES), min(3, size // LANES)):
            pattern = rng.choice([LEAF_FROZEN, LEAF_INFO, None, "spc"])
            for i in range(block * LANES, (block + 1) * LANES):
                leaves[i] = LEAF_FROZEN if pattern is None else LEAF_INFO if pattern == "spc" else pattern
            if pattern is None:
                leaves[(block + 1) * LANES - 1] = LEAF_INFO
            if pattern == "spc":
                leaves[block * LANES] = LEAF_FROZEN
    # single-parity-check patterns of 4 to 32 leaves
    for _ in range(rng.randint(0, 3)):
        span = 1 << rng.randint(2, min(5, n))
        start = span * rng.randrange(size // span)
        for i in range(start, start + span):
            leaves[i] = LEAF_INFO
        leaves[start] = LEAF_FROZEN
    frozen = [i for i in range(size) if leaves[i] == LEAF_FROZEN]
    for i in rng.sample(frozen, min(len(frozen), rng.randint(0, 3))):
        leaves[i] = LEAF_PC
    return leaves


def mark_known(rng, leaves, rate, limit=None):
    """Known leaf values, every information leaf known with chance rate."""
    values = {}
    for i, leaf in enumerate(leaves):
        if limit is not None and len(values) >= limit:
            break
        if leaf == LEAF_INFO and rng.random() < rate:
            leaves[i] = LEAF_KNOWN
            values[i] = rng.randint(0, 1)
    return values


def make_map(rng, n, leaves, shortcuts, values=None):
    size = 1 << n
    if shortcuts == "none":
        enable = {NODE_RATE0: False, NODE_RATE1: False, NODE_REP: False, NODE_SPC: False}
    elif shortcuts == "all":
        enable = {NODE_RATE0: True, NODE_RATE1: True, NODE_REP: True, NODE_SPC: True}
    else:
        enable = {kind: rng.random() < 0.7 for kind in (NODE_RATE0, NODE_RATE1, NODE_REP, NODE_SPC)}
    pc_positions = [i for i in range(size) if leaves[i] == LEAF_PC]
    last_pc = max(pc_positions) if pc_positions else -1

    entries = [0] * (2 * size)
    for i in range(size):
        entries[size + i] = leaves[i] | ((values or {}).get(i, 0) << LEAF_VALUE_BIT)
    for v in range(size - 1, 0, -1):
        stage = n - (v.bit_length() - 1)
        first = (v << stage) - size
        span = leaves[first:first + (1 << stage)]
        kind = NODE_ORD
        if all(leaf == LEAF_FROZEN for leaf in span):
            kind = NODE_RATE0
        elif all(leaf == LEAF_INFO for leaf in span):
            kind = NODE_RATE1
        elif span[-1] == LEAF_INFO and all(leaf == LEAF_FROZEN for leaf in span[:-1]):
            kind = NODE_REP
        elif (1 << stage) >= SPC_MIN and span[0] == LEAF_FROZEN and all(leaf == LEAF_INFO for leaf in span[1:]):
            kind = NODE_SPC
        usable = v != 1 and (1 << stage) <= LANES and kind != NODE_ORD and enable[kind]
        if kind in (NODE_RATE1, NODE_REP, NODE_SPC) and first <= last_pc:
            usable = False
        entries[v] = kind if usable else NODE_ORD
    return entries


# ----------------------------------------------------------------------------
# Reference SCL walk
# ----------------------------------------------------------------------------

def op_cost(stage, n):
    rows = max(1, (1 << (stage - 1)) // LANES)
    return rows + 2 if (stage == n or stage > LANES_LOG2) else 1


def f_op(a, b):
    mag = np.minimum(np.abs(a), np.abs(b))
    return np.where((a < 0) ^ (b < 0), -mag, mag)


def g_op(a, b, beta):
    value = np.where(beta == 1, b - a, b + a)
    return np.clip(value, -LLR_MAX, LLR_MAX)


class Walk:
    def __init__(self, rng, n, entries, channel, list_size):
        self.rng = rng
        self.n = n
        self.entries = entries
        self.channel = channel
        self.list_size = list_size
        self.cycle = 0
        self.events = []
        self.pcs = []
        self.survs = []
        self.spc_forks = []
        self.spc_bits = []
        self.metric = [0] + [0] * (LMAX - 1)
        self.infinite = [False] + [True] * (LMAX - 1)
        self.slots = [{"llr": {}, "beta": {}} for _ in range(LMAX)]

    def source(self, slot, stage):
        if stage == self.n:
            return self.channel
        return self.slots[slot]["llr"][stage]

    def add_metric(self, pens):
        for slot in range(LMAX):
            if not self.infinite[slot]:
                self.metric[slot] = min(PM_MAX, self.metric[slot] + pens[slot])

    def event(self, at, kind, crc, first, last, stage, rotate, leaf, pen0, pen1, spc=0, known=(0, 0, 0)):
        self.events.append((at, kind, crc, first, last, stage, rotate, leaf, list(pen0), list(pen1), spc, known))

    def fork(self, at, pen0, pen1):
        cands = []
        for parent in range(self.list_size):
            for bit, pen in ((0, pen0[parent]), (1, pen1[parent])):
                metric = min(PM_MAX, self.metric[parent] + pen)
                cands.append((self.infinite[parent], metric, 2 * parent + bit))
        cands.sort()
        parents = list(range(LMAX))
        bits = [0] * LMAX
        new_metric = list(self.metric)
        new_infinite = list(self.infinite)
        for rank in range(self.list_size):
            inf, metric, index = cands[rank]
            parents[rank] = index // 2
            bits[rank] = index % 2
            new_metric[rank] = metric
            new_infinite[rank] = inf
        if not new_infinite[0]:
            base = new_metric[0]
            for slot in range(LMAX):
                if not new_infinite[slot]:
                    new_metric[slot] -= base
        self.metric = new_metric
        self.infinite = new_infinite
        self.slots = [copy.deepcopy(self.slots[parent]) for parent in parents]
        self.survs.append((at + FORK - 1, parents, bits))
        return bits

    def leaf(self, v):
        first = v - (1 << self.n)
        alpha = [int(self.slots[slot]["llr"][0][0]) for slot in range(LMAX)]
        pen0 = [abs(a) if a < 0 else 0 for a in alpha]
        pen1 = [0 if a < 0 else abs(a) for a in alpha]
        kind = self.entries[v] & 3
        if kind == LEAF_KNOWN:
            value = self.entries[v] >> LEAF_VALUE_BIT
            hard = [int(a < 0) for a in alpha]
            charge = [abs(alpha[s]) if hard[s] != value else 0 for s in range(LMAX)]
            mismatch = sum(int(hard[s] != value) << s for s in range(LMAX))
            self.event(self.cycle, DEC_PC, 1, 1, 1, 0, 1, first, charge, charge, known=(1, value, mismatch))
            self.add_metric(charge)
            bits = [value] * LMAX
            self.cycle += 1
        elif kind == LEAF_FROZEN:
            self.event(self.cycle, DEC_FROZEN, 0, 1, 1, 0, 1, first, pen0, pen1)
            self.add_metric(pen0)
            bits = [0] * LMAX
            self.cycle += 1
        elif kind == LEAF_PC:
            bits = [self.rng.randint(0, 1) for _ in range(LMAX)]
            self.event(self.cycle, DEC_PC, 0, 1, 1, 0, 1, first, pen0, pen1)
            self.pcs.append((self.cycle, bits))
            self.add_metric([pen1[s] if bits[s] else pen0[s] for s in range(LMAX)])
            self.cycle += 1
        else:
            self.event(self.cycle, DEC_FORK, 1, 1, 1, 0, 1, first, pen0, pen1)
            bits = self.fork(self.cycle, pen0, pen1)
            self.cycle += FORK
        for slot in range(LMAX):
            self.slots[slot]["beta"][v] = np.array([bits[slot]], dtype=np.int64)

    def shortcut(self, v, stage, kind):
        size = 1 << stage
        first = (v << stage) - (1 << self.n)
        alphas = [self.slots[slot]["llr"][stage].copy() for slot in range(LMAX)]
        sum0 = [min(PM_MAX, int(np.abs(a[a < 0]).sum())) for a in alphas]
        sum1 = [min(PM_MAX, int(np.abs(a[a >= 0]).sum())) for a in alphas]
        if kind == NODE_RATE0:
            self.event(self.cycle + 1, DEC_RATE0, 0, 1, 1, stage, size, first, sum0, sum1)
            self.add_metric(sum0)
            for slot in range(LMAX):
                self.slots[slot]["beta"][v] = np.zeros(size, dtype=np.int64)
            self.cycle += 2
        elif kind == NODE_REP:
            self.event(self.cycle + 2, DEC_FORK, 1, 1, 1, stage, size, first, sum0, sum1)
            bits = self.fork(self.cycle + 2, sum0, sum1)
            for slot in range(LMAX):
                self.slots[slot]["beta"][v] = np.full(size, bits[slot], dtype=np.int64)
            self.cycle += 2 + FORK
        elif kind == NODE_SPC:
            self.spc(v, stage, first)
        else:
            for slot in range(LMAX):
                self.slots[slot]["code"] = np.zeros(size, dtype=np.int64)
            for j in range(size):
                at = self.cycle + 1 + FORK * j
                alpha = [int(self.slots[slot]["llr"][stage][j]) for slot in range(LMAX)]
                pen0 = [abs(a) if a < 0 else 0 for a in alpha]
                pen1 = [0 if a < 0 else abs(a) for a in alpha]
                self.event(at, DEC_FORK, 1, int(j == 0), int(j == size - 1), stage, size, first, pen0, pen1)
                bits = self.fork(at, pen0, pen1)
                for slot in range(LMAX):
                    self.slots[slot]["code"][j] = bits[slot]
            for slot in range(LMAX):
                self.slots[slot]["beta"][v] = self.slots[slot].pop("code")
            self.cycle += FORK * size + 1

    def spc(self, v, stage, first):
        """Parity charge at entry cycle 3, then m - 1 forks that skip p."""
        size = 1 << stage
        for slot in range(LMAX):
            alpha = self.slots[slot]["llr"][stage]
            mag = np.abs(alpha)
            hard = (alpha < 0).astype(np.int64)
            p = int(np.argmin(mag))
            odd = int(hard.sum()) & 1
            x = hard.copy()
            x[p] ^= odd
            self.slots[slot]["spc"] = {"mag": mag, "hard": hard, "p": p, "flip": odd, "x": x,
                                       "charge": odd * int(mag[p])}
        charge = [self.slots[slot]["spc"]["charge"] for slot in range(LMAX)]
        self.event(self.cycle + 3, DEC_RATE0, 0, 1, 1, stage, 0, first, charge, [0] * LMAX)
        self.add_metric(charge)
        for k in range(size - 1):
            at = self.cycle + 4 + FORK * k
            pen1 = []
            for slot in range(LMAX):
                state = self.slots[slot]["spc"]
                j = k if k < state["p"] else k + 1
                magj = int(state["mag"][j])
                magp = int(state["mag"][state["p"]])
                pen1.append(magj - magp if state["flip"] else magj + magp)
            self.event(at, DEC_FORK, 1, int(k == 0), int(k == size - 2), stage, size, first, [0] * LMAX, pen1, 1)
            # fork view of every slot as a parent: hard_j, j_high, p_low, p_high, x_p
            views = []
            for slot in range(LMAX):
                state = self.slots[slot]["spc"]
                p = state["p"]
                j = k if k < p else k + 1
                views.append((int(state["hard"][j]) << 4) | (int(p <= k) << 3) | (int(p == k) << 2)
                             | (int(p == k + 1) << 1) | int(state["x"][p]))
            self.spc_forks.append((at + FORK - 1, views))
            bits = self.fork(at, [0] * LMAX, pen1)
            for slot in range(LMAX):
                state = self.slots[slot]["spc"]
                if bits[slot]:
                    j = k if k < state["p"] else k + 1
                    state["x"][j] ^= 1
                    state["x"][state["p"]] ^= 1
                    state["flip"] ^= 1
            self.spc_bits.append((at + FORK - 1, [sum(int(bit) << i for i, bit in enumerate(self.slots[slot]["spc"]["x"]))
                                                  for slot in range(LMAX)]))
        for slot in range(LMAX):
            self.slots[slot]["beta"][v] = self.slots[slot].pop("spc")["x"]
        self.cycle += FORK * (size - 1) + 4

    def node(self, v, stage):
        if stage == 0:
            self.leaf(v)
            return
        kind = self.entries[v]
        if v != 1 and kind != NODE_ORD:
            self.shortcut(v, stage, kind)
            return
        half = 1 << (stage - 1)
        for slot in range(LMAX):
            src = self.source(slot, stage)
            self.slots[slot]["llr"][stage - 1] = f_op(src[:half], src[half:])
        self.cycle += op_cost(stage, self.n)
        self.node(2 * v, stage - 1)
        for slot in range(LMAX):
            src = self.source(slot, stage)
            beta = self.slots[slot]["beta"][2 * v]
            self.slots[slot]["llr"][stage - 1] = g_op(src[:half], src[half:], beta)
        self.cycle += op_cost(stage, self.n)
        self.node(2 * v + 1, stage - 1)
        for slot in range(LMAX):
            betas = self.slots[slot]["beta"]
            left = betas.pop(2 * v)
            right = betas.pop(2 * v + 1)
            betas[v] = np.concatenate([left ^ right, right])


# ----------------------------------------------------------------------------
# Case file
# ----------------------------------------------------------------------------

def channel_llrs(rng, size):
    style = rng.choice(["uniform", "small", "edge"])
    values = []
    for _ in range(size):
        if style == "uniform":
            values.append(rng.randint(-CH_MAX, CH_MAX))
        elif style == "small":
            values.append(rng.randint(-4, 4))
        else:
            values.append(rng.choice([-CH_MAX, -1, 0, 1, CH_MAX]))
    return np.array(values, dtype=np.int64)


def write_case(out, index, rng, n, list_size, shortcuts, known_rng=None, known_rate=0.0, known_limit=None):
    size = 1 << n
    leaves = make_leaves(rng, n)
    values = mark_known(known_rng, leaves, known_rate, known_limit) if known_rate else {}
    entries = make_map(rng, n, leaves, shortcuts, values)
    channel = channel_llrs(rng, size)
    walk = Walk(rng, n, entries, channel, list_size)
    walk.node(1, n)

    slot = index % 2
    half = index % 2
    out.append(f"case {n} {list_size} {slot} {half}")
    for word in range((2 * size + 63) // 64):
        value = 0
        for j in range(64):
            node = 64 * word + j
            if 0 < node < 2 * size:
                value |= entries[node] << (NODE_BITS * j)
        out.append(f"map {word:x} {value:048x}")
    groups = list(range(size // 8))
    rng.shuffle(groups)
    for group in groups:
        value = 0
        for j in range(8):
            value |= (int(channel[8 * group + j]) & 0x3F) << (6 * j)
        out.append(f"llr {group:x} {value:012x}")
    # slot fields are written for at least eight slots, zero past LMAX
    pad = [0] * (FILE_SLOTS - LMAX)
    mask_digits = FILE_SLOTS // 4
    for at, kind, crc, first, last, stage, rotate, leaf, pen0, pen1, spc, known in walk.events:
        pens = " ".join(f"{p:03x}" for p in list(pen0) + pad + list(pen1) + pad)
        flags = f"{known[0]} {known[1]} {known[2]:0{mask_digits}x}"
        out.append(f"evt {at} {kind} {crc} {first} {last} {stage} {rotate} {leaf} {pens} {spc} {flags}")
    for at, bits in walk.pcs:
        mask = sum(bit << s for s, bit in enumerate(bits))
        out.append(f"pc {at} {mask:0{mask_digits}x}")
    for at, parents, bits in walk.survs:
        mask = sum(bit << s for s, bit in enumerate(bits))
        out.append(f"surv {at} {' '.join(str(p) for p in list(parents) + pad)} {mask:0{mask_digits}x}")
    for at, views in walk.spc_forks:
        out.append(f"spcf {at} {' '.join(f'{v:02x}' for v in list(views) + pad)}")
    for at, codes in walk.spc_bits:
        out.append(f"spcx {at} {' '.join(f'{v:0{LANES // 4}x}' for v in list(codes) + pad)}")
    out.append(f"done {walk.cycle}")
    out.append("end")
    return walk.cycle


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="handset")
    parser.add_argument("--count", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--n-log2", default="")
    parser.add_argument("--list-sizes", default="1,2,4,8")
    parser.add_argument("--shortcuts", default="random", choices=["none", "all", "random"])
    parser.add_argument("--known", type=float, default=0.0, help="chance that an information leaf is known")
    parser.add_argument("--known-share", type=float, default=0.0,
                        help="chance that a case gets up to KNOWN_W known leaves at a random rate")
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    global LANES, LANES_LOG2, LMAX, FORK, FILE_SLOTS
    nmax_dec, LANES, LMAX, FORK = build_sizes(opts.build)
    LANES_LOG2 = LANES.bit_length() - 1
    FILE_SLOTS = max(8, LMAX)

    rng = random.Random(opts.seed)
    known_rng = random.Random(opts.seed + 1000)
    n_max = nmax_dec.bit_length() - 1
    n_list = [int(v) for v in opts.n_log2.split(",")] if opts.n_log2 else list(range(5, n_max + 1))
    list_sizes = [int(v) for v in opts.list_sizes.split(",") if int(v) <= LMAX]
    if max(n_list) > n_max:
        raise SystemExit(f"N above the {opts.build} build limit")

    lines = []
    for index in range(opts.count):
        n = n_list[index % len(n_list)]
        list_size = rng.choice(list_sizes)

        # A case of the share takes known leaves from the first information
        # leaves on, at most KNOWN_W of them as a descriptor mask can give.
        rate, limit = opts.known, None
        if opts.known_share and known_rng.random() < opts.known_share:
            rate, limit = known_rng.uniform(0.05, 1.0), KNOWN_W
        write_case(lines, index, rng, n, list_size, opts.shortcuts, known_rng, rate, limit)
    out_dir = pathlib.Path(opts.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / "scl.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
