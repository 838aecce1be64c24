#!/usr/bin/env python3
# ============================================================================
# run_formal.py : run the SymbiYosys proofs and report each one
# ============================================================================

import argparse
import concurrent.futures
import json
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent

# Seconds of the longest proofs, three at once on the shared machine while
# three synthesis runs held it. They only order the first run in a build
# folder, later runs take the times it recorded.
EXPECTED_SECONDS = {
    "path/gw_path_sort:select16_1":  205,
    "path/gw_path_sort:count16":     194,
    "path/gw_path_sort:order16_6":   194,
    "path/gw_path_sort:best16_3":    190,
    "path/gw_path_sort:order16_2":   184,
    "path/gw_path_sort:best16_2":    184,
    "path/gw_path_sort:order16_7":   183,
    "path/gw_path_sort:order16_3":   178,
    "path/gw_path:metric16":         162,
    "path/gw_path_sort:select16_3":  152,
    "path/gw_path_sort:order16_4":   143,
    "scl/gw_scl:prove_l16":          138,
    "path/gw_path_sort:order16_5":   135,
    "path/gw_path_sort:order16_1":   131,
    "scl/gw_scl:reads_l16":          114,
    "path/gw_path_sort:select16_2":  103,
    "path/gw_path_sort:select16_4":   96,
    "result/gw_result_age:prove11":   94,
    "scl/gw_scl_gate:gates":          88,
    "path/gw_path:bmc8":              84,
    "path/gw_path_sort:best16_1":     79,
    "sched/gw_sched_pool:counts16":   79,
    "scl/gw_scl:cover":               68,
    "core/gw_core_attempt:bmc_l16":   66,
    "path/gw_path_sort:order8":       52,
    "path/gw_path_sort:compare16":    48,
    "path/gw_path:slots16":           43,
    "path/gw_path:cover16":           38,
    "sched/gw_sched_pool:prove8":     34,
    "scl/gw_scl:prove_small":         34,
}
DEFAULT_SECONDS = 10


# ----------------------------------------------------------------------------
# Task list and options of one .sby file
# ----------------------------------------------------------------------------

def sections(sby_file):
    found = {}
    name = None
    for line in sby_file.read_text().splitlines():
        text = line.split("#", 1)[0].rstrip()
        if text.strip().startswith("["):
            name = text.strip().strip("[]").split()[0]
            found.setdefault(name, [])
        elif name and text.strip():
            found[name].append(text.strip())
    return found


def task_labels(sby_file):
    tasks = {}
    for line in sections(sby_file).get("tasks", []):
        words = line.replace(":", " ").split()
        if words and words[0] != "--":
            tasks[words[0]] = set(words)
    return tasks or {None: set()}


# A line "a b: text" applies to a task that carries label a or b, and
# "~a: text" to every task that does not carry a.
def applies(line, labels):
    match = re.match(r"^(~?\w+(?:\s+~?\w+)*)\s*:\s*(.*)$", line)
    if not match:
        return line
    for cond in match.group(1).split():
        if cond.startswith("~") and cond[1:] not in labels:
            return match.group(2)
        if not cond.startswith("~") and cond in labels:
            return match.group(2)
    return None


def task_setup(sby_file, labels):
    found = sections(sby_file)
    options = {}
    for line in found.get("options", []):
        text = applies(line, labels)
        if text:
            words = text.split()
            options[words[0]] = " ".join(words[1:])
    engines = [text for text in (applies(line, labels) for line in found.get("engines", [])) if text]
    mode = options.get("mode", "bmc")
    depth = options.get("depth", "20")
    return mode, int(depth), " / ".join(engines)


# ----------------------------------------------------------------------------
# One proof
# ----------------------------------------------------------------------------

