#!/usr/bin/env python3
# ============================================================================
# adaptive_check.py : fail when an adaptive case file misses an outcome
# ============================================================================

import argparse
import pathlib
import sys

ST_OK = 0

# outcome name and its test on (first list, list, list used, k, a, status, RNTI count)
OUTCOMES = (
    ("first attempt passing",     lambda job: job["first"] and job["k"] == 1 and job["status"] == ST_OK),
    ("later attempt passing",     lambda job: job["first"] and 1 < job["k"] and job["status"] == ST_OK),
    ("every attempt failing",     lambda job: job["first"] and job["a"] > 1 and job["status"] != ST_OK),
    ("fixed list size",           lambda job: not job["first"]),
    ("DCI with several RNTIs",    lambda job: job["first"] and job["rntis"] > 1),
)


def read_jobs(path):
    jobs = []
    job = None
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "slot":
            job = {"list": int(words[words.index("list") + 1]), "rntis": int(words[words.index("rnti") + 1])}
        elif words[0] == "expect":
            job["status"] = int(words[1])
        elif words[0] == "adaptive":
            first, used, k, count, _ = (int(value) for value in words[1:6])
            job.update(first=first, used=used, k=k, a=count)
        elif words[0] == "end":
            jobs.append(job)
    return jobs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--skip", default="", help="outcomes not required, by number from 1")
    parser.add_argument("cases")
    opts = parser.parse_args()

    jobs = read_jobs(opts.cases)
    bad = [index for index, job in enumerate(jobs) if "k" not in job]
    if bad:
        print("{}: jobs {} have no adaptive line".format(opts.cases, bad))
        return 1
    skip = {int(item) for item in opts.skip.split(",") if item}
    missing = []
    for number, (name, test) in enumerate(OUTCOMES, 1):
        found = sum(1 for job in jobs if test(job))
        print("{}: {:24} {}".format(opts.cases, name, found))
        if not found and number not in skip:
            missing.append(name)
    if missing:
        print("{}: no job with {}".format(opts.cases, ", ".join(missing)))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
