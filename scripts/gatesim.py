#!/usr/bin/env python3
# ============================================================================
# gatesim.py : gate-level reset and core checks of the layout netlist
# ============================================================================

import argparse
import gzip
import hashlib
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent
OUT = ROOT / "build" / "gatesim"
RESULTS = ROOT / "build" / "pnr" / "results" / "asap7" / "gw_core_layout" / "base"
CANDIDATES = ("6_final.v", "1_synth.v", "1_synth.v.gz", "1_2_yosys.v")

ACTIVITY = OUT / "activity"
SDC = ROOT / "syn" / "pnr" / "constraint.sdc"

PACKAGES = ["rtl/common/gw_cfg_layout_pkg.sv", "rtl/common/gw_pkg.sv"]
MACROS = ["dv/gate/fakeram7_64x256.v", "dv/gate/fakeram7_256x256.v", "dv/gate/fakeregfile_32x46.v",
          "dv/gate/fakeregfile_64x64.v", "dv/gate/fakeregfile_128x64.v"]
FLOPS = "dv/gate/asap7_flops.v"
GATES = "dv/gate/asap7_icg.v"
DUMPER = "dv/gate/tb_gate_activity.sv"

# Activity runs: name, list size, clk_on_i
ACTIVITY_RUNS = (
    ("l1_gated",  1, False),
    ("l1_forced", 1, True),
    ("l2_gated",  2, False),
    ("l2_forced", 2, True),
)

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

# SAIF needs the netlist's underscore names, which Verilator leaves out of
# traces by default
TRACE_FLAGS = ["--trace-saif", "--trace-underscore"]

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


def netlist_digest(netlist):
    return hashlib.sha1(netlist.read_bytes()).hexdigest()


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


# The ICG cells have their own model in dv/gate for both simulators
def sequential_without_gates(library, folder):
    text = pathlib.Path(library["SEQ"]).read_text()
    kept, count = re.subn(r"^module\s+ICG\w*\s*\(.*?^endmodule\s*$", "", text, flags=re.M | re.S)
    if count == 0:
        raise Failed("no ICG cell in the library's sequential models")
    path = pathlib.Path(folder) / pathlib.Path(library["SEQ"]).name
    path.write_text(kept)
    library["SEQ"] = str(path)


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
    common = [library[kind] for kind in ("AO", "INVBUF", "OA", "SIMPLE", "empty")] + MACROS + [GATES]
    for simulator, files in (("Icarus", common + [library["SEQ"]]), ("Verilator", common + [FLOPS])):
        missing = sorted(set(used) - modules_in(files))
        if missing:
            raise Failed(f"no {simulator} model of cells {', '.join(missing[:8])}")
    macros = {cell: count for cell, count in used.items() if cell.startswith("fake")}
    gates = {cell: count for cell, count in used.items() if cell.startswith("ICG")}
    return sum(used.values()), macros, gates


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

def reset_check(netlist, library):
    image = OUT / "reset.vvp"
    models = [library[kind] for kind in ("AO", "INVBUF", "OA", "SIMPLE", "SEQ", "empty")]
    run(["iverilog", "-g2012", "-I", "rtl/common", "-s", "tb_gate_reset", "-o", str(image),
         *PACKAGES, "dv/gate/tb_gate_reset.sv", str(netlist), *models, GATES, *MACROS],
        OUT / "reset_compile.log", timeout=COMPILE_TIMEOUT)
    text = run(["vvp", "-n", str(image)], OUT / "reset.log")
    return verdict(text, "reset check")


def make_cases(name, count, seed, n_log2, list_sizes):
    env = dict(os.environ, GW_BUILD="layout", PYTHONPATH=str(ROOT / "model"))
    cases = OUT / "cases" / name
    run([sys.executable, "-m", "gwmodel.cases", "core", "--build", "layout", "--count", str(count),
         "--seed", str(seed), "--shortcuts", "random", "--n-log2", n_log2,
         "--list-sizes", list_sizes, "--out", str(cases)], OUT / f"cases_{name}.log", env=env)
    return cases / "core.txt"


def build_image(name, sources, flags):
    mdir = OUT / f"core_{name}"
    shutil.rmtree(mdir, ignore_errors=True)
    run(["verilator", *VERILATOR_FLAGS, *flags, "-Mdir", str(mdir), "--top-module", "tb_core", *sources],
        OUT / f"core_{name}_compile.log", timeout=COMPILE_TIMEOUT)
    return mdir / "Vtb_core"


