#!/usr/bin/env python3
# ============================================================================
# run_tests.py : compile and run the simulation tests listed in tests.toml
# ============================================================================

import argparse
import hashlib
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile
import threading
import time
import tomllib

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = pathlib.Path(os.environ.get("GW_BUILD_DIR", ROOT / "build" / "sim")).resolve()
HISTORY = BUILD / "durations.json"

# Hot code at -O1 and construction code at -O0. A global -CFLAGS -O1 would
# also lift the large __Slow files to -O1, which costs compile time only.
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-O2",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
]
MAKE_OPTIONS = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# Verilator concatenates its output into as many compile units as build
# jobs unless told otherwise. A fixed count keeps an image reusable across
# job counts, and separate files (0) let a rebuild compile only what changed.
OUTPUT_GROUPS = "0"

# Images that hold the decoder core take minutes to compile. They start
# first, with more C++ jobs, and their weights stand in for build times
# until a run has recorded real ones in durations.json.
HEAVY_IMAGES = {"tb_top": 420, "tb_core": 300, "tb_scl": 240}
LIGHT_WEIGHT = 90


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


def filelist_entries(path):
    """Entries of a file list with its nested lists read in place."""
    # a missing list is left for Verilator to report in the image build
    if not (ROOT / path).is_file():
        return ["-f", path]
    entries = []
    for line in (ROOT / path).read_text().splitlines():
        words = line.split("//", 1)[0].split()
        while words:
            if words[0] == "-f" and len(words) > 1:
                entries += filelist_entries(words[1])
                words = words[2:]
            else:
                entries.append(words.pop(0))
    return entries


def image_key(test):
    """Build, top and the file list entries of a test's image.

    Tests whose lists name the same files in the same order share one image,
    even when one list only includes the other."""
    if test.get("kind") == "script":
        return ("script", "", ())
    entries = []
    for filelist in test["filelists"]:
        entries += filelist_entries(filelist.format(build=test["build"]))
    return (test["build"], test["top"], tuple(entries))


def image_name(key):
    build, top, entries = key
    return f"{build}/{top}_{hashlib.sha1(' '.join(entries).encode()).hexdigest()[:8]}"


# ----------------------------------------------------------------------------
# Verilator runtime shared between images
# ----------------------------------------------------------------------------

# Every image compiles the same Verilator runtime (verilated.cpp and the
# timing and thread support), about 5 s of CPU each. The first image that
# builds it leaves a copy under runtime/, keyed by everything that reaches
# its compile lines, and later images take that copy.
RUNTIME = BUILD / "runtime"


def runtime_setup(mdir, top):
    classes = (mdir / f"V{top}_classes.mk").read_text()
    makefile = (mdir / f"V{top}.mk").read_text()
    switches = re.findall(r"^VM_\w+ = .*$", classes, re.M)
    names = []
    for group in ("VM_GLOBAL_FAST", "VM_GLOBAL_SLOW"):
        block = re.search(rf"^{group} \+= \\\n((?:  \S+ \\\n)*)", classes, re.M)
        names += block.group(1).split()[::2] if block else []
    flags = re.search(r"^VM_USER_CFLAGS = \\\n((?:  .*\\\n)*)", makefile, re.M)
    root = re.search(r"^VERILATOR_ROOT = .*$", makefile, re.M)
    text = "\n".join([*switches, *names, flags.group(1) if flags else "", root.group(0) if root else "",
                      *MAKE_OPTIONS])
    return hashlib.sha1(text.encode()).hexdigest()[:12], [f"{name}.o" for name in names]


def take_runtime(mdir, top):
    key, objects = runtime_setup(mdir, top)
    cache = RUNTIME / key
    if not objects or not all((cache / name).is_file() for name in objects):
        return False
    # The copies must be newer than the makefile that Verilator has just
    # written, else make compiles them again.
    for name in objects:
        shutil.copy2(cache / name, mdir / name)
        os.utime(mdir / name)
    return True


