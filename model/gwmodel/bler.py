# ============================================================================
# bler.py : AWGN error-rate sweep, fixed point against floating point
# ============================================================================

import argparse
import json
import multiprocessing
import pathlib
import sys
import time

import numpy as np

from . import construct as con
from . import encoder
from . import params as prm
from . import ratematch
from . import scl
from . import tables

# ----------------------------------------------------------------------------
# Codes, decoders and the demodulator rule
# ----------------------------------------------------------------------------

# by name, the two codes of the release 1.5 sweep by N
CODES = {
    "512":  (prm.DEC_DCI, 100, 512),
    "1024": (prm.DEC_UCI, 501, 1024),
    "pbch": (prm.DEC_PBCH, 32, 864),
}

RNTI = 0x4A3B

# codes of the false-pass measurement on noise-only input, one per CRC
NOISE_CODES = {
    "crc6":  (prm.DEC_UCI, 12, 256),
    "crc11": (prm.DEC_UCI, 501, 1024),
    "crc24": (prm.DEC_DCI, 100, 512),
}

# scale s of the demodulator rule in the interface specification
LLR_SCALE = 4.0

DECODERS = ("fixed", "float", "exact", "adaptive", "zero_mask")

REFERENCE = {
    "fixed": "fixed point as specified (6-bit channel, 8-bit internal, 12-bit metric), "
             "node shortcuts on",
    "float": "CA-SCL, L = {list}, min-sum F, exact G, hardware-friendly path metric, float64 LLRs, "
             "node shortcuts on, same CRC, selection, list and tie rule",
    "exact": "CA-SCL, L = {list}, exact F = 2 atanh(tanh(a/2) tanh(b/2)), exact G, "
             "path metric ln(1 + exp(-(1 - 2u) alpha)), float64 LLRs, full-tree walk, "
             "same CRC, selection, list and tie rule",
    "adaptive": "fixed point as specified, node shortcuts on, attempts at list sizes {attempts} "
                "stopping at the first passing attempt",
    "zero_mask": "fixed point as specified, node shortcuts on, no known bits",
}

# per noise code with known bits: passes without them, those whose known fields match,
# passes with them, those with a zero mismatch count
NOISE_KNOWN = ("host_check", "known", "screened")

# per adaptive point: attempts decoded, and frames that ended early with a wrong payload
ADAPTIVE = ("attempts", "false_pass")

# per fixed-point key: frames with a saturated live path metric, events, largest metric
SATURATION = ("sat_frames", "sat_events", "peak")


def demodulate(received, sigma, scale):
    """Memory LLRs of BPSK samples, round(s 2y / sigma^2) saturated to a byte."""
    llr = 2.0 * received / (sigma * sigma)
    return np.clip(np.round(scale * llr), -128, 127).astype(np.int64)


def code_seed(name):
    """Seed word of a code, N for the codes of release 1.5."""
    return int(name) if name.isdigit() else sum(map(ord, name))


def known_code(job_type, a, e, shortcuts, bits, value):
    """Code with payload bits a_0 .. a_(bits-1) known at the given values."""
    mask = (1 << bits) - 1
    params = prm.code_params(job_type, a, e)
    mask33, value33 = prm.known_of_segment(params, mask, value & mask, False)
    return con.build(job_type, a, e, shortcuts, known_mask=mask33, known_value=value33)


def known_value(rng, bits):
    """Random values of a_0 .. a_(bits-1), bit i for a_i, and the same as a bit array."""
    array = rng.integers(0, 2, bits)
    return sum(int(bit) << index for index, bit in enumerate(array)), array


def noise_sigma(ebn0, a, e):
    esn0 = 10 ** ((ebn0 + 10 * np.log10(a / e)) / 10)
    return np.sqrt(1 / (2 * esn0))


# ----------------------------------------------------------------------------
# One chunk of frames
# ----------------------------------------------------------------------------

def frame_failed(result, payload):
    return int(result["status"] != prm.ST_OK or not np.array_equal(result["payload"], payload))


