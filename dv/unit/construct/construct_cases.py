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


def write_case(handle, index, target, slot, job, flags, writes, cycles):
    job_type, a, e = job
    lines = ["case {}".format(index),
             "req {} {} {} {} {} {} {} {} {}".format(target, slot, job_type, a, e, *flags)]
    for mem, address, data in writes:
        lines.append("wr {} {} {}".format(mem, address, hex_word(data)))
    lines.append("cycles {}".format(cycles))
    lines.append("end")
    handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(CORE_JOBS), required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    folder = pathlib.Path(opts.out)
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / "construct.txt"
    fork = prm.BUILDS[opts.build]["fork"]
    cores = prm.BUILDS[opts.build]["cores"]
    index = 0
    with open(path, "w") as handle:
        for job in CORE_JOBS[opts.build]:
            if not prm.fields_ok(*job, build=opts.build):
                sys.exit("directed job {} is not valid for the {} build".format(job, opts.build))
            for flags in FLAG_SETS:
                code = con.build(*job, tuple(bool(flag) for flag in flags), fork=fork)
                if len(code.info_table) != code.k:
                    sys.exit("job {}: {} table entries for K = {}".format(job, len(code.info_table), code.k))
                write_case(handle, index, index % cores, (index // cores) % 2, job, flags, code.slot_writes(),
                           code.cycles)
                index += 1
        for job in ENC_JOBS[opts.build]:
            if not prm.fields_ok(*job, build=opts.build):
                sys.exit("directed job {} is not valid for the {} build".format(job, opts.build))
            code = con.build(*job, con.SHORTCUTS_ALL, fork=fork)
            write_case(handle, index, TGT_ENC, index % 2, job, (1, 1, 1, 1), encoder_writes(code),
                       encoder_cycles(code.params))
            index += 1
    print("{}: {} cases".format(path, index))
    return 0


if __name__ == "__main__":
    sys.exit(main())
