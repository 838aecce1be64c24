#!/usr/bin/env python3
# ============================================================================
# gatesim.py : gate-level reset and core checks of the layout netlist
# ============================================================================

import argparse
import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
OUT = ROOT / "build" / "gatesim"
RESULTS = ROOT / "build" / "pnr" / "results" / "asap7" / "gw_core_layout" / "base"

PACKAGES = ["rtl/common/gw_cfg_layout_pkg.sv", "rtl/common/gw_pkg.sv"]
MACROS = ["dv/gate/fakeram7_64x256.v", "dv/gate/fakeram7_256x256.v"]

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-O2",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN",
    "-CFLAGS", "-O1", "-j", "1",
]


# The netlist model is one large C++ unit. Built with optimization it took
# over 25 minutes, so it is built without and runs slowly (few jobs).
GATE_FLAGS = [flag if flag != "-O1" else "-O0" for flag in VERILATOR_FLAGS]


class Failed(Exception):
    pass


def run(command, log, env=None, timeout=3600):
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, env=env, timeout=timeout)
    except subprocess.TimeoutExpired:
        log.write_text("time-out\n")
        raise Failed(f"{command[0]} timed out, see {log.relative_to(ROOT)}")
    log.write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        raise Failed(f"{command[0]} exited with {result.returncode}, see {log.relative_to(ROOT)}")
    return result.stdout


def verdict(text, what):
    lines = [line for line in text.splitlines() if line.startswith(("TEST PASSED", "TEST FAILED"))]
    if len(lines) != 1:
        raise Failed(f"{what}: no single pass or fail line")
    return lines[0]


def cell_models():
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        raise Failed("FLOW_HOME (the OpenROAD flow scripts) is not set")
    models = sorted((pathlib.Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell").glob("asap7sc7p5t_*_RVT_TT_*.v"))
    if len(models) != 5:
        raise Failed(f"expected five ASAP7 RVT cell model files, found {len(models)}")
    return [str(model) for model in models]


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

def reset_check(netlist, models):
    OUT.mkdir(parents=True, exist_ok=True)
    image = OUT / "reset.vvp"
    run(["iverilog", "-g2012", "-I", "rtl/common", "-s", "tb_gate_reset", "-o", str(image),
         *PACKAGES, "dv/gate/tb_gate_reset.sv", str(netlist), *models, *MACROS], OUT / "reset_compile.log")
    text = run(["vvp", "-n", str(image)], OUT / "reset.log")
    return verdict(text, "reset check")


def core_check(netlist, models, count, seed):
    env = dict(os.environ, GW_BUILD="layout", PYTHONPATH=str(ROOT / "model"))
    cases = OUT / "cases"
    run([sys.executable, "-m", "gwmodel.cases", "core", "--build", "layout", "--count", str(count),
         "--seed", str(seed), "--shortcuts", "random", "--out", str(cases)], OUT / "cases.log", env=env)

    verdicts = {}
    sources = {
        "rtl": ["-f", "rtl/gw_layout.f", "dv/unit/core/tb_core.sv"],
        "gate": ["+incdir+rtl/common", *PACKAGES, "dv/unit/core/tb_core.sv", str(netlist), *models, *MACROS],
    }
    for name, files in sources.items():
        mdir = OUT / f"core_{name}"
        flags = VERILATOR_FLAGS if name == "rtl" else GATE_FLAGS
        run(["verilator", *flags, "-Mdir", str(mdir), "--top-module", "tb_core", *files],
            OUT / f"core_{name}_compile.log")
        text = run([str(mdir / "Vtb_core"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                    f"+cases={cases / 'core.txt'}", f"+seed={seed}"], OUT / f"core_{name}.log", env=env)
        errors = [line for line in text.splitlines() if line.startswith("%Error")]
        verdicts[name] = (verdict(text, f"core test on the {name}"), errors)
    return verdicts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", help="gate-level netlist of gw_core (default: routed, else synthesized)")
    parser.add_argument("--count", type=int, default=2)
    parser.add_argument("--seed", type=int, default=7)
    opts = parser.parse_args()

    netlist = pathlib.Path(opts.netlist) if opts.netlist else None
    if netlist is None:
        for candidate in ("6_final.v", "1_2_yosys.v"):
            if (RESULTS / candidate).is_file():
                netlist = RESULTS / candidate
                break
    if netlist is None or not netlist.is_file():
        print("gatesim: no gw_core netlist, run make pnr first")
        return 1
    print(f"gatesim: netlist {netlist.relative_to(ROOT) if netlist.is_relative_to(ROOT) else netlist}")

    failed = False
    try:
        models = cell_models()
        line = reset_check(netlist, models)
        print(f"gatesim: reset, Icarus: {line}")
        failed |= not line.startswith("TEST PASSED")

        verdicts = core_check(netlist, models, opts.count, opts.seed)
        for name, (line, errors) in verdicts.items():
            print(f"gatesim: tb_core on the {name}, Verilator: {line}")
            failed |= not line.startswith("TEST PASSED")
        if verdicts["rtl"] != verdicts["gate"]:
            print("gatesim: netlist and RTL runs differ")
            for name, (line, errors) in verdicts.items():
                for error in errors[:5]:
                    print(f"  {name}: {error}")
            failed = True
        else:
            print("gatesim: netlist and RTL runs agree")
    except Failed as error:
        print(f"gatesim: {error}")
        return 1

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