def run_proof(unit, sby_file, task, out_dir, limit):
    name = f"{unit}/{sby_file.stem}" + (f":{task}" if task else "")
    work = out_dir / (sby_file.stem + (f"_{task}" if task else ""))
    command = ["sby", "-f", "-d", str(work), str(sby_file.relative_to(ROOT))]
    if task:
        command.append(task)
    env = dict(os.environ, TMPDIR="/tmp", TERM=os.environ.get("TERM", "dumb"))

    start = time.monotonic()
    # sby runs in its own process group so that a time-out also stops the
    # solvers it started.
    proc = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, env=env, start_new_session=True)
    try:
        text, _ = proc.communicate(timeout=limit)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGTERM)
        try:
            text, _ = proc.communicate(timeout=10)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            text, _ = proc.communicate()
        text += f"\ntime limit of {limit} s reached\n"
        code = None
    elapsed = time.monotonic() - start
    (out_dir / f"{work.name}.log").write_text(text)

    # Only an explicit PASS with a zero return code counts.
    match = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    if code is None:
        status = "TIMEOUT"
    elif match:
        status = match[-1][0]
        if status == "PASS" and code != 0:
            status = "ERROR"
    else:
        status = "ERROR"
    return name, status, elapsed, work


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*", help="folders under formal/, every one by default")
    parser.add_argument("--only", nargs="*", default=[], help="proof names (file or file:task)")
    parser.add_argument("--limit", type=int, default=300, help="seconds allowed per proof")
    parser.add_argument("-j", "--jobs", type=int, default=3, help="proofs run at once")
    opts = parser.parse_args()

    units = opts.units or sorted(p.name for p in (ROOT / "formal").iterdir() if p.is_dir() and any(p.glob("*.sby")))
    build = pathlib.Path(os.environ.get("GW_BUILD_DIR", ROOT / "build" / "sim")).resolve()

    history_file = build / "formal" / "durations.json"
    try:
        history = json.loads(history_file.read_text())
    except (OSError, ValueError):
        history = {}

    proofs = []
    for unit in units:
        sby_files = sorted((ROOT / "formal" / unit).glob("*.sby"))
        if not sby_files:
            print(f"no proofs found in formal/{unit}")
            print("FORMAL FAILED")
            return 1
        out_dir = build / "formal" / unit
        out_dir.mkdir(parents=True, exist_ok=True)
        for sby_file in sby_files:
            for task, labels in task_labels(sby_file).items():
                key = sby_file.stem + (f":{task}" if task else "")
                if opts.only and sby_file.stem not in opts.only and key not in opts.only:
                    continue
                mode, depth, engine = task_setup(sby_file, labels)
                name = f"{unit}/{key}"
                seconds = history.get(name, EXPECTED_SECONDS.get(name, DEFAULT_SECONDS))
                proofs.append((seconds, name, unit, sby_file, task, out_dir, mode, depth, engine))

    if not proofs:
        print("no proof matched")
        print("FORMAL FAILED")
        return 1

    # The longest proofs start first. sby runs the base case and the induction
    # step of an smtbmc proof at once, but the base case ends early. Over all
    # proofs the process time is about 10 % above the clock time, so a proof
    # takes one job.
    proofs.sort(key=lambda proof: -proof[0])
    start = time.monotonic()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, opts.jobs)) as pool:
        futures = {pool.submit(run_proof, *proof[2:6], opts.limit): proof for proof in proofs}
        for future in concurrent.futures.as_completed(futures):
            _, name, _, _, _, out_dir, mode, depth, engine = futures[future]
            try:
                name, status, elapsed, work = future.result()
            except Exception as error:
                status, elapsed, work = "ERROR", 0.0, f"{out_dir} ({error})"
            results.append((name, status))
            history[name] = round(elapsed, 1)
            print(f"{name:34} {f'{mode} depth {depth}':16} {engine:22} {status:8} {elapsed:7.1f} s", flush=True)
            if status != "PASS":
                print(f"{'':34} see {work}", flush=True)

    history_file.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")

    failed = [r for r in results if r[1] != "PASS"]
    total = time.monotonic() - start
    print(f"{len(results) - len(failed)} of {len(results)} proofs passed in {total:.0f} s")
    print("FORMAL FAILED" if failed else "FORMAL PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