def run_chunk(task):
    code_name, ebn0, seed, frames, scales, llr_shift, list_size, decoders, spc, first_list, known_bits = task
    job_type, a, e = CODES[code_name]
    params = prm.code_params(job_type, a, e)
    shortcuts = con.SHORTCUTS_SPC if spc else con.SHORTCUTS_ALL
    rntis = (RNTI,) if job_type == prm.DEC_DCI else ()
    rng = np.random.default_rng(seed)
    sigma = noise_sigma(ebn0, a, e)

    # known bits share their values over the chunk, so one code serves the batch
    value, value_bits = known_value(rng, known_bits) if known_bits else (0, None)
    shortcut_code = known_code(job_type, a, e, shortcuts, known_bits, value)
    full_code = known_code(job_type, a, e, con.SHORTCUTS_NONE, known_bits, value)
    counts = {"frames": 0, "seconds": 0.0}
    for name in decoders:
        if name == "fixed":
            counts.update({"fixed@{:g}".format(scale): 0 for scale in scales})
        else:
            counts[name] = 0
    if "adaptive" in decoders:
        counts.update({"adaptive:" + name: 0 for name in ADAPTIVE})
    start = time.process_time()

    # frames drawn in the order of a frame-by-frame run
    payloads = []
    samples = []
    for _ in range(frames):
        payload = rng.integers(0, 2, a)
        if known_bits:
            payload[:known_bits] = value_bits
        coded = encoder.encode(job_type, payload, e, RNTI)
        payloads.append(payload)
        samples.append(1.0 - 2.0 * coded + sigma * rng.standard_normal(e))

    def failures(code, ys, widths, key=None, keep=None):
        results = scl.decode_batch(code, np.array(ys), list_size, rntis, widths)
        if keep is not None:
            keep.extend(results)
        if key is not None:
            saturations = [result["saturations"] for result in results]
            counts[key + ":sat_frames"] = sum(1 for value in saturations if value)
            counts[key + ":sat_events"] = int(sum(saturations))
            counts[key + ":peak"] = int(max(result["peak_metric"] for result in results))
        return sum(frame_failed(result, payload) for result, payload in zip(results, payloads))

    # the adaptive decoder takes the first scale and the fixed-point results at L for its last attempt
    fixed_ys = []
    fixed_results = []
    if "fixed" in decoders or "adaptive" in decoders:
        for index, scale in enumerate(scales):
            ys = [ratematch.recover(demodulate(received, sigma, scale), params["n_log2"], params["rm_mode"],
                                    params["uplink"], llr_shift) for received in samples]
            if index == 0:
                fixed_ys = ys
            if "fixed" not in decoders:
                break
            key = "fixed@{:g}".format(scale)
            counts[key] += failures(shortcut_code, ys, scl.FIXED, key, fixed_results if index == 0 else None)
            if index == 0 and "zero_mask" in decoders:
                counts["zero_mask"] += failures(con.build(job_type, a, e, shortcuts), ys, scl.FIXED)

    if "adaptive" in decoders:
        final = [None] * frames
        waiting = list(range(frames))
        for size in prm.attempt_lists(first_list, list_size):
            if not waiting:
                break
            if size == list_size and fixed_results:
                results = [fixed_results[index] for index in waiting]
            else:
                results = scl.decode_batch(shortcut_code, np.array([fixed_ys[index] for index in waiting]),
                                           size, rntis, scl.FIXED)
            counts["adaptive:attempts"] += len(waiting)
            for index, result in zip(waiting, results):
                final[index] = result
            waiting = [index for index, result in zip(waiting, results) if result["status"] != prm.ST_OK]
        for result, payload in zip(final, payloads):
            failed = frame_failed(result, payload)
            counts["adaptive"] += failed
            counts["adaptive:false_pass"] += int(failed and result["status"] == prm.ST_OK)

    ys = [ratematch.recover_float(2.0 * received / (sigma * sigma), params["n_log2"], params["rm_mode"],
                                  params["uplink"]) for received in samples]
    if "float" in decoders:
        counts["float"] += failures(shortcut_code, ys, scl.FLOAT)
    if "exact" in decoders:
        counts["exact"] += failures(full_code, ys, scl.FLOAT_LLR)
    counts["frames"] += frames

    counts["seconds"] = time.process_time() - start
    return code_name, ebn0, counts


