#!/usr/bin/env python3
# ============================================================================
# run_formal.py : run every SymbiYosys proof of one unit
# ============================================================================

import argparse
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent


def task_names(sby_file):
    names = []
    in_tasks = False
    for line in sby_file.read_text().splitlines():
        text = line.split("#", 1)[0].strip()
        if text.startswith("["):
            in_tasks = text == "[tasks]"
            continue
        if in_tasks and text:
            name = text.split()[0].rstrip(":")
            if name != "--":
                names.append(name)
    return names or [None]


def run_proof(sby_file, task, out_dir, limit):
    label = sby_file.stem + (f" {task}" if task else "")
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
    return label, status, elapsed, work


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit", help="folder under formal/, for example path")
    parser.add_argument("--only", nargs="*", default=[], help="proof names (file or file:task)")
    parser.add_argument("--limit", type=int, default=300, help="seconds allowed per proof")
    opts = parser.parse_args()

    unit_dir = ROOT / "formal" / opts.unit
    sby_files = sorted(unit_dir.glob("*.sby"))
    if not sby_files:
        print(f"no proofs found in formal/{opts.unit}")
        print("TEST FAILED")
        return 1

    build = pathlib.Path(os.environ.get("GW_BUILD_DIR", ROOT / "build" / "sim")).resolve()
    out_dir = build / "formal" / opts.unit
    out_dir.mkdir(parents=True, exist_ok=True)

    results = []
    for sby_file in sby_files:
        for task in task_names(sby_file):
            key = sby_file.stem + (f":{task}" if task else "")
            if opts.only and sby_file.stem not in opts.only and key not in opts.only:
                continue
            results.append(run_proof(sby_file, task, out_dir, opts.limit))
            label, status, elapsed, work = results[-1]
            print(f"{status:8} {label:32} {elapsed:7.1f} s", flush=True)
            if status != "PASS":
                print(f"         see {work}")

    if not results:
        print("no proof matched")
        print("TEST FAILED")
        return 1

    failed = [r for r in results if r[1] != "PASS"]
    print(f"{len(results) - len(failed)} of {len(results)} proofs passed")
    print("TEST FAILED" if failed else "TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
