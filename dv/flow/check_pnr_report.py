#!/usr/bin/env python3
# ============================================================================
# check_pnr_report.py : scripts/pnr_report.py on fabricated layout reports
# ============================================================================

import pathlib
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
REPORT = ROOT / "scripts" / "pnr_report.py"
BASE = pathlib.Path("asap7") / "gw_core_layout" / "base"

# ----------------------------------------------------------------------------
# Report text
# ----------------------------------------------------------------------------

ENDS = {
    "setup": ("u_path.row_q_reg", "rising edge-triggered flip-flop clocked by clk", "library setup time"),
    "hold": ("u_path.row_q_reg", "rising edge-triggered flip-flop clocked by clk", "library hold time"),
    "gating setup": ("u_scl.u_gate.u_cell", "rising clock gating-check end-point clocked by clk",
                     "library setup time"),
    "gating hold": ("u_scl.u_gate.u_cell", "rising clock gating-check end-point clocked by clk",
                    "library hold time"),
    "reset recovery": ("u_scl.lane_q_reg", "recovery check against rising-edge clock clk",
                       "library recovery time"),
    "reset removal": ("u_scl.lane_q_reg", "removal check against rising-edge clock clk", "library removal time"),
}

SLACKS = {
    ("WC", "setup"): 779.8, ("WC", "hold"): 33.6, ("BC", "setup"): 942.1, ("BC", "hold"): 17.1,
    ("WC", "gating setup"): 1122.7, ("WC", "gating hold"): 232.8,
    ("BC", "gating setup"): 1459.2, ("BC", "gating hold"): 110.3,
    ("WC", "reset recovery"): 1254.7, ("WC", "reset removal"): 118.8,
    ("BC", "reset recovery"): 1537.2, ("BC", "reset removal"): 66.0,
}


def path_text(check, slack, group="clk"):
    end, kind, library = ENDS[check]
    state = "VIOLATED" if slack.startswith("-") else "MET"
    return (f"Startpoint: u_select.info_q_reg (rising edge-triggered flip-flop clocked by clk)\n"
            f"Endpoint: {end} ({kind})\n"
            f"Path Group: {group}\n"
            f"Path Type: {'min' if check.endswith(('hold', 'removal')) else 'max'}\n\n"
            f"  Slew    Cap  Fanout   Delay    Time   Description\n"
            f"-----------------------------------------------------------------\n"
            f"                         0.0     0.0   clock clk (rise edge)\n"
            f"                       -12.0   592.0   {library}\n"
            f"-----------------------------------------------------------------\n"
            f"                               {slack}   slack ({state})\n\n\n")


def signoff_text():
    text = ""
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            text += f"\n=== corner {corner} {check}\n" + path_text(check, f"{SLACKS[(corner, check)]:.1f}")
    text += "\n=== clock gates 32\n"
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            key = (corner, f"gating {check}")
            text += f"\n=== corner {corner} gating {check}\n" + path_text(key[1], f"{SLACKS[key]:.1f}")
    text += "\n=== reset pins 1158\n"
    for corner in ("WC", "BC"):
        for check in ("recovery", "removal"):
            key = (corner, f"reset {check}")
            text += f"\n=== corner {corner} reset {check}\n" + path_text(key[1], f"{SLACKS[key]:.1f}")
    text += "\n=== unrouted nets 0\n=== core area 52323.8 um2\n"
    return text


ROUTE_LOG = """[INFO DRT-0195] Start 3rd optimization iteration.
[INFO DRT-0199]   Number of violations = 10.
[INFO DRT-0195] Start 4th optimization iteration.
[INFO DRT-0199]   Number of violations = 0.
"""

FINAL_LOG = """Cell type report:                       Count       Area
  Macro                                  15   20000.00
  Fill cell                            9000     300.00
  Tap cell                              800      10.00
  Total                               54329   22000.00
Design area 22000 um^2 36% utilization.
"""

FILES = {
    "reports/6_signoff.rpt": signoff_text(),
    "logs/5_2_route.log": ROUTE_LOG,
    "logs/6_report.log": FINAL_LOG,
}


def section(corner, check):
    return f"=== corner {corner} {check}\n" + path_text(check, f"{SLACKS[(corner, check)]:.1f}")


# ----------------------------------------------------------------------------
# Cases: name, edits (file, old text, new text), failure text or None
# ----------------------------------------------------------------------------

CASES = [("routed layout passes", [], None)]

# Every check at every corner
for corner, check in SLACKS:
    CASES.append((f"negative {check} at {corner}",
                  [("reports/6_signoff.rpt", section(corner, check),
                    f"=== corner {corner} {check}\n" + path_text(check, "-2.5"))],
                  f"{check} worst slack {corner}"))
    CASES.append((f"{check} section missing at {corner}",
                  [("reports/6_signoff.rpt", section(corner, check), "")], f"no {check} path for corner {corner}"))