def core_run(image, name, cases, seed, extra=()):
    text = run([str(image), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                f"+cases={cases}", f"+seed={seed}", "+log", *extra], OUT / f"core_{name}.log")
    line = verdict(text, f"core test {name}")
    record = [line for line in text.splitlines() if line.startswith("log: ")]
    errors = [line for line in text.splitlines() if line.startswith("%Error")]
    return line, record, errors


# decisions, metrics, payload and finish cycles of two runs
def compare(reference, other, names):
    if reference[1] and reference[1] == other[1]:
        return True
    print(f"gatesim: {names[0]} and {names[1]} records differ ({len(reference[1])} and {len(other[1])} lines)")
    for mine, theirs in zip(reference[1], other[1]):
        if mine != theirs:
            print(f"  {names[0]}: {mine}\n  {names[1]}: {theirs}")
            break
    return False


# ----------------------------------------------------------------------------
# Activity dumps
# ----------------------------------------------------------------------------

def layout_period():
    found = re.search(r"^set clk_period\s+(\d+)\s*$", SDC.read_text(), re.M)
    if not found:
        raise Failed("no clk_period in syn/pnr/constraint.sdc")
    return int(found.group(1))


# The testbench clock runs at 2 time units, so the durations are rescaled to
# the layout clock for OpenSTA, which takes them as absolute times.
def retime(raw, saif, period_ps):
    text = raw.read_text()

    # Packages are top-level instances of their own, which the reader of
    # OpenSTA rejects, so only the testbench instance is kept.
    blocks = re.split(r"^(?= \(INSTANCE )", text, flags=re.M)
    header, instances = blocks[0], [block for block in blocks[1:] if block.startswith(" (INSTANCE tb_core\n")]
    if len(instances) != 1:
        raise Failed(f"{raw.name}: no single tb_core instance in the SAIF file")
    body = instances[0].rstrip()
    plain = re.sub(r"\\.", "", body)
    if plain.count(")") == plain.count("(") + 1:
        body = body[:-1].rstrip()
    elif plain.count(")") != plain.count("("):
        raise Failed(f"{raw.name}: the tb_core instance of the SAIF file is not closed")
    text = header + body + "\n)\n"

    scale = re.search(r"\(TIMESCALE\s+(\d+)\s*(fs|ps|ns|us)\)", text)
    top = re.search(r"\(INSTANCE tb_core\b(.*?)\(INSTANCE ", text, re.S)
    clock = re.search(r"^\s*\(clk \(T0 (\d+)\) \(T1 (\d+)\).*?\(TC (\d+)\)\)", top.group(1), re.M) if top else None
    if not scale or not clock or int(clock.group(3)) < 2:
        raise Failed(f"{raw.name}: no timescale or testbench clock in the SAIF file")

    # The testbench clock is a whole number of time units
    cycles = int(clock.group(3)) // 2
    period = round((int(clock.group(1)) + int(clock.group(2))) / cycles)
    factor = period_ps / period
    text = text.replace(scale.group(0), "(TIMESCALE 1ps)")
    text = re.sub(r"\((DURATION|T0|T1|TZ|TX|TB) (\d+)\)",
                  lambda match: f"({match.group(1)} {round(int(match.group(2)) * factor)})", text)
    saif.write_text(text)
    raw.unlink()
    return cycles


