#!/usr/bin/env python3
# ============================================================================
# check_4k.py : the arbiter flags a burst across 4 KB
# ============================================================================

import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
BUILD = pathlib.Path(os.environ.get("GW_BUILD_DIR", ROOT / "build" / "sim")).resolve() / "host_4k"

FLAGS = [
    "--binary", "--timing", "--assert", "-O2",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-CFLAGS", "-O1",
]


def main():
    # The simulation is expected to stop on the assertion, so its output is
    # kept in a log and only the verdict is printed.
    BUILD.mkdir(parents=True, exist_ok=True)
    compile_cmd = ["verilator", *FLAGS, "-j", "4", "-Mdir", str(BUILD), "--top-module", "tb_gw_host",
                   "-f", "rtl/gw_handset.f", "-f", "dv/unit/host/tb_gw_host.f"]
    built = subprocess.run(compile_cmd, cwd=ROOT, capture_output=True, text=True)
    (BUILD / "compile.log").write_text(built.stdout + built.stderr)
    if built.returncode != 0:
        print(f"compile failed, see {BUILD / 'compile.log'}")
        print("TEST FAILED")
        return 1

    run = subprocess.run([str(BUILD / "Vtb_gw_host"), "+verilator+rand+reset+2", "+cross4k"], cwd=ROOT,
                         capture_output=True, text=True, timeout=300)
    text = run.stdout + run.stderr
    (BUILD / "run.log").write_text(text)
    flagged = [line for line in text.splitlines() if "a_ar_4k" in line and "ssertion" in line]
    other = [line for line in text.splitlines() if "ssertion" in line and "a_ar_4k" not in line]
    if flagged and not other and run.returncode != 0:
        print("read burst from 0x2FF0 with four beats stopped the simulation on a_ar_4k")
        print("TEST PASSED")
        return 0
    print(f"exit code {run.returncode}, {len(flagged)} a_ar_4k reports, {len(other)} other reports")
    print("TEST FAILED")
    return 1


if __name__ == "__main__":
    sys.exit(main())