CASES += [
    ("violation rounded to -0.0", [("reports/6_signoff.rpt", section("BC", "hold"),
                                    "=== corner BC hold\n" + path_text("hold", "-0.0"))], "hold worst slack BC"),
    ("positive slack marked VIOLATED", [("reports/6_signoff.rpt", section("WC", "setup"),
                                         section("WC", "setup").replace("(MET)", "(VIOLATED)"))],
     "setup worst slack WC"),
    ("second path group negative", [("reports/6_signoff.rpt", section("WC", "setup"),
                                      section("WC", "setup") + path_text("gating setup", "-1.0", "gating"))],
     "setup worst slack WC"),
    ("reset section without a path", [("reports/6_signoff.rpt", section("WC", "reset removal"),
                                       "=== corner WC reset removal\nNo paths found.\n")],
     "no reset removal path for corner WC"),
    ("setup section without a path", [("reports/6_signoff.rpt", section("BC", "setup"),
                                       "=== corner BC setup\nNo paths found.\n")],
     "corner BC setup section not parsed"),
    ("reset path that is not a removal check",
     [("reports/6_signoff.rpt", section("BC", "reset removal"),
       section("BC", "reset removal").replace("library removal time", "library hold time"))],
     "does not end at a removal check"),
    ("gating path that does not end at a clock gate",
     [("reports/6_signoff.rpt", section("WC", "gating hold"),
       section("WC", "gating hold").replace("clock gating-check end-point", "edge-triggered flip-flop"))],
     "does not end at a clock gate"),
    ("path without a slack line",
     [("reports/6_signoff.rpt", section("WC", "reset recovery"),
       section("WC", "reset recovery").replace("slack (MET)", "slack"))], "path not parsed"),
    ("slack that is not a number",
     [("reports/6_signoff.rpt", "1254.7   slack", "12.54.7   slack")], "path not parsed"),
    ("path without a start point",
     [("reports/6_signoff.rpt", section("BC", "gating setup"),
       section("BC", "gating setup").replace("Startpoint: u_select.info_q_reg", "Startpoint: "))],
     "path not parsed"),
    ("no clock gate", [("reports/6_signoff.rpt", "=== clock gates 32", "=== clock gates 0")], "clock gates"),
    ("no reset pin", [("reports/6_signoff.rpt", "=== reset pins 1158", "=== reset pins 0")],
     "asynchronous reset pins"),
    ("reset pin count missing", [("reports/6_signoff.rpt", "=== reset pins 1158\n", "")], "reset pins"),
    ("unrouted net", [("reports/6_signoff.rpt", "=== unrouted nets 0", "=== unrouted nets 3")], "unrouted nets"),
    ("core area missing", [("reports/6_signoff.rpt", "=== core area 52323.8 um2\n", "")], "core area"),
    ("router violations left", [("logs/5_2_route.log", "violations = 0.", "violations = 4.")],
     "detailed-route DRC"),
    ("router violation count missing", [("logs/5_2_route.log", None, "[INFO DRT-0180] Post processing.\n")],
     "Number of violations"),
    ("route log missing", [("logs/5_2_route.log", None, None)], "5_2_route.log not found"),
    ("sign-off report missing", [("reports/6_signoff.rpt", None, None)], "6_signoff.rpt not found"),
    ("no cell type report", [("logs/6_report.log", "Cell type report:", "Cell report:")], "no cell type report"),
    ("no macro line", [("logs/6_report.log", "  Macro    ", "  Block    ")], "no 'Macro' line"),
    ("design area missing", [("logs/6_report.log", "Design area 22000 um^2 36% utilization.\n", "")],
     "Design area"),
]


def run_case(name, edits, failure):
    with tempfile.TemporaryDirectory() as folder:
        work = pathlib.Path(folder)
        for file_name, text in FILES.items():
            kind, leaf = file_name.split("/")
            path = work / kind / BASE / leaf
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
        for file_name, old, new in edits:
            kind, leaf = file_name.split("/")
            path = work / kind / BASE / leaf
            if new is None:
                path.unlink()
            elif old is None:
                path.write_text(new)
            else:
                text = path.read_text()
                if old not in text:
                    return f"{name}: edit text not found in {file_name}"
                path.write_text(text.replace(old, new))
        run = subprocess.run([sys.executable, str(REPORT), str(work)], capture_output=True, text=True, timeout=60)
    output = run.stdout + run.stderr
    if "Traceback" in output:
        return f"{name}: pnr_report.py crashed\n{output}"
    if failure is None:
        if run.returncode != 0 or "sign-off met" not in output:
            return f"{name}: exit {run.returncode}, expected a pass\n{output}"
        return None
    if run.returncode == 0:
        return f"{name}: passed, expected a failure with '{failure}'\n{output}"
    if failure not in output:
        return f"{name}: failed without '{failure}'\n{output}"
    return None


failures = []
for case in CASES:
    problem = run_case(*case)
    print(f"{'FAIL' if problem else 'ok  '} {case[0]}")
    if problem:
        failures.append(problem)

for text in failures:
    print("failure:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