def keep_runtime(mdir, top):
    key, objects = runtime_setup(mdir, top)
    cache = RUNTIME / key
    if not objects or cache.is_dir() or not all((mdir / name).is_file() for name in objects):
        return
    RUNTIME.mkdir(parents=True, exist_ok=True)
    staging = pathlib.Path(tempfile.mkdtemp(dir=RUNTIME))
    for name in objects:
        shutil.copy2(mdir / name, staging / name)
    try:
        staging.rename(cache)
    except OSError:
        shutil.rmtree(staging)


# ----------------------------------------------------------------------------
# Image build
# ----------------------------------------------------------------------------

def snapshot(mdir):
    """Content digest and time stamp of every generated source left by an earlier build."""
    files = {}
    for path in mdir.glob("V*"):
        if path.suffix in (".cpp", ".h", ".mk") and path.is_file():
            files[path.name] = (hashlib.sha1(path.read_bytes()).digest(), path.stat().st_mtime_ns)
    return files


def keep_stamps(mdir, before):
    # Verilator rewrites every file. Giving unchanged ones their old time
    # stamp back lets make reuse their objects, for example in a mutant tree
    # seeded with the clean image.
    kept = 0
    for name, (digest, stamp) in before.items():
        path = mdir / name
        if path.is_file() and hashlib.sha1(path.read_bytes()).digest() == digest:
            os.utime(path, ns=(stamp, stamp))
            kept += 1
    return kept



def compile_image(key, filelists, jobs, prune=False):
    build, top, _ = key
    if build == "script":
        return "script", ""
    mdir = BUILD / image_name(key)
    mdir.mkdir(parents=True, exist_ok=True)
    before = snapshot(mdir)
    cmd = ["verilator", *VERILATOR_FLAGS, "--output-groups", OUTPUT_GROUPS, "-j", str(jobs), "-Mdir", str(mdir),
           "--top-module", top, "-f", f"rtl/gw_{build}.f"]
    for filelist in filelists:
        cmd += ["-f", filelist.format(build=build)]
    log = ""
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    log += result.stdout + result.stderr
    if result.returncode == 0:
        kept = keep_stamps(mdir, before)
        log += f"\n{kept} generated files unchanged\n"
        if take_runtime(mdir, top):
            log += "runtime objects taken from the shared copy\n"
        make = ["make", "-j", str(jobs), "-C", str(mdir), "-f", f"V{top}.mk", *MAKE_OPTIONS, f"V{top}"]
        result = subprocess.run(make, cwd=ROOT, capture_output=True, text=True)
        log += result.stdout + result.stderr
        if result.returncode == 0:
            keep_runtime(mdir, top)
    (mdir / "compile.log").write_text(log)
    if result.returncode != 0:
        return None, log[-6000:]
    if prune:
        prune_image(mdir)
    return mdir / f"V{top}", ""


def prune_image(mdir):
    """Delete all but the executable and the compile log of a linked image.

    The precompiled headers alone take about 190 MB per image, and the
    objects are only worth keeping for a rebuild of a slightly changed tree."""
    for path in mdir.iterdir():
        if path.name == "compile.log" or (path.name.startswith("V") and not path.suffix and path.is_file()):
            continue
        if path.is_dir():
            shutil.rmtree(path)
        else:
            path.unlink()


def mutant_images():
    """Images that scripts/mutants.py copies as seeds for its mutant trees."""
    import mutants
    names = set()
    for row in mutants.load():
        if not row["test"] or row["state"].startswith("waived"):
            continue
        for test in load_tests([row["test"]], exact=True):
            if test.get("kind") != "script":
                names.add(image_name(image_key(test)))
    return names


# ----------------------------------------------------------------------------
# Test run
# ----------------------------------------------------------------------------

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


# ----------------------------------------------------------------------------
# Scheduler
# ----------------------------------------------------------------------------

