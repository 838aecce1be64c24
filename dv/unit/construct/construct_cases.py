#!/usr/bin/env python3
# ============================================================================
# construct_cases.py : directed construction cases from the reference model
# ============================================================================

import argparse
import itertools
import pathlib
import sys

from gwmodel import construct as con
from gwmodel import params as prm

TGT_ENC = 3

# (job type, A, E) at the limits of each build
CORE_JOBS = {
    "handset": [
        (prm.DEC_DCI, 12, 36), (prm.DEC_DCI, 12, 8192), (prm.DEC_DCI, 140, 164),
        (prm.DEC_DCI, 140, 8192), (prm.DEC_DCI, 140, 1728), (prm.DEC_DCI, 140, 200),
        (prm.DEC_DCI, 40, 147), (prm.DEC_DCI, 40, 146), (prm.DEC_DCI, 12, 200),
        (prm.DEC_DCI, 12, 108), (prm.DEC_DCI, 60, 432), (prm.DEC_PBCH, 32, 864),
        (prm.DEC_DCI, 140, 864),
    ],
    "smallcell": [
        (prm.DEC_UCI, 12, 21), (prm.DEC_UCI, 12, 24), (prm.DEC_UCI, 12, 32),
        (prm.DEC_UCI, 12, 207), (prm.DEC_UCI, 12, 208), (prm.DEC_UCI, 19, 214),
        (prm.DEC_UCI, 19, 215), (prm.DEC_UCI, 19, 8192), (prm.DEC_UCI, 20, 31),
        (prm.DEC_UCI, 20, 8192), (prm.DEC_UCI, 100, 111), (prm.DEC_UCI, 100, 253),
        (prm.DEC_UCI, 100, 254), (prm.DEC_UCI, 359, 1088), (prm.DEC_UCI, 360, 1088),
        (prm.DEC_UCI, 1012, 1087), (prm.DEC_UCI, 1013, 2100), (prm.DEC_UCI, 1706, 8192),
        (prm.DEC_UCI, 500, 600),
    ],
}
CORE_JOBS["l16"] = CORE_JOBS["smallcell"] + [(prm.DEC_UCI, 501, 1024)]

ENC_JOBS = {
    "handset": [
        (prm.ENC_UCI, 12, 21), (prm.ENC_UCI, 19, 300), (prm.ENC_UCI, 200, 700),
        (prm.ENC_UCI, 1012, 1087), (prm.ENC_UCI, 1706, 8192),
    ],
    "smallcell": [
        (prm.ENC_DCI, 12, 36), (prm.ENC_DCI, 140, 1728), (prm.ENC_DCI, 40, 147),
        (prm.ENC_PBCH, 32, 864),
    ],
}
ENC_JOBS["l16"] = ENC_JOBS["smallcell"]

# shortcut enables (Rate-0, Rate-1, repetition, SPC) for every core job
FLAG_SETS = list(itertools.product((0, 1), repeat=4))

# jobs with known bits, with a segmented UCI job of odd A in the uplink builds
KNOWN_JOBS = {
    "handset": [
        (prm.DEC_PBCH, 32, 864), (prm.DEC_DCI, 140, 864), (prm.DEC_DCI, 40, 147),
        (prm.DEC_DCI, 60, 432), (prm.DEC_DCI, 12, 36), (prm.DEC_DCI, 140, 164),
    ],
    "smallcell": [
        (prm.DEC_UCI, 100, 253), (prm.DEC_UCI, 500, 600), (prm.DEC_UCI, 19, 214),
        (prm.DEC_UCI, 12, 21), (prm.DEC_UCI, 1013, 2100), (prm.DEC_UCI, 361, 1088),
        (prm.DEC_UCI, 31, 64),
    ],
}
KNOWN_JOBS["l16"] = KNOWN_JOBS["smallcell"] + [(prm.DEC_UCI, 501, 1024)]

# the repetition node that a_0 of PBCH sits in at N = 512
PBCH_REP_NODE = 94

FLAGS_ALL = (1, 1, 1, 0)
FLAGS_SPC = (1, 1, 1, 1)
FLAGS_NONE = (0, 0, 0, 0)

# node types a known bit is placed in alone, and the enables that make them
SHORTCUT_KINDS = (
    ("repetition", con.NODE_REP, FLAGS_ALL),
    ("Rate-1", con.NODE_RATE1, FLAGS_ALL),
    ("SPC", con.NODE_SPC, FLAGS_SPC),
)


def hex_word(value):
    return format(value & ((1 << con.SLOT_WR_BITS) - 1), "048x")


