#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : sign-off figures of the routed gw_core layout
# ============================================================================

import pathlib
import re
import sys

PLATFORM = "asap7"
NICKNAME = "gw_core_layout"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "gating setup", "gating hold", "reset recovery", "reset removal")
LIBRARY_CHECK = {"reset recovery": "library recovery time", "reset removal": "library removal time"}


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} not found")
    return path.read_text(errors="replace")


def last_match(pattern, text, where):
    found = re.findall(pattern, text, re.M)
    if not found:
        raise Missing(f"no '{pattern}' in {where}")
    return found[-1]


# ----------------------------------------------------------------------------
# Sections
# ----------------------------------------------------------------------------

def corner_paths(text):
    paths = {}
    sections = re.split(r"^=== ", text, flags=re.M)
    for section in sections:
        head = re.match(r"corner (\w+) ((?:gating |reset )?(?:setup|hold|recovery|removal))\s*$",
                        section.splitlines()[0] if section else "")
        if not head:
            continue
        corner, check = head.group(1), head.group(2)
        own_pins = check.startswith(("gating", "reset"))
        key = (corner, check)
        # One path per path group, so the section's worst is the least slack.
        # A path fails on a negative slack or on VIOLATED, because -0.0 can be
        # either.
        found = []
        for path in re.split(r"^(?=Startpoint: )", section, flags=re.M)[1:]:
            start = re.search(r"^Startpoint: (\S+)", path, re.M)
            end = re.search(r"^Endpoint: (\S+)", path, re.M)
            slack = re.search(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)", path, re.M)
            if not (start and end and slack):
                raise Missing(f"corner {corner} {check} path not parsed")
            value = float(slack.group(1))
            found.append((value, start.group(1), end.group(1), value < 0.0 or slack.group(2) == "VIOLATED"))
        if own_pins and not found:
            continue
        if not found:
            raise Missing(f"corner {corner} {check} section not parsed")
        if check.startswith("gating") and "clock gating-check end-point" not in section:
            raise Missing(f"corner {corner} {check} path does not end at a clock gate")
        if check in LIBRARY_CHECK and LIBRARY_CHECK[check] not in section:
            raise Missing(f"corner {corner} {check} path does not end at a {check.split()[1]} check")
        slack, start, end, _ = min(found)
        paths[key] = (slack, start, end, any(path[3] for path in found))
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in paths:
                raise Missing(f"no {check} path for corner {corner} in 6_signoff.rpt")
    return paths


def cell_usage(text):
    table = text[text.rfind("Cell type report"):] if "Cell type report" in text else ""
    if not table:
        raise Missing("no cell type report in 6_report.log")
    counts = {}
    for name in ("Macro", "Fill cell", "Tap cell", "Total"):
        found = re.search(rf"^\s*{name}\s+(\d+)\s", table, re.M)
        if found:
            counts[name] = int(found.group(1))
    for name in ("Macro", "Total"):
        if name not in counts:
            raise Missing(f"no '{name}' line in the cell type report")
    return counts


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def main():
    work = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/pnr")
    logs = work / "logs" / PLATFORM / NICKNAME / "base"
    reports = work / "reports" / PLATFORM / NICKNAME / "base"

    try:
        signoff = read(reports / "6_signoff.rpt")
        paths = corner_paths(signoff)
        gates = int(last_match(r"^=== clock gates (\d+)$", signoff, "6_signoff.rpt"))
        reset_pins = int(last_match(r"^=== reset pins (\d+)$", signoff, "6_signoff.rpt"))
        unrouted = int(last_match(r"^=== unrouted nets (\d+)$", signoff, "6_signoff.rpt"))
        core_area = float(last_match(r"^=== core area ([\d.]+) um2$", signoff, "6_signoff.rpt"))

        route_log = read(logs / "5_2_route.log")
        drc = int(last_match(r"Number of violations = (\d+)", route_log, "5_2_route.log"))

        final_log = read(logs / "6_report.log")
        cells = cell_usage(final_log)
        area, util = last_match(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization", final_log, "6_report.log")
    except Missing as error:
        print(f"pnr: {error}")
        return 1

    std_cells = cells["Total"] - cells["Macro"] - cells.get("Fill cell", 0) - cells.get("Tap cell", 0)
    rows = []
    for check in CHECKS:
        for corner in CORNERS:
            slack, start, end, failed = paths[(corner, check)]
            rows.append((f"{check} worst slack {corner}", f"{slack:.1f} ps", not failed))
    rows += [
        ("clock gates", str(gates), gates > 0),
        ("asynchronous reset pins", str(reset_pins), reset_pins > 0),
        ("detailed-route DRC", str(drc), drc == 0),
        ("unrouted nets", str(unrouted), unrouted == 0),
        ("standard cells", str(std_cells), None),
        ("macros", str(cells["Macro"]), None),
        ("core area", f"{core_area:.1f} um2", None),
        ("design area", f"{float(area):.1f} um2", None),
        ("utilization", f"{float(util):.1f} %", None),
    ]

    print(f"{'figure':<30} {'value':>14}  result")
    for name, value, ok in rows:
        state = "" if ok is None else ("met" if ok else "MISSED")
        print(f"{name:<30} {value:>14}  {state}")
    for (corner, check), (slack, start, end, failed) in sorted(paths.items()):
        if failed:
            print(f"failing {check} path {corner}: {start} -> {end}, slack {slack:.1f} ps")

    missed = [name for name, _, ok in rows if ok is False]
    print(f"pnr: {'sign-off met' if not missed else 'missed: ' + ', '.join(missed)}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
