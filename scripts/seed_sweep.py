#!/usr/bin/env python3
# ============================================================================
# seed_sweep.py : random tests rerun at further fixed seeds
# ============================================================================

import argparse
import re
import sys
import threading
import time

import run_tests


def seed_range(text):
    first, _, last = text.partition("-")
    return range(int(first), int(last or first) + 1)


def with_seed(test, seed):
    """A copy of a test whose generator, testbench and simulator all take the seed."""
    swept = dict(test, name=f"{test['name']}_seed{seed}", seed=seed)
    swept["prep"] = [re.sub(r"--seed \d+", f"--seed {seed}", step) for step in test["prep"]]
    swept["args"] = [re.sub(r"^\+seed=\d+$", f"+seed={seed}", arg) for arg in test["args"]]
    return swept


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="substrings of test names")
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--seeds", type=seed_range, default=seed_range("101-120"), help="first-last")
    opts = parser.parse_args()

    tests = [test for test in run_tests.load_tests(opts.select) if test.get("random")]
    if not tests:
        print("seeds: no random test matched")
        return 1

    # Tests that differ only in their own seed become one run at a swept
    # seed, which is simulated once and reported under each name.
    runs = {}
    for test in tests:
        for seed in opts.seeds:
            swept = with_seed(test, seed)
            key = (run_tests.image_key(swept), tuple(swept["prep"]), tuple(swept["args"]))
            runs.setdefault(key, []).append((test["name"], seed, swept))

    started = time.monotonic()
    history = run_tests.load_history()
    scheduler = run_tests.Scheduler(max(1, opts.jobs))
    results = {}
    lock = threading.Lock()

    def report(members, ok, why, seconds):
        with lock:
            for name, seed, _ in members:
                results[(name, seed)] = ok
                print(f"{'PASS' if ok else 'FAIL':4} {name} seed {seed} {seconds:.0f} s {why}".rstrip(), flush=True)

    def start_run(members, binary):
        def action():
            begin = time.monotonic()
            ok, why = run_tests.run_test(members[0][2], binary)
            report(members, ok, why, time.monotonic() - begin)
        # Runs go seed by seed and longest first within a seed, so a sweep
        # stopped early has whole seeds done.
        name, seed, test = members[0]
        weight = history.get(name, test["timeout"] / 6) - 1e6 * (seed - opts.seeds[0])
        scheduler.add(weight, 1, action)

    by_image = {}
    for key, members in runs.items():
        by_image.setdefault(key[0], []).append(members)

    # one build per image, ahead of every run
    def start_image(key, image_runs):
        def action():
            heavy = key[1] in run_tests.HEAVY_IMAGES
            jobs = max(1, min(8 if heavy else 4, opts.jobs))
            binary, _ = run_tests.compile_image(key, image_runs[0][0][2]["filelists"], jobs)
            if binary is None:
                for members in image_runs:
                    report(members, False, "compile failed", 0)
                return
            for members in image_runs:
                start_run(members, binary)
        cost = 3 if key[1] in run_tests.HEAVY_IMAGES else 2
        scheduler.add(float("inf"), min(cost, scheduler.tokens), action)

    for key, image_runs in by_image.items():
        if key[0] == "script":
            for members in image_runs:
                start_run(members, "script")
        else:
            start_image(key, image_runs)
    scheduler.run()

    # tally per test
    print()
    for test in tests:
        passes = sum(results.get((test["name"], seed), False) for seed in opts.seeds)
        print(f"{test['name']:48} {passes:3} of {len(opts.seeds)} passed")
    total = len(tests) * len(opts.seeds)
    passed = sum(results.values())
    print(f"wall time {time.monotonic() - started:.0f} s on {opts.jobs} jobs")
    print(f"{passed} passed, {total - passed} failed")
    return 0 if passed == total else 1


if __name__ == "__main__":
    sys.exit(main())
