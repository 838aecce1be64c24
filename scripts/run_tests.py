#!/usr/bin/env python3
# ============================================================================
# run_tests.py : compile and run the simulation tests listed in tests.toml
# ============================================================================

import argparse
import hashlib
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import tomllib

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = pathlib.Path(os.environ.get("GW_BUILD_DIR", ROOT / "build" / "sim")).resolve()

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-O2",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-CFLAGS", "-O1",
]


def load_tests(selection, exact=False):
    tests = []
    for manifest in sorted(ROOT.glob("dv/**/tests.toml")):
        for test in tomllib.loads(manifest.read_text())["test"]:
            test.setdefault("args", [])
            test.setdefault("prep", [])
            test.setdefault("timeout", 900)
            test.setdefault("build", "handset")
            test.setdefault("top", "")
            test.setdefault("filelists", [])
            test["manifest"] = str(manifest.relative_to(ROOT))
            if exact:
                chosen = test["name"] in selection
            else:
                chosen = not selection or any(pattern in test["name"] for pattern in selection)
            if chosen:
                tests.append(test)
    return tests


def image_key(test):
    if test.get("kind") == "script":
        return ("script", "", ())
    return (test["build"], test["top"], tuple(test["filelists"]))


def compile_image(key, jobs):
    build, top, filelists = key
    if build == "script":
        return "script", ""
    digest = hashlib.sha1(" ".join(filelists).encode()).hexdigest()[:8]
    mdir = BUILD / build / f"{top}_{digest}"
    cmd = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs), "-Mdir", str(mdir),
           "--top-module", top, "-f", f"rtl/gw_{build}.f"]
    for filelist in filelists:
        cmd += ["-f", filelist.format(build=build)]
    mdir.mkdir(parents=True, exist_ok=True)
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    (mdir / "compile.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        return None, result.stdout[-2000:] + result.stderr[-4000:]
    return mdir / f"V{top}", ""


def run_test(test, binary):
    logdir = BUILD / "logs"
    logdir.mkdir(parents=True, exist_ok=True)
    log = logdir / f"{test['name']}.log"
    text = ""
    env = dict(os.environ, GW_BUILD=test["build"], PYTHONPATH=str(ROOT / "model"))
    try:
        for step in test["prep"]:
            prep = subprocess.run(step.format(build=test["build"], name=test["name"]), shell=True, cwd=ROOT,
                                  capture_output=True, text=True, env=env, timeout=test["timeout"])
            text += prep.stdout + prep.stderr
            if prep.returncode != 0:
                log.write_text(text)
                return False, "case generation failed"
        args = [a.format(build=test["build"], name=test["name"]) for a in test["args"]]
        seed = str(test.get("seed", 1))
        if binary == "script":
            command = ["/bin/sh", "-c", test["command"].format(build=test["build"], name=test["name"])]
        else:
            command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}", *args]
        sim = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, env=env, timeout=test["timeout"])
        text += sim.stdout + sim.stderr
    except subprocess.TimeoutExpired:
        log.write_text(text + "\nwall-clock time-out\n")
        return False, "wall-clock time-out"
    log.write_text(text)
    if sim.returncode != 0:
        return False, f"exit code {sim.returncode}"
    if "TEST FAILED" in text or "%Error" in text or "Assertion failed" in text:
        return False, "failure reported"
    if "TEST PASSED" not in text:
        return False, "no pass line"
    return True, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="substrings of test names")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--exact", action="store_true", help="match whole test names")
    opts = parser.parse_args()

    tests = load_tests(opts.select, opts.exact)
    if not tests:
        print("no test matched")
        return 1

    images = {}
    keys = sorted({image_key(t) for t in tests})
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, opts.jobs // 2)) as pool:
        futures = {key: pool.submit(compile_image, key, 4) for key in keys}
        for key, future in futures.items():
            images[key] = future.result()

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = {}
        for test in tests:
            binary, error = images[image_key(test)]
            if binary is None:
                results[test["name"]] = (False, "compile failed: " + error.strip().splitlines()[-1] if error.strip() else "compile failed")
                continue
            futures[test["name"]] = pool.submit(run_test, test, binary)
        for name, future in futures.items():
            results[name] = future.result()

    passed = failed = known_pass = known_fail = 0
    for test in tests:
        ok, why = results[test["name"]]
        known = test.get("known_issue")
        if known:
            state = "PASS" if ok else "FAIL"
            known_pass += ok
            known_fail += not ok
            print(f"{state:4} {test['name']} (known issue: {known}) {why}")
        else:
            passed += ok
            failed += not ok
            print(f"{'PASS' if ok else 'FAIL':4} {test['name']} {why}")

    if known_pass or known_fail:
        print(f"known-issue tests: {known_pass} passed, {known_fail} failed (listed, not counted)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
