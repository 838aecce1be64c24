# ============================================================================
# bler.py : AWGN error-rate sweep, fixed point against floating point
# ============================================================================

import argparse
import json
import multiprocessing
import os
import sys
import time

import numpy as np

from . import construct as con
from . import encoder
from . import params as prm
from . import ratematch
from . import scl

# ----------------------------------------------------------------------------
# Codes of the sweep
# ----------------------------------------------------------------------------

CODES = {
    512:  (prm.DEC_DCI, 100, 512),
    1024: (prm.DEC_UCI, 501, 1024),
}

RNTI = 0x4A3B


def run_chunk(task):
    n_size, ebn0, seed, frames, scale, list_size, deadline = task
    job_type, a, e = CODES[n_size]
    params = prm.code_params(job_type, a, e)
    code = con.build(job_type, a, e, con.SHORTCUTS_ALL)
    rntis = (RNTI,) if job_type == prm.DEC_DCI else ()
    rng = np.random.default_rng(seed)
    esn0 = 10 ** ((ebn0 + 10 * np.log10(a / e)) / 10)
    sigma = np.sqrt(1 / (2 * esn0))
    counts = {"frames": 0, "fixed": 0, "float": 0, "seconds": 0.0}
    start = time.process_time()

    for _ in range(frames):
        if time.time() > deadline:
            break
        payload = rng.integers(0, 2, a)
        coded = encoder.encode(job_type, payload, e, RNTI)
        received = 1.0 - 2.0 * coded + sigma * rng.standard_normal(e)

        # fixed point: received samples scaled into signed bytes
        memory = np.clip(np.round(received * scale), -128, 127).astype(np.int64)
        y = ratematch.recover(memory, params["n_log2"], params["rm_mode"], params["uplink"], 0)
        result, _ = scl.decode_segment(code, y, list_size, rntis, scl.FIXED)
        counts["fixed"] += int(result["status"] != prm.ST_OK or not np.array_equal(result["payload"], payload))

        # floating point on the same frame, min-sum is scale free
        y = ratematch.recover_float(received, params["n_log2"], params["rm_mode"], params["uplink"])
        result, _ = scl.decode_segment(code, y, list_size, rntis, scl.FLOAT)
        counts["float"] += int(result["status"] != prm.ST_OK or not np.array_equal(result["payload"], payload))
        counts["frames"] += 1

    counts["seconds"] = time.process_time() - start
    return n_size, ebn0, counts


def crossing(points, key, target=0.01):
    """Eb/N0 where log BLER crosses the target, by linear interpolation."""
    ordered = sorted(points.items())
    for (x0, c0), (x1, c1) in zip(ordered, ordered[1:]):
        b0 = c0[key] / max(c0["frames"], 1)
        b1 = c1[key] / max(c1["frames"], 1)
        if b0 >= target > b1 and b0 > 0:
            if b1 == 0:
                return None
            t = (np.log10(b0) - np.log10(target)) / (np.log10(b0) - np.log10(b1))
            return x0 + t * (x1 - x0)
    return None


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m gwmodel.bler")
    parser.add_argument("--n", type=int, nargs="+", default=[512, 1024], choices=sorted(CODES))
    parser.add_argument("--ebn0", type=float, nargs="+", default=[1.0, 1.5, 2.0, 2.5, 3.0])
    parser.add_argument("--frames", type=int, default=2000, help="frames per point")
    parser.add_argument("--chunk", type=int, default=50)
    parser.add_argument("--scale", type=float, default=8.0, help="memory LLR per unit of received amplitude")
    parser.add_argument("--list", type=int, default=8)
    parser.add_argument("--processes", type=int, default=os.cpu_count())
    parser.add_argument("--minutes", type=float, default=5.0, help="wall-clock limit")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--json", default=None)
    opts = parser.parse_args(argv)

    deadline = time.time() + 60 * opts.minutes
    tasks = []
    for chunk in range(-(-opts.frames // opts.chunk)):
        for n_size in opts.n:
            for point, ebn0 in enumerate(opts.ebn0):
                seed = [opts.seed, n_size, point, chunk]
                tasks.append((n_size, ebn0, seed,
                              opts.chunk, opts.scale, opts.list, deadline))

    table = {n_size: {ebn0: {"frames": 0, "fixed": 0, "float": 0, "seconds": 0.0} for ebn0 in opts.ebn0}
             for n_size in opts.n}
    with multiprocessing.Pool(opts.processes) as pool:
        for n_size, ebn0, counts in pool.imap_unordered(run_chunk, tasks):
            for key, value in counts.items():
                table[n_size][ebn0][key] += value

    cpu = sum(c["seconds"] for points in table.values() for c in points.values())
    print("list size {}, scale {}, CPU {:.0f} s".format(opts.list, opts.scale, cpu))
    for n_size in opts.n:
        job_type, a, e = CODES[n_size]
        k = prm.code_params(job_type, a, e)["k"]
        print("N={} type {} A={} K={} E={}".format(n_size, job_type, a, k, e))
        print("  {:>6} {:>7} {:>7} {:>10} {:>7} {:>10}".format("Eb/N0", "frames", "fixed", "BLER", "float", "BLER"))
        for ebn0, c in sorted(table[n_size].items()):
            frames = max(c["frames"], 1)
            print("  {:6.2f} {:7d} {:7d} {:10.2e} {:7d} {:10.2e}".format(
                ebn0, c["frames"], c["fixed"], c["fixed"] / frames, c["float"], c["float"] / frames))
        fixed_at = crossing(table[n_size], "fixed")
        float_at = crossing(table[n_size], "float")
        if fixed_at is None or float_at is None:
            print("  1% BLER not bracketed by the points run")
        else:
            print("  1% BLER at {:.2f} dB fixed, {:.2f} dB float, gap {:.2f} dB".format(
                fixed_at, float_at, fixed_at - float_at))
    if opts.json:
        with open(opts.json, "w") as handle:
            json.dump({str(n): {str(x): c for x, c in points.items()} for n, points in table.items()}, handle,
                      indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