def encoder_cycles(params):
    """Encoder compute time of the specification, section 3.8."""
    n_log2 = params["n_log2"]
    uplink = params["uplink"]
    crc_len = {prm.tables.CRC_24C: 24, prm.tables.CRC_11: 11, prm.tables.CRC_6: 6}[params["crc_type"]]
    rows = max(1, (1 << n_log2) // 64)
    stages = max(1, n_log2 - 5)
    if uplink:
        # channel interleaver: 16-row groups over the triangle columns, then a drain of 4
        side = 1
        while side * (side + 1) // 2 < params["e_seg"]:
            side += 1
        out_len = sum(-(-(side - column) // 16) for column in range(side)) + 4
    else:
        out_len = -(-params["e_seg"] // 64)
    segment = (1 + params["a_seg"] // 32 + params["a_seg"] % 32 + crc_len + (0 if uplink else 21)
               + rows + 1 + stages + 1 + out_len)
    return 3 + (2 * segment if params["segmented"] else segment)


def leaf_word(code, first):
    """Encoder leaf word, two bits per leaf from map entry first on."""
    word = 0
    for j in range(con.NODES_PER_WR):
        node = first + j
        if code.n_size <= node < 2 * code.n_size:
            word |= int(code.leaf[node - code.n_size]) << (2 * j)
    return word


def encoder_writes(code):
    """Leaf entries of the node map and the parameter word."""
    n_size = code.n_size
    writes = []
    if n_size >= con.NODES_PER_WR:
        for address in range(n_size // con.NODES_PER_WR, 2 * n_size // con.NODES_PER_WR):
            writes.append((0, address, leaf_word(code, address * con.NODES_PER_WR)))
    else:
        writes.append((0, 0, leaf_word(code, 0)))
    writes.append((2, 0, code.params_word()))
    return writes


def write_case(handle, index, target, slot, job, flags, writes, cycles, known=(), latency=None):
    job_type, a, e = job
    fields = [target, slot, job_type, a, e] + list(flags) + [format(word, "x") for word in known]
    lines = ["case {}".format(index), "req " + " ".join(str(field) for field in fields)]
    for mem, address, data in writes:
        lines.append("wr {} {} {}".format(mem, address, hex_word(data)))
    lines.append("cycles {}".format(cycles))
    if latency is not None:
        lines.append("latency {}".format(latency))
    lines.append("end")
    handle.write("\n".join(lines) + "\n")


# ----------------------------------------------------------------------------
# Known bits
# ----------------------------------------------------------------------------

def known_code(build, job, flags, mask, value):
    """Model code of segment 1 with descriptor words 10 and 11."""
    fork = prm.BUILDS[build]["fork"]
    known = prm.known_of_segment(prm.code_params(*job), mask, value, False, job[0])
    code = con.build(*job, tuple(bool(flag) for flag in flags), fork=fork, known_mask=known[0],
                     known_value=known[1])
    return code, known


def shortcut_of(code, leaf):
    """Largest shortcut node above a leaf, or None."""
    node = code.n_size + leaf
    found = None
    while node > 1:
        node //= 2
        if code.node[node] != con.NODE_ORD:
            found = node
    return found


def leaf_of_bit(code, crc_bit):
    return int(code.info_positions[list(code.crc_index).index(crc_bit)])


def alone_cases(build, job):
    """(name, flags, bit, node) for the first payload bit alone in each shortcut type."""
    cases = []
    for name, kind, flags in SHORTCUT_KINDS:
        plain, _ = known_code(build, job, flags, 0, 0)
        for bit in range(min(job[1], prm.KNOWN_W)):
            _, (mask, _) = known_code(build, job, flags, 1 << bit, 0)
            node = shortcut_of(plain, leaf_of_bit(plain, mask.bit_length() - 1))
            if node is not None and plain.node[node] == kind:
                cases.append((name, flags, bit, node))
                break
    return cases


def known_cases(build):
    """(job, flags, mask, value, note) of the directed known-bit cases."""
    cases = []
    for job in KNOWN_JOBS[build]:
        a = job[1]
        payload = (1 << min(a, prm.KNOWN_W)) - 1
        for name, flags, bit, node in alone_cases(build, job):
            if job[0] == prm.DEC_PBCH and name == "repetition" and (bit, node) != (0, PBCH_REP_NODE):
                sys.exit("PBCH: a_{} in repetition node {}, expected a_0 in node {}".format(bit, node,
                                                                                           PBCH_REP_NODE))
            for value in (0, 1 << bit):
                cases.append((job, flags, 1 << bit, value, "a_{} alone in {} node {}".format(bit, name, node)))
        for flags in FLAG_SETS:
            cases.append((job, flags, payload, 0x5A5AC3C3 & payload, "all payload bits"))
        for flags in (FLAGS_ALL, FLAGS_SPC, FLAGS_NONE):
            cases.append((job, flags, 1, 1, "a_0 = 1"))
            cases.append((job, flags, payload, payload, "all payload bits = 1"))
            if prm.code_params(*job)["filler"]:
                for value in (0, 1, 1 << 31, (1 << 31) | 1):
                    cases.append((job, flags, (1 << 31) | 1, value, "a_0 and a_31 after the filler bit"))
    return cases


def check_known(build, job, flags, mask, value, note, code):
    """Directed cases must hold what their note says, in the model."""
    plain, _ = known_code(build, job, flags, 0, 0)
    marked = [entry for entry in code.info_table if entry["known"]]
    wanted = bin(mask).count("1")
    if len(marked) != wanted:
        sys.exit("{} {}: {} entries marked for {} known bits".format(job, note, len(marked), wanted))
    for entry in marked:
        index = entry["payload_idx"] - prm.code_params(*job)["filler"]
        if not entry["payload"] or not (mask >> index) & 1 or entry["known_value"] != (value >> index) & 1:
            sys.exit("{} {}: entry of CRC input bit {} marked".format(job, note, entry["payload_idx"]))
    if "alone" in note:
        node = int(note.split()[-1])
        if code.node[node] != con.NODE_ORD:
            sys.exit("{} {}: node {} stays of type {}".format(job, note, node, code.node[node]))
    return plain.cycles


def read_times(path, build):
    """Construction times of release 1.5 on an idle unit, by job and enables."""
    times = {}
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) != 10:
            sys.exit("{}: cannot read line {!r}".format(path, line))
        if words[0] == build:
            times[tuple(int(word) for word in words[1:9])] = int(words[9])
    return times


def write_known(handle, build, cores):
    index = 0
    for job, flags, mask, value, note in known_cases(build):
        if not prm.fields_ok(*job, build=build, known_mask=mask):
            sys.exit("directed job {} with mask {:x} is not valid for the {} build".format(job, mask, build))
        code, known = known_code(build, job, flags, mask, value)
        plain_cycles = check_known(build, job, flags, mask, value, note, code)
        print("case {}: {} {} mask {:08x} value {:08x}, {}: D {} (zero mask {})".format(
            index, job, "".join(str(flag) for flag in flags), mask, value & mask, note, code.cycles, plain_cycles))
        write_case(handle, index, index % cores, (index // cores) % 2, job, flags, code.slot_writes(), code.cycles,
                   known)
        index += 1
    return index


def known_step_cycles(n_log2):
    """Construction time that a nonzero mask adds, one cycle per 64 leaves and five more."""
    return max(1, (1 << n_log2) // con.NODES_PER_WR) + 5


def time_of(times, key):
    if times is None:
        return None
    if key not in times:
        sys.exit("no construction time for target, job and enables {}".format(key))
    return times[key]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(CORE_JOBS), required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--known", action="store_true", help="directed cases with known payload bits")
    parser.add_argument("--times", help="construction times of release 1.5, checked on an idle unit")
    parser.add_argument("--known-step", action="store_true",
                        help="mark all payload bits of the core jobs, which adds the known step to their times")
    opts = parser.parse_args()

    folder = pathlib.Path(opts.out)
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / "construct.txt"
    fork = prm.BUILDS[opts.build]["fork"]
    cores = prm.BUILDS[opts.build]["cores"]
    times = read_times(opts.times, opts.build) if opts.times else None
    if opts.known_step and times is None:
        parser.error("--known-step checks construction times and needs --times")
    index = 0
    if opts.known:
        with open(path, "w") as handle:
            index = write_known(handle, opts.build, cores)
        print("{}: {} cases".format(path, index))
        return 0
    with open(path, "w") as handle:
        for job in CORE_JOBS[opts.build]:
            if not prm.fields_ok(*job, build=opts.build):
                sys.exit("directed job {} is not valid for the {} build".format(job, opts.build))
            for flags in FLAG_SETS:
                mask = (1 << min(job[1], prm.KNOWN_W)) - 1 if opts.known_step else 0
                code, known = known_code(opts.build, job, flags, mask, 0x5A5AC3C3)
                if len(code.info_table) != code.k:
                    sys.exit("job {}: {} table entries for K = {}".format(job, len(code.info_table), code.k))
                latency = time_of(times, (index % cores, *job, *flags))
                if latency is not None and mask:
                    latency += known_step_cycles(code.n_log2)
                write_case(handle, index, index % cores, (index // cores) % 2, job, flags, code.slot_writes(),
                           code.cycles, known if mask else (), latency)
                index += 1
        for job in ENC_JOBS[opts.build]:
            if not prm.fields_ok(*job, build=opts.build):
                sys.exit("directed job {} is not valid for the {} build".format(job, opts.build))
            code = con.build(*job, con.SHORTCUTS_ALL, fork=fork)
            write_case(handle, index, TGT_ENC, index % 2, job, (1, 1, 1, 1), encoder_writes(code),
                       encoder_cycles(code.params), latency=time_of(times, (TGT_ENC, *job, 1, 1, 1, 1)))
            index += 1
    print("{}: {} cases".format(path, index))
    return 0


if __name__ == "__main__":
    sys.exit(main())