class Scheduler:
    """Runs compiles and tests on a pool of CPU tokens, longest first.

    A test becomes ready when its image is built, so the short tests of the
    small images run while the large images still compile."""

    def __init__(self, tokens):
        self.tokens = tokens
        self.free = tokens
        self.ready = []
        self.running = 0
        self.lock = threading.Condition()

    def add(self, weight, cost, action):
        with self.lock:
            self.ready.append((weight, cost, action))
            self.ready.sort(key=lambda item: -item[0])
            self.lock.notify_all()

    def _finish(self, cost, action):
        try:
            action()
        finally:
            with self.lock:
                self.free += cost
                self.running -= 1
                self.lock.notify_all()

    def run(self):
        with self.lock:
            while self.ready or self.running:
                started = False
                for index, (weight, cost, action) in enumerate(self.ready):
                    if cost <= self.free or self.running == 0:
                        del self.ready[index]
                        self.free -= cost
                        self.running += 1
                        threading.Thread(target=self._finish, args=(cost, action), daemon=True).start()
                        started = True
                        break
                if not started:
                    self.lock.wait()


def load_history():
    try:
        return json.loads(HISTORY.read_text())
    except (OSError, ValueError):
        return {}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="substrings of test names")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--exact", action="store_true", help="match whole test names")
    parser.add_argument("--compile-jobs", type=int, default=None, help="C++ jobs per image build")
    parser.add_argument("--prune", action="store_true",
                        help="keep only the executable of each image that no mutant copies")
    opts = parser.parse_args()

    tests = load_tests(opts.select, opts.exact)
    if not tests:
        print("no test matched")
        return 1

    started = time.monotonic()
    history = load_history()
    seeds = mutant_images() if opts.prune else set()
    def compile_jobs(key):
        if opts.compile_jobs:
            return opts.compile_jobs
        return max(1, min(8 if key[1] in HEAVY_IMAGES else 4, opts.jobs))
    scheduler = Scheduler(max(1, opts.jobs))
    results = {}
    durations = {}
    record = threading.Lock()

    def test_weight(test):
        return history.get(test["name"], test["timeout"] / 6)

    def start_test(test, binary):
        def action():
            begin = time.monotonic()
            outcome = run_test(test, binary)
            with record:
                results[test["name"]] = outcome
                durations[test["name"]] = time.monotonic() - begin
        scheduler.add(test_weight(test), 1, action)

    by_image = {}
    for test in tests:
        by_image.setdefault(image_key(test), []).append(test)

    def start_image(key, members):
        def action():
            begin = time.monotonic()
            prune = opts.prune and image_name(key) not in seeds
            binary, error = compile_image(key, members[0]["filelists"], compile_jobs(key), prune)
            with record:
                durations["compile " + image_name(key)] = time.monotonic() - begin
            if binary is None:
                last = error.strip().splitlines()[-1] if error.strip() else ""
                with record:
                    for test in members:
                        results[test["name"]] = (False, "compile failed: " + last if last else "compile failed")
                return
            for test in members:
                start_test(test, binary)
        # an image gates all its tests, so it weighs their sum on top of its own build
        weight = history.get("compile " + image_name(key), HEAVY_IMAGES.get(key[1], LIGHT_WEIGHT))
        weight += sum(test_weight(test) for test in members)
        # verilation runs on one thread and make waits on the largest files,
        # so a build counts as fewer tokens than its C++ jobs
        cost = 3 if key[1] in HEAVY_IMAGES else 2
        scheduler.add(weight, min(cost, scheduler.tokens), action)

    for key, members in by_image.items():
        if key[0] == "script":
            for test in members:
                start_test(test, "script")
        else:
            start_image(key, members)
    scheduler.run()

    history.update({name: round(value, 1) for name, value in durations.items()})
    BUILD.mkdir(parents=True, exist_ok=True)
    HISTORY.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")

    passed = failed = known_pass = known_fail = 0
    for test in tests:
        ok, why = results.get(test["name"], (False, "not run"))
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
    print(f"wall time {time.monotonic() - started:.0f} s on {opts.jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
