#!/usr/bin/env python3
# ============================================================================
# gatesim.py : gate-level reset and core checks of the layout netlist
# ============================================================================

import argparse
import gzip
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
OUT = ROOT / "build" / "gatesim"
RESULTS = ROOT / "build" / "pnr" / "results" / "asap7" / "gw_core_layout" / "base"
CANDIDATES = ("6_final.v", "1_synth.v", "1_synth.v.gz", "1_2_yosys.v")

PACKAGES = ["rtl/common/gw_cfg_layout_pkg.sv", "rtl/common/gw_pkg.sv"]
MACROS = ["dv/gate/fakeram7_64x256.v", "dv/gate/fakeram7_256x256.v", "dv/gate/fakeregfile_32x46.v",
          "dv/gate/fakeregfile_64x64.v", "dv/gate/fakeregfile_128x64.v"]
FLOPS = "dv/gate/asap7_flops.v"

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-O2",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN",
    "-j", "2",
]

# The netlist model is a few large C++ files that take longer to optimize
# than to run, so they are compiled at -O0.
RTL_OPT = ["-CFLAGS", "-O1"]
GATE_OPT = ["-CFLAGS", "-O0"]

COMPILE_TIMEOUT = 1800
RUN_TIMEOUT = 600


class Failed(Exception):
    pass


def run(command, log, env=None, timeout=RUN_TIMEOUT):
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, env=env, timeout=timeout)
    except subprocess.TimeoutExpired as error:
        text = (error.stdout or b"").decode(errors="replace") if isinstance(error.stdout, bytes) else (error.stdout or "")
        log.write_text(text + f"\ntime-out after {timeout} s\n")
        raise Failed(f"{pathlib.Path(command[0]).name} timed out after {timeout} s, see {log.relative_to(ROOT)}")
    log.write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        raise Failed(f"{pathlib.Path(command[0]).name} exited with {result.returncode}, see {log.relative_to(ROOT)}")
    return result.stdout


def verdict(text, what):
    lines = [line for line in text.splitlines() if line.startswith(("TEST PASSED", "TEST FAILED"))]
    if len(lines) != 1:
        raise Failed(f"{what}: no single pass or fail line")
    return lines[0]


# ----------------------------------------------------------------------------
# Netlist and cell models
# ----------------------------------------------------------------------------

def find_netlist(given):
    if given:
        netlist = pathlib.Path(given).resolve()
        if not netlist.is_file():
            raise Failed(f"no netlist {given}")
    else:
        found = [RESULTS / name for name in CANDIDATES if (RESULTS / name).is_file()]
        if not found:
            raise Failed("no gw_core netlist in build/pnr, run make pnr first or give GATE_NETLIST")
        netlist = found[0]
    if netlist.suffix == ".gz":
        plain = OUT / "netlist.v"
        with gzip.open(netlist, "rt") as packed:
            plain.write_text(packed.read())
        return netlist, plain
    return netlist, netlist


def cell_models():
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        raise Failed("FLOW_HOME (the OpenROAD flow scripts) is not set")
    folder = pathlib.Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    library = {}
    for kind in ("AO", "INVBUF", "OA", "SIMPLE", "SEQ"):
        found = sorted(folder.glob(f"asap7sc7p5t_{kind}_RVT_TT_*.v"))
        if len(found) != 1:
            raise Failed(f"expected one ASAP7 RVT {kind} cell model file, found {len(found)}")
        library[kind] = str(found[0])
    empty = folder / "empty.v"
    if not empty.is_file():
        raise Failed("no model file of the tap, filler and decap cells (empty.v)")
    library["empty"] = str(empty)
    return library


def modules_in(paths):
    names = set()
    for path in paths:
        names.update(re.findall(r"^\s*module\s+(\w+)", (ROOT / path).read_text(), re.M))
    return names


def check_cells(netlist, library):
    """Every cell of the netlist needs a model in both simulators."""
    text = netlist.read_text()
    used = {}
    for cell in re.findall(r"^\s*([A-Za-z]\w*)\s+(?:#\(.*?\)\s*)?\\?[\w.\[\]$]+\s*\(", text, re.M):
        used[cell] = used.get(cell, 0) + 1
    for word in ("module", "input", "output", "wire", "assign", "reg", "inout"):
        used.pop(word, None)
    used.pop("gw_core", None)
    common = [library[kind] for kind in ("AO", "INVBUF", "OA", "SIMPLE", "empty")] + MACROS
    for simulator, files in (("Icarus", common + [library["SEQ"]]), ("Verilator", common + [FLOPS])):
        missing = sorted(set(used) - modules_in(files))
        if missing:
            raise Failed(f"no {simulator} model of cells {', '.join(missing[:8])}")
    macros = {cell: count for cell, count in used.items() if cell.startswith("fake")}
    return sum(used.values()), macros


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