def activity_runs(opts, rtl_image, gate_image, period_ps):
    ACTIVITY.mkdir(parents=True, exist_ok=True)
    for stale in ACTIVITY.glob("*"):
        stale.unlink()
    rows = []
    failed = False
    for list_size in sorted({run[1] for run in ACTIVITY_RUNS}):
        cases = make_cases(f"l{list_size}", opts.power_count, opts.seed, opts.power_n_log2, str(list_size))
        rtl = core_run(rtl_image, f"rtl_l{list_size}", cases, opts.seed)
        failed |= not rtl[0].startswith("TEST PASSED")
        rows.append((f"rtl_l{list_size}", list_size, 0, "-", "-", rtl[0]))
        for name, size, forced in ACTIVITY_RUNS:
            if size != list_size:
                continue
            raw = ACTIVITY / f"{name}.raw.saif"
            extra = [f"+activity={raw}"] + (["+clk_on"] if forced else [])
            result = core_run(gate_image, f"gate_{name}", cases, opts.seed, extra)
            same = compare(rtl, result, ("RTL", f"netlist {name}"))
            if not raw.is_file():
                raise Failed(f"{name}: no activity file written")
            cycles = retime(raw, ACTIVITY / f"{name}.saif", period_ps)
            passed = result[0].startswith("TEST PASSED") and same
            failed |= not passed
            rows.append((name, size, int(forced), cycles, "equal" if same else "DIFFER", result[0]))
    return rows, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", default=os.environ.get("GATE_NETLIST") or None,
                        help="gate-level netlist of gw_core (default: the newest stage in build/pnr)")
    parser.add_argument("--count", type=int, default=4, help="jobs in the case file")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--n-log2", default="5,6,7", help="code lengths of the jobs, as log2 N")
    parser.add_argument("--list-sizes", default="2")
    parser.add_argument("--power-count", type=int, default=4, help="jobs in each activity run")
    parser.add_argument("--power-n-log2", default="7", help="code lengths of the activity runs, as log2 N")
    opts = parser.parse_args()

    OUT.mkdir(parents=True, exist_ok=True)
    failed = False
    try:
        source, netlist = find_netlist(opts.netlist)
        shown = source.relative_to(ROOT) if source.is_relative_to(ROOT) else source.name
        period_ps = layout_period()
        library = cell_models()
        with tempfile.TemporaryDirectory(prefix="gw_gatesim_") as folder:
            sequential_without_gates(library, folder)
            cells, macros, gates = check_cells(netlist, library)
            print(f"gatesim: netlist {shown}, {cells} cells, clock gates "
                  + (", ".join(f"{count} {cell}" for cell, count in sorted(gates.items())) or "none")
                  + ", macros " + ", ".join(f"{count} {cell}" for cell, count in sorted(macros.items())))

            line = reset_check(netlist, library)
        print(f"gatesim: reset from X, Icarus: {line}")
        failed |= not line.startswith("TEST PASSED")

        # RTL against netlist on the mixed case file
        cases = make_cases("mixed", opts.count, opts.seed, opts.n_log2, opts.list_sizes)
        print(f"gatesim: case file of {opts.count} jobs, N = 2^({opts.n_log2}), L = {opts.list_sizes}, "
              f"seed {opts.seed}")
        comb = [library[kind] for kind in ("AO", "INVBUF", "OA", "SIMPLE", "empty")]
        rtl_image = build_image("rtl", ["-f", "rtl/gw_layout.f", "dv/unit/core/tb_core.sv"], RTL_OPT)
        rtl = core_run(rtl_image, "rtl", cases, opts.seed)
        print(f"gatesim: tb_core on the RTL, Verilator: {rtl[0]}")
        gate_image = build_image("gate", ["+incdir+rtl/common", *PACKAGES, "dv/unit/core/tb_core.sv", DUMPER,
                                          str(netlist), *comb, FLOPS, GATES, *MACROS], GATE_OPT + TRACE_FLAGS)
        gate = core_run(gate_image, "gate", cases, opts.seed)
        print(f"gatesim: tb_core on the netlist, Verilator: {gate[0]}")
        for name, (line, record, errors) in (("RTL", rtl), ("netlist", gate)):
            failed |= not line.startswith("TEST PASSED")
            for error in errors[:5]:
                print(f"  {name}: {error}")
        if compare(rtl, gate, ("RTL", "netlist")):
            jobs = sum(1 for line in rtl[1] if " done at cycle " in line)
            print(f"gatesim: RTL and netlist records agree ({len(rtl[1])} lines, {jobs} finish cycles)")
        else:
            failed = True

        # Gated and forced clocks at each list size, with the activity of each run
        print(f"gatesim: activity runs of {opts.power_count} jobs, N = 2^({opts.power_n_log2}), "
              f"seed {opts.seed}, SAIF at {period_ps} ps in {ACTIVITY.relative_to(ROOT)}")
        rows, missed = activity_runs(opts, rtl_image, gate_image, period_ps)
        failed |= missed
        print(f"  {'run':<10} {'L':>2} {'clk_on_i':>8} {'cycles':>7}  {'records':<8} verdict")
        for name, size, forced, cycles, same, line in rows:
            print(f"  {name:<10} {size:>2} {forced:>8} {cycles:>7}  {same:<8} {line}")
        if not failed:
            (ACTIVITY / "netlist.txt").write_text(f"{netlist_digest(netlist)} {source}\n")
    except Failed as error:
        print(f"gatesim: {error}")
        return 1

    print("gatesim: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
