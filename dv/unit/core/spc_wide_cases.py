#!/usr/bin/env python3
# ============================================================================
# spc_wide_cases.py : 64-leaf SPC node cases for tb_core
# ============================================================================

import argparse
import pathlib
import sys

import numpy as np

from gwmodel import cases
from gwmodel import construct as con
from gwmodel import params as prm
from gwmodel import scl
from gwmodel import tables

# shortcut enables (Rate-0, Rate-1, repetition, SPC)
ALL_ON = (True, True, True, True)
FULL_TREE = (False, False, False, False)

NODE_LEAVES = 64
N_LOG2 = 7

# least reliable position of the node, both halves and both ends
POSITIONS = (0, 17, 31, 32, 40, 63)

# equal smallest magnitudes, the lower position is p
TIES = ((5, 37), (33, 60), (31, 32))


def node_code(build, flags):
    """Code of N = 128 whose node 2 (leaves 0 to 63) has the SPC form.

    Leaf 0 is frozen and leaves 1 to 63 carry information. The other
    information leaves are the most reliable positions from 64 on. The job
    type and A of each build give no PC bits, so the node is a shortcut.
    """
    job_type, a = (prm.DEC_DCI, 60) if build == "handset" else (prm.DEC_UCI, 60)
    n_size = 1 << N_LOG2
    params = prm.code_params(job_type, a, n_size)
    if params["n_log2"] != N_LOG2 or params["n_pc"] != 0:
        sys.exit("A = {} does not give N = {} without PC bits".format(a, n_size))
    usable = [index for index in tables.reliability(n_size) if index >= NODE_LEAVES]
    leaf = np.full(n_size, con.LEAF_FROZEN, dtype=np.int64)
    leaf[usable[len(usable) - (params["k"] - (NODE_LEAVES - 1)):]] = con.LEAF_INFO
    leaf[1:NODE_LEAVES] = con.LEAF_INFO
    code = con.Code(job_type, a, n_size, flags, leaf, cases.BUILDS[build]["lanes"], cases.BUILDS[build]["fork"])
    if flags[3] and code.node[2] != con.NODE_SPC:
        sys.exit("node 2 is not an SPC shortcut")
    return code


def node_alpha(rng, positions, odd):
    """Node LLRs with the smallest magnitude at the given positions and the chosen parity."""
    low = int(rng.integers(1, 9))
    magnitude = rng.integers(low + 1, 32, NODE_LEAVES)
    magnitude[list(positions)] = low
    sign = np.where(rng.random(NODE_LEAVES) < 0.4, -1, 1)
    alpha = sign * magnitude
    if (int((alpha < 0).sum()) % 2 == 1) != odd:
        other = next(index for index in range(NODE_LEAVES) if index not in positions)
        alpha[other] = -alpha[other]
    return alpha


def wide_jobs(build, rng, list_sizes):
    """Each alpha enters node 2 unchanged.

    The root F of y_i and y_(i + 64) is alpha_i when y_i = alpha_i and
    y_(i + 64) = abs(alpha_i).
    """
    vectors = [((p,), odd) for p in POSITIONS for odd in (True, False)]
    vectors += [(pair, True) for pair in TIES]
    rntis = (0x0001,) if build == "handset" else ()
    jobs = []
    for index, (positions, odd) in enumerate(vectors):
        alpha = node_alpha(rng, positions, odd)
        y = np.concatenate([alpha, np.abs(alpha)])
        list_size = list_sizes[index % len(list_sizes)]
        for flags in (ALL_ON, FULL_TREE):
            code = node_code(build, flags)
            result, _ = scl.decode_segment(code, y, list_size, rntis, scl.FIXED)
            jobs.append({"code": code, "list": list_size, "rntis": rntis, "y": y, "result": result})
    return jobs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=("handset", "smallcell", "l16"), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list-sizes", default="", help="list sizes in turn, the build's own by default")
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    rng = np.random.default_rng(opts.seed)
    if opts.list_sizes:
        list_sizes = [int(value) for value in opts.list_sizes.split(",")]
    else:
        list_sizes = cases.BUILDS[opts.build]["list_sizes"]
    jobs = wide_jobs(opts.build, rng, list_sizes)

    folder = pathlib.Path(opts.out)
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / "core.txt"
    with open(path, "w") as handle:
        for index, job in enumerate(jobs):
            cases.write_core(handle, index, job, rng)
    print("{}: {} cases".format(path, len(jobs)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
