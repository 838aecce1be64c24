#!/usr/bin/env python3
# ============================================================================
# list_check.py : fail when a core case file misses a list size
# ============================================================================

import argparse
import pathlib
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sizes", required=True, help="first and last list size, as 1-16")
    parser.add_argument("cases")
    opts = parser.parse_args()

    first, last = (int(value) for value in opts.sizes.split("-"))
    found = set()
    for line in pathlib.Path(opts.cases).read_text().splitlines():
        words = line.split()
        if words and words[0] == "slot":
            found.add(int(words[words.index("list") + 1]))
    missing = sorted(set(range(first, last + 1)) - found)
    if missing:
        print("{}: no job at list size {}".format(opts.cases, ", ".join(str(size) for size in missing)))
        return 1
    print("{}: every list size from {} to {}".format(opts.cases, first, last))
    return 0


if __name__ == "__main__":
    sys.exit(main())
