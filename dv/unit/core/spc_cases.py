#!/usr/bin/env python3
# ============================================================================
# spc_cases.py : directed SPC node cases for tb_core
# ============================================================================

import argparse
import pathlib
import sys

import numpy as np

from gwmodel import cases
from gwmodel import construct as con
from gwmodel import decoder
from gwmodel import encoder
from gwmodel import params as prm
from gwmodel import scl
from gwmodel import tables

# shortcut enables (Rate-0, Rate-1, repetition, SPC)
ALL_ON = (True, True, True, True)
SPC_ONLY = (False, False, False, True)
FULL_TREE = (False, False, False, False)

# node LLRs of a four-leaf SPC node and the list size of design review SR-SPC-2
REVIEW_VECTORS = [
    ((1, 3, 4, -2), 1),
    ((1, 5, 6, 2), 2),
    ((1, 2, 3, 5), 4),
    ((1, 3, 4, -2), 11),
    ((1, 2, 3, 5), 16),
]


def review_jobs(build):
    """Leaves 0 to 3 form the SPC node N/4, entered with the review alphas.

    Leaf 0 is frozen and leaves 1 to 3 carry information, the remaining
    information leaves are the most reliable positions from 4 on. Every
    y_i with i mod 4 = r holds abs(alpha_r), except y_r, which holds alpha_r,
    so the F operations down to node N/4 leave exactly alpha there.
    """
    job_type, a, n_log2 = (prm.DEC_DCI, 12, 6) if build == "handset" else (prm.DEC_UCI, 20, 6)
    n_size = 1 << n_log2
    params = prm.code_params(job_type, a, n_size)
    usable = [index for index in tables.reliability(n_size) if index >= 4]
    leaf = np.full(n_size, con.LEAF_FROZEN, dtype=np.int64)
    leaf[usable[len(usable) - (params["k"] - 3):]] = con.LEAF_INFO
    leaf[1:4] = con.LEAF_INFO
    rntis = (0x0001,) if job_type == prm.DEC_DCI else ()
    lanes = cases.BUILDS[build]["lanes"]
    fork = cases.BUILDS[build]["fork"]
    list_max = cases.BUILDS[build]["list_max"]

    jobs = []
    for alpha, list_size in REVIEW_VECTORS:
        if list_size > list_max:
            continue
        y = np.array([abs(alpha[i % 4]) for i in range(n_size)], dtype=np.int64)
        y[:4] = alpha
        results = []
        for flags in (ALL_ON, SPC_ONLY, FULL_TREE):
            code = con.Code(job_type, a, n_size, flags, leaf, lanes, fork)
            if flags != FULL_TREE and code.node[n_size // 4] != con.NODE_SPC:
                sys.exit("node {} is not an SPC shortcut".format(n_size // 4))
            result, _ = scl.decode_segment(code, y, list_size, rntis, scl.FIXED)
            results.append(result)
            jobs.append({"code": code, "list": list_size, "rntis": rntis, "y": y, "result": result})
        for result in results[1:]:
            if result["metric"] != results[0]["metric"] or list(result["payload"]) != list(results[0]["payload"]):
                sys.exit("alpha {}: the walks differ in the model".format(alpha))
    return jobs


def dci_jobs(rng, count):
    """DCI with A = 140 and E = 864 (N = 512, K = 164), design review SR-SPC-1."""
    job_type, a, e = prm.DEC_DCI, 140, 864
    params = prm.code_params(job_type, a, e)
    jobs = []
    for index in range(count):
        rnti = int(rng.integers(0, 1 << 16))
        payload = rng.integers(0, 2, a)
        coded = encoder.encode(job_type, payload, e, rnti)
        snr_db = 10 * np.log10(params["k"] / e) + rng.uniform(0.5, 3.0)
        memory = cases.channel_memory(rng, coded, snr_db, 2.0)
        y = decoder.recover_segment(params, memory, 0)
        for flags in (ALL_ON, FULL_TREE):
            code = con.build(job_type, a, e, flags)
            if len(code.info_table) != params["k"]:
                sys.exit("{} information entries for K = {}".format(len(code.info_table), params["k"]))
            result, _ = scl.decode_segment(code, y, 8, (rnti,), scl.FIXED)
            jobs.append({"code": code, "list": 8, "rntis": (rnti,), "y": y, "result": result})
    return jobs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(cases.BUILDS), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dci", type=int, default=0)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    rng = np.random.default_rng(opts.seed)
    jobs = review_jobs(opts.build)
    if opts.dci:
        jobs += dci_jobs(rng, opts.dci)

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