# ----------------------------------------------------------------------------
# False passes on noise-only input
# ----------------------------------------------------------------------------

def noise_chunk(task):
    """Frames of Gaussian noise without a codeword, passes of the fixed list and adaptive decoders."""
    name, ebn0, seed, frames, list_size, first_list, known_bits = task
    job_type, a, e = NOISE_CODES[name]
    params = prm.code_params(job_type, a, e)
    code = con.build(job_type, a, e, con.SHORTCUTS_ALL)
    rntis = (RNTI,) if job_type == prm.DEC_DCI else ()
    rng = np.random.default_rng(seed)
    sigma = noise_sigma(ebn0, a, e)
    start = time.process_time()

    ys = np.array([ratematch.recover(demodulate(sigma * rng.standard_normal(e), sigma, LLR_SCALE), params["n_log2"],
                                     params["rm_mode"], params["uplink"], 0) for _ in range(frames)])
    counts = {"frames": frames, "fixed": 0}
    if first_list:
        counts.update(adaptive=0, attempts=0)
        waiting = list(range(frames))
        for size in prm.attempt_lists(first_list, list_size):
            results = scl.decode_batch(code, ys[waiting], size, rntis, scl.FIXED)
            passed = [result["status"] == prm.ST_OK for result in results]
            counts["attempts"] += len(waiting)
            counts["adaptive"] += sum(passed)
            waiting = [index for index, flag in zip(waiting, passed) if not flag]
            if not waiting:
                break
    results = scl.decode_batch(code, ys, list_size, rntis, scl.FIXED)
    counts["fixed"] = sum(result["status"] == prm.ST_OK for result in results)

    # the host's expected values of a_0 .. a_(k-1), drawn after the noise
    if known_bits:
        value, value_bits = known_value(rng, known_bits)
        counts["host_check"] = sum(result["status"] == prm.ST_OK
                                   and np.array_equal(result["payload"][:known_bits], value_bits)
                                   for result in results)
        forced = scl.decode_batch(known_code(job_type, a, e, con.SHORTCUTS_ALL, known_bits, value), ys,
                                  list_size, rntis, scl.FIXED)
        counts["known"] = sum(result["status"] == prm.ST_OK for result in forced)
        counts["screened"] = sum(result["status"] == prm.ST_OK and result["mismatches"] == 0 for result in forced)
        counts["mismatch_passes"] = [sum(result["status"] == prm.ST_OK and result["mismatches"] == count
                                         for result in forced) for count in range(known_bits + 1)]
    counts["seconds"] = time.process_time() - start
    return name, counts


def noise_bounds(name, list_size, first_list):
    """Union bound and independent-syndrome estimate, fixed list and adaptive."""
    job_type, a, e = NOISE_CODES[name]
    bits = tables.crc_length(prm.code_params(job_type, a, e)["crc_type"])
    checked = {"fixed": list_size, "adaptive": sum(prm.attempt_lists(first_list, list_size))}
    return {key: {"slots": slots, "union": slots * 2.0 ** -bits, "estimate": 1 - (1 - 2.0 ** -bits) ** slots}
            for key, slots in checked.items()}, bits


