#!/usr/bin/env python3
# ============================================================================
# ctrl_clk_on.py : set CTRL bit 5 in a top-level scenario
# ============================================================================

import argparse
import pathlib
import sys

REG_CTRL = 0x008
CTRL_CLK_ON = 1 << 5


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    opts = parser.parse_args()

    path = pathlib.Path(opts.scenario)
    lines = path.read_text().splitlines()
    writes = 0
    for index, line in enumerate(lines):
        words = line.split()
        if len(words) < 4 or words[0] not in ("wr", "rd") or int(words[1], 16) != REG_CTRL:
            continue

        # a read expects the bit only where its mask covers it
        if words[0] == "wr":
            if int(words[3], 16) & 1:
                writes += 1
            words[2] = f"{int(words[2], 16) | CTRL_CLK_ON:x}"
        elif int(words[3], 16) & CTRL_CLK_ON:
            words[2] = f"{int(words[2], 16) | CTRL_CLK_ON:x}"
        lines[index] = " ".join(words)

    # without a write of byte 0 the bit would stay clear and the test would prove nothing
    if writes == 0:
        print(f"{path}: no CTRL write covers bit 5")
        return 1
    path.write_text("\n".join(lines) + "\n")
    print(f"{path}: CTRL bit 5 set in {writes} writes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
