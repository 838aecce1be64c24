#!/usr/bin/env python3
# ============================================================================
# power.py : gw_core power per gate-level activity run
# ============================================================================

import argparse
import hashlib
import math
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
OUT = ROOT / "build" / "power"
ACTIVITY = ROOT / "build" / "gatesim" / "activity"
RESULTS = ROOT / "build" / "pnr" / "results" / "asap7" / "gw_core_layout" / "base"

RUNS = (
    ("l1_gated",  1, 0),
    ("l1_forced", 1, 1),
    ("l2_gated",  2, 0),
    ("l2_forced", 2, 1),
)
GROUPS = ("Sequential", "Combinational", "Clock", "Macro", "Total")
SCOPE = "tb_core/dut"
STA_TIMEOUT = 1800

STA_SCRIPT = """\
foreach lib {{{libs}}} {{
  read_liberty $lib
}}
read_verilog {{{netlist}}}
link_design gw_core
read_sdc {{{sdc}}}
{parasitics}
puts "GW_CLOCK [get_property [lindex [all_clocks] 0] period]"
read_saif -scope {scope} {{{saif}}}
report_activity_annotation
report_power -digits 6
"""

ROUTED = """\
read_spef {{{spef}}}
set_propagated_clock [all_clocks]"""


class Failed(Exception):
    pass


def need(path, what):
    if not path.is_file():
        raise Failed(f"no {what} {path}")
    return path


def clock_period(saif):
    """Period of the core clock in a SAIF file written by gatesim, in ps."""
    text = saif.read_text()
    scale = re.search(r"\(TIMESCALE\s+1\s*ps\)", text)
    duration = re.search(r"\(DURATION (\d+)\)", text)
    dut = re.search(r"\(INSTANCE dut\b(.*?)\(INSTANCE ", text, re.S)
    clock = re.search(r"^\s*\(clk_i \(T0 \d+\).*?\(TC (\d+)\)\)", dut.group(1), re.M) if dut else None
    if not (scale and duration and clock) or int(clock.group(1)) < 2:
        raise Failed(f"{saif.name}: no 1 ps timescale, duration or clk_i toggles")
    return int(duration.group(1)) / (int(clock.group(1)) // 2)


# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------

def analyze(name, saif, opts):
    script = OUT / f"{name}.tcl"
    log = OUT / f"{name}.log"
    parasitics = ROUTED.format(spef=opts.spef) if opts.spef else "# no parasitics, ideal clock"
    script.write_text(STA_SCRIPT.format(libs=" ".join(str(lib) for lib in opts.libs), netlist=opts.netlist, sdc=opts.sdc,
                                        parasitics=parasitics, scope=SCOPE, saif=saif))
    try:
        result = subprocess.run(["sta", "-no_init", "-exit", str(script)], capture_output=True, text=True,
                                timeout=STA_TIMEOUT)
    except subprocess.TimeoutExpired:
        raise Failed(f"{name}: sta timed out after {STA_TIMEOUT} s")
    text = result.stdout + result.stderr
    log.write_text(text)
    shown = log.relative_to(ROOT) if log.is_relative_to(ROOT) else log
    if result.returncode != 0 or re.search(r"^Error", text, re.M):
        raise Failed(f"{name}: sta failed, see {shown}")

    clock = re.search(r"^GW_CLOCK ([\d.]+)$", text, re.M)
    annotated = re.search(r"^saif\s+(\d+)$", text, re.M)
    missing = re.search(r"^unannotated\s+(\d+)$", text, re.M)
    if not (clock and annotated and missing):
        raise Failed(f"{name}: no clock period or annotation counts in {shown}")
    figures = {"clock": float(clock.group(1)), "annotated": int(annotated.group(1)),
               "unannotated": int(missing.group(1))}
    if figures["annotated"] == 0:
        raise Failed(f"{name}: no pin of the netlist is annotated from {saif.name}")

    # Internal, switching, leakage and total power in W
    number = r"(-?\d+(?:\.\d+)?(?:e[-+]\d+)?)"
    for group in GROUPS:
        row = re.search(rf"^{group}\s+{number}\s+{number}\s+{number}\s+{number}\s", text, re.M)
        if not row:
            raise Failed(f"{name}: no {group} row in the power report, see {shown}")
        total = float(row.group(4))
        if not math.isfinite(total) or total < 0.0:
            raise Failed(f"{name}: {group} power {row.group(4)} is not a power")
        figures[group] = total
    return figures


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", default=str(RESULTS / "6_final.v"))
    parser.add_argument("--spef", default=str(RESULTS / "6_final.spef"),
                        help="parasitics of the netlist, or none for an unrouted netlist")
    parser.add_argument("--sdc", default=str(ROOT / "syn" / "pnr" / "constraint.sdc"))
    parser.add_argument("--libs", required=True, help="Liberty files of the corner, space separated")
    parser.add_argument("--activity", default=str(ACTIVITY), help="folder of the gatesim SAIF files")
    opts = parser.parse_args()

    OUT.mkdir(parents=True, exist_ok=True)
    rows = []
    try:
        netlist = need(pathlib.Path(opts.netlist).resolve(), "netlist")
        opts.netlist = netlist
        opts.spef = None if opts.spef == "none" else need(pathlib.Path(opts.spef).resolve(), "parasitics file")
        opts.sdc = need(pathlib.Path(opts.sdc).resolve(), "constraints file")
        opts.libs = [need(pathlib.Path(lib), "Liberty file") for lib in opts.libs.split()]
        if not opts.libs:
            raise Failed("no Liberty files given")

        # The dumps name pins of the netlist they were simulated on
        activity = pathlib.Path(opts.activity)
        source = need(activity / "netlist.txt", "record of the simulated netlist").read_text().split()
        if not source or source[0] != hashlib.sha1(netlist.read_bytes()).hexdigest():
            raise Failed(f"the activity in {activity} was simulated on another netlist, run make gatesim "
                         f"GATE_NETLIST={opts.netlist} first")

        for name, list_size, forced in RUNS:
            saif = need(activity / f"{name}.saif", "activity file")
            figures = analyze(name, saif, opts)
            period = clock_period(saif)
            if abs(period - figures["clock"]) > 0.01 * figures["clock"]:
                raise Failed(f"{name}: clock period {period:.1f} ps in the SAIF file, "
                             f"{figures['clock']:.1f} ps in the constraints")
            rows.append((name, list_size, forced, figures))
    except Failed as error:
        print(f"power: {error}")
        return 1

    print(f"power: {netlist.name} " + (f"with {opts.spef.name}" if opts.spef else "without parasitics")
          + f", {rows[0][3]['clock']:.0f} ps clock, {len(opts.libs)} Liberty files")
    heads = ("total mW", "clock mW", "sequential mW", "combinational mW", "macro mW", "pins annotated")
    print(f"{'run':<10} {'L':>2} {'clk_on_i':>8}  " + "  ".join(heads))
    for name, list_size, forced, figures in rows:
        values = [f"{figures[group] * 1e3:.3f}" for group in ("Total", "Clock", "Sequential", "Combinational", "Macro")]
        values.append(f"{figures['annotated']}/{figures['annotated'] + figures['unannotated']}")
        print(f"{name:<10} {list_size:>2} {forced:>8}  "
              + "  ".join(f"{value:>{len(head)}}" for value, head in zip(values, heads)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