def reset_check(netlist, library):
    image = OUT / "reset.vvp"
    models = [library[kind] for kind in ("AO", "INVBUF", "OA", "SIMPLE", "SEQ", "empty")]
    run(["iverilog", "-g2012", "-I", "rtl/common", "-s", "tb_gate_reset", "-o", str(image),
         *PACKAGES, "dv/gate/tb_gate_reset.sv", str(netlist), *models, *MACROS], OUT / "reset_compile.log",
        timeout=COMPILE_TIMEOUT)
    text = run(["vvp", "-n", str(image)], OUT / "reset.log")
    return verdict(text, "reset check")


def make_cases(opts):
    env = dict(os.environ, GW_BUILD="layout", PYTHONPATH=str(ROOT / "model"))
    cases = OUT / "cases"
    run([sys.executable, "-m", "gwmodel.cases", "core", "--build", "layout", "--count", str(opts.count),
         "--seed", str(opts.seed), "--shortcuts", "random", "--n-log2", opts.n_log2,
         "--list-sizes", opts.list_sizes, "--out", str(cases)], OUT / "cases.log", env=env)
    return cases / "core.txt"


def core_run(name, sources, optimize, cases, seed):
    mdir = OUT / f"core_{name}"
    shutil.rmtree(mdir, ignore_errors=True)
    run(["verilator", *VERILATOR_FLAGS, *optimize, "-Mdir", str(mdir), "--top-module", "tb_core", *sources],
        OUT / f"core_{name}_compile.log", timeout=COMPILE_TIMEOUT)
    text = run([str(mdir / "Vtb_core"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                f"+cases={cases}", f"+seed={seed}", "+log"], OUT / f"core_{name}.log")
    line = verdict(text, f"core test on the {name}")
    record = [line for line in text.splitlines() if line.startswith("log: ")]
    errors = [line for line in text.splitlines() if line.startswith("%Error")]
    return line, record, errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", default=os.environ.get("GATE_NETLIST") or None,
                        help="gate-level netlist of gw_core (default: the newest stage in build/pnr)")
    parser.add_argument("--count", type=int, default=4, help="jobs in the case file")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--n-log2", default="5,6,7", help="code lengths of the jobs, as log2 N")
    parser.add_argument("--list-sizes", default="2")
    opts = parser.parse_args()

    OUT.mkdir(parents=True, exist_ok=True)
    failed = False
    try:
        source, netlist = find_netlist(opts.netlist)
        shown = source.relative_to(ROOT) if source.is_relative_to(ROOT) else source.name
        library = cell_models()
        cells, macros = check_cells(netlist, library)
        print(f"gatesim: netlist {shown}, {cells} cells, macros "
              + ", ".join(f"{count} {cell}" for cell, count in sorted(macros.items())))

        line = reset_check(netlist, library)
        print(f"gatesim: reset from X, Icarus: {line}")
        failed |= not line.startswith("TEST PASSED")

        cases = make_cases(opts)
        print(f"gatesim: case file of {opts.count} jobs, N = 2^({opts.n_log2}), L = {opts.list_sizes}, "
              f"seed {opts.seed}")
        comb = [library[kind] for kind in ("AO", "INVBUF", "OA", "SIMPLE", "empty")]
        rtl = core_run("rtl", ["-f", "rtl/gw_layout.f", "dv/unit/core/tb_core.sv"], RTL_OPT, cases, opts.seed)
        print(f"gatesim: tb_core on the RTL, Verilator: {rtl[0]}")
        gate = core_run("gate", ["+incdir+rtl/common", *PACKAGES, "dv/unit/core/tb_core.sv", str(netlist),
                                 *comb, FLOPS, *MACROS], GATE_OPT, cases, opts.seed)
        print(f"gatesim: tb_core on the netlist, Verilator: {gate[0]}")
        for name, (line, record, errors) in (("RTL", rtl), ("netlist", gate)):
            failed |= not line.startswith("TEST PASSED")
            for error in errors[:5]:
                print(f"  {name}: {error}")

        # decisions, metrics, payload and finish cycles of both runs
        if not rtl[1] or len(rtl[1]) != len(gate[1]) or rtl[1] != gate[1]:
            failed = True
            print(f"gatesim: RTL and netlist records differ ({len(rtl[1])} and {len(gate[1])} lines)")
            for mine, theirs in zip(rtl[1], gate[1]):
                if mine != theirs:
                    print(f"  RTL:     {mine}\n  netlist: {theirs}")
                    break
        else:
            jobs = sum(1 for line in rtl[1] if " done at cycle " in line)
            print(f"gatesim: RTL and netlist records agree ({len(rtl[1])} lines, {jobs} finish cycles)")
    except Failed as error:
        print(f"gatesim: {error}")
        return 1

    print("gatesim: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
