#!/usr/bin/env python3
# ============================================================================
# sort_cases.py : sorter cases from the model's candidate order
# ============================================================================

import argparse
import pathlib
import random
import types

import numpy as np

from gwmodel import params as gwparams
from gwmodel import scl

PM_MAX = 4095


# ----------------------------------------------------------------------------
# Model fork on given candidates
# ----------------------------------------------------------------------------

def model_order(list_size, infinite, metric):
    """Candidate index of each surviving slot, by the model's fork."""
    # A fork reads no code field, so a one-bit stand-in code is enough.
    decoder = scl.ListDecoder(types.SimpleNamespace(n_size=1), list_size)
    decoder.inf = np.array(infinite, dtype=bool)
    # With every slot metric at zero, the penalties are the candidate metrics.
    pen0 = np.array(metric[0::2], dtype=np.int64)
    pen1 = np.array(metric[1::2], dtype=np.int64)
    parent, bit = decoder.fork(pen0, pen1)
    return [int(2 * p + b) for p, b in zip(parent, bit)]


# ----------------------------------------------------------------------------
# Case drawing
# ----------------------------------------------------------------------------

def draw_metric(rng, style, common):
    if style == "narrow":
        return rng.randint(0, 3)
    if style == "edge":
        return rng.randint(PM_MAX - 3, PM_MAX)
    if style == "equal":
        return common
    if style == "split":
        return PM_MAX if rng.random() < 0.5 else rng.randint(0, 1)
    return rng.randint(0, PM_MAX)


def draw_case(rng, list_size):
    style = rng.choice(["narrow", "edge", "equal", "split", "wide", "wide"])
    common = rng.randint(0, PM_MAX)
    live = rng.randint(1, list_size)
    infinite = []
    for slot in range(list_size):
        if rng.random() < 0.15:
            # any mix now and then, slot 0 stays finite as in the path manager
            infinite.append(slot != 0 and rng.random() < 0.5)
        else:
            infinite.append(slot >= live)
    metric = [draw_metric(rng, style, common) for _ in range(2 * list_size)]
    return infinite, metric


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="l16")
    parser.add_argument("--list-sizes", default="", help="comma-separated, every legal size if empty")
    parser.add_argument("--count", type=int, default=2000, help="cases per list size")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    list_max = gwparams.BUILDS[opts.build]["list_max"]
    if opts.list_sizes:
        sizes = [int(text) for text in opts.list_sizes.split(",")]
    else:
        sizes = list(range(1, list_max + 1))
    for size in sizes:
        if not 1 <= size <= list_max:
            raise SystemExit(f"sort_cases: list size {size} is not legal in the {opts.build} build")

    rng = random.Random(opts.seed)
    lines = []
    for size in sizes:
        for _ in range(opts.count):
            infinite, metric = draw_case(rng, size)
            order = model_order(size, infinite, metric)
            words = [str(size)]
            words += [str(int(flag)) for flag in infinite]
            words += [str(value) for value in metric]
            words += [str(index) for index in order]
            lines.append(" ".join(words))

    out = pathlib.Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "sort.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    print(f"sort_cases: {len(lines)} cases, list sizes {sizes}")


if __name__ == "__main__":
    main()