def noise_run(opts):
    table = {name: {"frames": 0, "seconds": 0.0} for name in opts.noise}
    tasks = []
    for name in opts.noise:
        for index in range(-(-opts.noise_frames // opts.chunk)):
            tasks.append((name, opts.noise_ebn0, [opts.seed, 7, sum(map(ord, name)), index], opts.chunk,
                          opts.list, opts.first_list, opts.known))
    with multiprocessing.Pool(opts.processes) as pool:
        for name, counts in pool.imap_unordered(noise_chunk, tasks):
            for key, value in counts.items():
                if isinstance(value, list):
                    table[name][key] = [total + part for total, part in
                                        zip(table[name].get(key, [0] * len(value)), value)]
                else:
                    table[name][key] = table[name].get(key, 0) + value
    summary = {}
    for name, counts in table.items():
        bounds, bits = noise_bounds(name, opts.list, opts.first_list)
        job_type, a, e = NOISE_CODES[name]
        summary[name] = dict(counts, crc_bits=bits, job_type=job_type, a=a, e=e, bounds=bounds)
    return summary


def noise_report(noise, ebn0):
    print("false passes on noise-only input at the noise level of Eb/N0 {:g} dB".format(ebn0))
    for name, entry in noise.items():
        print("  {} job type {} A={} E={}, {} frames{}".format(
            name, entry["job_type"], entry["a"], entry["e"], entry["frames"],
            ", {:.3f} attempts per frame".format(entry["attempts"] / max(entry["frames"], 1))
            if "attempts" in entry else ""))
        for key in ("fixed", "adaptive"):
            if key not in entry:
                continue
            bound = entry["bounds"][key]
            print("    {:8} {:6d} passes, rate {:.2e}, {:2d} slots checked, M 2^-{} = {:.2e}, "
                  "1 - (1 - 2^-{})^M = {:.2e}".format(
                      key, entry[key], entry[key] / max(entry["frames"], 1), bound["slots"], entry["crc_bits"],
                      bound["union"], entry["crc_bits"], bound["estimate"]))
        for key in NOISE_KNOWN:
            if key in entry:
                print("    {:10} {:6d} passes, rate {:.2e}".format(key, entry[key], entry[key] / max(entry["frames"], 1)))
        if "mismatch_passes" in entry:
            print("    passes with known bits by mismatch count: " + " ".join(
                "{}:{}".format(count, passes) for count, passes in enumerate(entry["mismatch_passes"]) if passes))


# ----------------------------------------------------------------------------
# Interpolation of the 1 % crossing
# ----------------------------------------------------------------------------

def frames_of(counts, key):
    return counts["exact_frames"] if key == "exact" else counts["frames"]


def crossing(points, key, target=0.01):
    """Eb/N0 where log BLER crosses the target, linear between the bracketing points.

    Returns the crossing (None when not bracketed) and the two points as
    (Eb/N0, errors, frames).
    """
    ordered = sorted((ebn0, c) for ebn0, c in points.items() if frames_of(c, key))
    for (x0, c0), (x1, c1) in zip(ordered, ordered[1:]):
        b0 = c0[key] / frames_of(c0, key)
        b1 = c1[key] / frames_of(c1, key)
        if b0 >= target > b1 and b0 > 0:
            bracket = [(x0, c0[key], frames_of(c0, key)), (x1, c1[key], frames_of(c1, key))]
            if b1 == 0:
                return None, bracket
            t = (np.log10(b0) - np.log10(target)) / (np.log10(b0) - np.log10(b1))
            return x0 + t * (x1 - x0), bracket
    return None, []


# ----------------------------------------------------------------------------
# Sweep driver
# ----------------------------------------------------------------------------

def point_done(counts, keys, min_errors, max_frames):
    if counts["frames"] >= max_frames:
        return True
    return all(counts[key] >= min_errors for key in keys)


def sweep_points(opts):
    """Eb/N0 points per code, --points N:x,y,.. overrides --ebn0 for that N."""
    points = {code_name: list(opts.ebn0) for code_name in opts.n}
    for item in opts.points or ():
        n_text, _, values = item.partition(":")
        if n_text in points:
            points[n_text] = [float(value) for value in values.split(",")]
    return points


def sweep(opts):
    fixed_keys = ["fixed@{:g}".format(scale) for scale in opts.scale]
    other_keys = [name for name in opts.decoders if name != "fixed"]
    keys = (fixed_keys if "fixed" in opts.decoders else []) + other_keys
    stop_keys = [key for key in keys if key != "exact" or opts.exact_frames >= opts.max_frames] or keys
    table = {}
    issued = {}
    for code_name, points in sweep_points(opts).items():
        table[code_name] = {}
        for ebn0 in points:
            table[code_name][ebn0] = dict({"frames": 0, "seconds": 0.0, "exact_frames": 0}, **{key: 0 for key in keys})
            issued[(code_name, ebn0)] = 0
    deadline = time.time() + 60 * opts.minutes
    pending = []

    def next_task():
        best = None
        order = sorted(issued.items(), key=lambda item: (opts.n.index(item[0][0]), item[0][1]))
        for (code_name, ebn0), chunks in order:
            counts = table[code_name][ebn0]
            if point_done(counts, stop_keys, opts.min_errors, opts.max_frames):
                continue
            if chunks * opts.chunk >= opts.max_frames:
                continue
            # at most two rounds of chunks in flight per point
            if chunks * opts.chunk > counts["frames"] + 2 * opts.processes * opts.chunk:
                continue
            if best is None or chunks < issued[best]:
                best = (code_name, ebn0)
        if best is None:
            return None
        code_name, ebn0 = best
        seed = [opts.seed, code_seed(code_name), int(round(ebn0 * 1000)), issued[best]]
        decoders = [name for name in opts.decoders
                    if name != "exact" or issued[best] * opts.chunk < opts.exact_frames]
        issued[best] += 1
        return (code_name, ebn0, seed, opts.chunk, tuple(opts.scale), opts.llr_shift, opts.list,
                tuple(decoders), opts.spc, opts.first_list, opts.known)

    with multiprocessing.Pool(opts.processes) as pool:
        while True:
            while time.time() < deadline and len(pending) < 2 * opts.processes:
                task = next_task()
                if task is None:
                    break
                pending.append(pool.apply_async(run_chunk, (task,)))
            if not pending:
                break
            ready = [job for job in pending if job.ready()]
            if not ready:
                time.sleep(0.2)
                continue
            for job in ready:
                pending.remove(job)
                code_name, ebn0, counts = job.get()
                if "exact" in counts:
                    counts["exact_frames"] = counts["frames"]
                for key, value in counts.items():
                    if key.endswith(":peak"):
                        table[code_name][ebn0][key] = max(table[code_name][ebn0].get(key, 0), value)
                    else:
                        table[code_name][ebn0][key] = table[code_name][ebn0].get(key, 0) + value
            if opts.out:
                write_summary(opts, table, keys, partial=True)
    return table, keys


def summarize(opts, table, keys):
    summary = {
        "command": "python3 -m gwmodel.bler " + " ".join(opts.argv),
        "list_size": opts.list,
        "llr_rule": "memory LLR = round(s * 2y / sigma^2) saturated to -128..127, s = {}, LLR shift {}".format(
            ",".join("{:g}".format(s) for s in opts.scale), opts.llr_shift),
        "decoders": {name: REFERENCE[name].format(list=opts.list, attempts=attempt_text(opts))
                     for name in opts.decoders},
        "first_list": opts.first_list,
        "known_bits": opts.known,
        "spc_shortcut": bool(opts.spc),
        "target_db": 0.25,
        "min_errors": opts.min_errors,
        "codes": {},
    }
    for code_name in opts.n:
        job_type, a, e = CODES[code_name]
        k = prm.code_params(job_type, a, e)["k"]
        points = table[code_name]
        entry = {
            "job_type": job_type, "a": a, "k": k, "e": e,
            "points": {"{:.3f}".format(x): c for x, c in sorted(points.items())},
            "crossing_db": {},
            "bracket": {},
            "min_errors_met": {},
        }
        for key in keys:
            value, bracket = crossing(points, key)
            entry["crossing_db"][key] = value
            entry["bracket"][key] = bracket
            entry["min_errors_met"][key] = bool(bracket) and all(errors >= opts.min_errors
                                                                for _, errors, _ in bracket)
        gaps = {}
        for key in keys:
            if key.startswith("fixed@") or key == "adaptive":
                for reference in ("float", "exact"):
                    here, there = entry["crossing_db"][key], entry["crossing_db"].get(reference)
                    if reference in keys and here is not None and there is not None:
                        gaps["{} - {}".format(key, reference)] = here - there
        fixed_key = next((key for key in keys if key.startswith("fixed@")), None)
        if "adaptive" in keys and fixed_key:
            here, there = entry["crossing_db"]["adaptive"], entry["crossing_db"][fixed_key]
            if here is not None and there is not None:
                gaps["adaptive - {}".format(fixed_key)] = here - there
        if "zero_mask" in keys and fixed_key:
            here, there = entry["crossing_db"]["zero_mask"], entry["crossing_db"][fixed_key]
            if here is not None and there is not None:
                gaps["zero_mask - {}".format(fixed_key)] = here - there
        if "adaptive" in keys:
            entry["mean_attempts"] = {ebn0: c.get("adaptive:attempts", 0) / max(c["frames"], 1)
                                      for ebn0, c in entry["points"].items()}
        if "float" in keys and "exact" in keys:
            here, there = entry["crossing_db"]["float"], entry["crossing_db"]["exact"]
            if here is not None and there is not None:
                gaps["float - exact"] = here - there
        entry["gap_db"] = gaps
        summary["codes"][str(code_name)] = entry
    return summary


def attempt_text(opts):
    if not opts.first_list:
        return "-"
    return ", ".join(str(size) for size in prm.attempt_lists(opts.first_list, opts.list))


def write_summary(opts, table, keys, partial=False):
    summary = summarize(opts, table, keys)
    summary["partial"] = partial
    path = pathlib.Path(opts.out)
    path.parent.mkdir(parents=True, exist_ok=True)
    tmp = path.with_suffix(".tmp")
    with open(tmp, "w") as handle:
        json.dump(summary, handle, indent=1)
    tmp.replace(path)
    return summary


def report(summary, keys):
    print("list size {}, {}".format(summary["list_size"], summary["llr_rule"]))
    if summary.get("spc_shortcut"):
        print("  SPC shortcut on in the fixed and float decoders")
    if summary.get("known_bits"):
        print("  payload bits a_0 to a_{} known in the fixed and float decoders, values drawn per chunk".format(
            summary["known_bits"] - 1))
    for name, text in summary["decoders"].items():
        print("  {:6} {}".format(name, text))
    for code_name, entry in summary["codes"].items():
        print("{} job type {} A={} K={} E={}".format(
            "N=" + code_name if code_name.isdigit() else code_name, entry["job_type"], entry["a"], entry["k"],
            entry["e"]))
        header = "  {:>6}".format("Eb/N0")
        for key in keys:
            header += " {:>7} {:>10} {:>9}".format("frames", key, "BLER")
        print(header)
        for ebn0, c in entry["points"].items():
            line = "  {:>6}".format(ebn0)
            for key in keys:
                frames = frames_of(c, key)
                line += " {:7d} {:10d} {:9.2e}".format(frames, c[key], c[key] / max(frames, 1))
            print(line)
        for key in keys:
            value = entry["crossing_db"][key]
            bracket = ", ".join("{:.3f} dB {}/{}".format(*point) for point in entry["bracket"][key])
            print("  1% BLER {:10} {:>14}   between {}{}".format(
                key, "not bracketed" if value is None else "{:.3f} dB".format(value), bracket or "-",
                "" if entry["min_errors_met"][key] else ", fewer than {} errors".format(summary["min_errors"])))
        for key in keys:
            if not key.startswith("fixed@"):
                continue
            for ebn0, c in entry["points"].items():
                if key + ":sat_frames" in c:
                    print("  metric saturation {:10} {:>6} dB: {} frames, {} events, largest metric {}".format(
                        key, ebn0, c[key + ":sat_frames"], c[key + ":sat_events"], c[key + ":peak"]))
        for ebn0, mean in entry.get("mean_attempts", {}).items():
            c = entry["points"][ebn0]
            print("  adaptive {:>6} dB: {:.3f} attempts per frame, {} frames ended early with a wrong payload".format(
                ebn0, mean, c.get("adaptive:false_pass", 0)))
        for name, gap in entry["gap_db"].items():
            target = " (target {:.2f} dB)".format(summary["target_db"]) if name.endswith("- float") else ""
            print("  gap {:18} {:+.3f} dB{}".format(name, gap, target))


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    parser = argparse.ArgumentParser(prog="python3 -m gwmodel.bler")
    parser.add_argument("--n", nargs="+", default=["512", "1024"], choices=list(CODES),
                        help="codes, 512 and 1024 by N")
    parser.add_argument("--ebn0", type=float, nargs="+", default=[1.5, 1.75, 2.0, 2.25])
    parser.add_argument("--points", nargs="+", default=None, help="per code, as 512:1.75,2.0")
    parser.add_argument("--exact-frames", type=int, default=10 ** 9,
                        help="frames per point that the exact reference also decodes")
    parser.add_argument("--decoders", nargs="+", choices=DECODERS, default=["fixed", "float", "exact"])
    parser.add_argument("--scale", type=float, nargs="+", default=[LLR_SCALE],
                        help="demodulator scale s, several for a sweep of s")
    parser.add_argument("--llr-shift", type=int, default=0)
    parser.add_argument("--list", type=int, default=8)
    parser.add_argument("--spc", action="store_true", help="SPC shortcut on in the fixed and float decoders")
    parser.add_argument("--first-list", type=int, default=0, help="first list size of the adaptive decoder")
    parser.add_argument("--known", type=int, default=0, choices=range(33), metavar="K",
                        help="payload bits a_0 .. a_(K-1) known to the decoders, values drawn per chunk")
    parser.add_argument("--noise-frames", type=int, default=0,
                        help="noise-only frames per code for the false-pass rate of the adaptive decoder "
                             "or of known bits")
    parser.add_argument("--noise", nargs="+", choices=sorted(NOISE_CODES), default=sorted(NOISE_CODES))
    parser.add_argument("--noise-ebn0", type=float, default=2.0, help="Eb/N0 that sets the noise level")
    parser.add_argument("--min-errors", type=int, default=100, help="frame errors per point and decoder")
    parser.add_argument("--max-frames", type=int, default=60000, help="frames per point")
    parser.add_argument("--chunk", type=int, default=200, help="frames per task, decoded as one batch")
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--minutes", type=float, default=60.0, help="wall-clock limit for issuing frames")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=None, help="JSON summary, rewritten after every chunk")
    parser.add_argument("--report", default=None, help="summary of an earlier run to evaluate again, no frames")
    opts = parser.parse_args(argv)
    opts.argv = argv
    if ("adaptive" in opts.decoders) != bool(opts.first_list):
        parser.error("the adaptive decoder and --first-list go together")
    if opts.first_list and not 1 <= opts.first_list < opts.list:
        parser.error("--first-list must be 1 to L - 1")
    if opts.noise_frames and not (opts.first_list or opts.known):
        parser.error("--noise-frames needs --first-list or --known")
    if ("zero_mask" in opts.decoders) != bool(opts.known):
        parser.error("the zero_mask decoder and --known go together")
    if "zero_mask" in opts.decoders and "fixed" not in opts.decoders:
        parser.error("the zero_mask decoder runs beside fixed")
    codes = [CODES[name] for name in opts.n] + ([NOISE_CODES[name] for name in opts.noise] if opts.noise_frames else [])
    if any(opts.known > a for _, a, _ in codes):
        parser.error("--known above A of a code")

    if opts.report:
        with open(opts.report) as handle:
            earlier = json.load(handle)
        opts = parser.parse_args(earlier["command"].split()[3:])
        opts.argv = earlier["command"].split()[3:]
        table = {code_name: {float(ebn0): counts for ebn0, counts in entry["points"].items()}
                 for code_name, entry in earlier["codes"].items()}
        first = next(iter(next(iter(table.values())).values()))
        keys = [key for key in first if key not in ("frames", "seconds", "exact_frames") and ":" not in key]
        summary = summarize(opts, table, keys)
        summary["partial"] = earlier.get("partial", False)
        report(summary, keys)
        if "noise" in earlier:
            noise_report(earlier["noise"], earlier["noise_ebn0"])
        return 0

    table, keys = sweep(opts)
    summary = summarize(opts, table, keys)
    if opts.out:
        summary = write_summary(opts, table, keys)
    report(summary, keys)

    if opts.noise_frames:
        summary["noise"] = noise_run(opts)
        summary["noise_ebn0"] = opts.noise_ebn0
        if opts.out:
            with open(opts.out, "w") as handle:
                json.dump(summary, handle, indent=1)
        noise_report(summary["noise"], opts.noise_ebn0)
    return 0


if __name__ == "__main__":
    sys.exit(main())
