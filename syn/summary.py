#!/usr/bin/env python3
# ============================================================================
# summary.py : cells, macros and slack of one synthesis run
# ============================================================================

import argparse
import gzip
import math
import pathlib
import re
import sys

MACRO_PREFIX = "fake"
RESET_CHECKS = ("recovery", "removal")
TIMING_CLASSES = [
    ("reg2reg", "register to register", True),
    ("macro_out", "out of RAM macro", False),
    ("macro_in", "into RAM macro", False),
    ("input", "input port to register", True),
    ("output", "register to output port", True),
    ("through", "input port to output port", False),
    ("inside:top", "inside the top-level glue", False),
    ("boundary:top", "across the top-level glue", False),
]


class Missing(Exception):
    pass


# A slack printed as -0.0 was negative before rounding
def negative(value):
    return value < 0 or math.copysign(1.0, value) < 0


# ----------------------------------------------------------------------------
# Netlist and libraries
# ----------------------------------------------------------------------------

def read_netlist(path):
    text = pathlib.Path(path).read_text()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    text = re.sub(r"\(\*.*?\*\)", "", text, flags=re.S)
    modules = {}
    for match in re.finditer(r"\bmodule\s+(\\\S+|[\w$]+)\s*\((.*?)\bendmodule\b", text, re.S):
        name = match.group(1).lstrip("\\")
        body = match.group(2)
        instances = []
        for statement in body.split(";"):
            words = statement.split()
            if len(words) < 2 or words[0] in ("input", "output", "inout", "wire", "reg", "assign", "supply0",
                                              "supply1"):
                continue
            kind = words[0].lstrip("\\")
            instance = words[1].lstrip("\\")
            if "(" in statement and re.match(r"[\w$\\]", kind):
                instances.append((kind, instance))
        modules[name] = instances
    if not modules:
        raise Missing(f"no module in {path}")
    return modules


def read_areas(lib_files):
    areas = {}
    for lib in lib_files:
        path = pathlib.Path(lib)
        if not path.exists():
            raise Missing(f"library {lib} not found")
        opener = gzip.open if lib.endswith(".gz") else open
        with opener(path, "rt") as handle:
            cell = None
            for line in handle:
                found = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if found:
                    cell = found.group(1)
                    continue
                found = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
                if found and cell and cell not in areas:
                    areas[cell] = float(found.group(1))
    return areas


def tally(modules, areas, module, cache, boxes=()):
    if module in cache:
        return cache[module]
    cells = 0
    area = 0.0
    for kind, _ in modules.get(module, []):
        if kind in modules:
            sub_cells, sub_area = tally(modules, areas, kind, cache, boxes)
            cells += sub_cells
            area += sub_area
        elif kind in boxes:
            continue
        else:
            if kind not in areas:
                raise Missing(f"cell {kind} has no area in the libraries")
            cells += 1
            area += areas[kind]
    cache[module] = (cells, area)
    return cells, area


def macros_under(modules, module, prefix):
    found = []
    for kind, instance in modules.get(module, []):
        path = f"{prefix}{instance}"
        if kind in modules:
            found += macros_under(modules, kind, path + "/")
        elif kind.startswith(MACRO_PREFIX):
            found.append((prefix.rstrip("/"), kind))
    return found


def unit_rows(modules, areas, top, boxes=()):
    rows = []
    cache = {}
    total = tally(modules, areas, top, cache, boxes)
    rows.append((top, top, total[0], total[1]))
    for kind, instance in modules[top]:
        if kind in modules:
            cells, area = tally(modules, areas, kind, cache, boxes)
            rows.append((f"  {instance}", kind.split("$")[0], cells, area))
        elif kind in boxes:
            rows.append((f"  {instance}", kind, None, None))
    return rows


def unit_name(instance):
    found = re.match(r"([^./]+)[./]", instance)
    return found.group(1) if found else "top"


def unit_groups(modules, areas, top, box_modules):
    """Cells of the top grouped by unit, the name up to the first dot,
    because the flow flattens small units into the top."""
    groups = {}
    cache = {}
    for kind, instance in modules[top]:
        if kind in box_modules:
            unit, module = instance, kind
            cells, area = tally(box_modules[kind], areas, kind, {})
        elif kind in modules:
            unit = unit_name(instance) if re.search(r"[./]", instance) else instance
            module = kind.split("$")[0] if unit == instance else ""
            cells, area = tally(modules, areas, kind, cache)
        else:
            if kind not in areas:
                raise Missing(f"cell {kind} has no area in the libraries")
            unit, module = unit_name(instance), ""
            cells, area = 1, areas[kind]
        row = groups.setdefault(unit, [module, 0, 0.0])
        row[1] += cells
        row[2] += area
    return groups


# ----------------------------------------------------------------------------
# Timing reports
# ----------------------------------------------------------------------------

TAGGED_LINES = re.compile(r"GW_CORNER \S+|GW_PATH \S+ .+|GW_RESET (pins|recovery|removal) \S.*"
                          r"|GW_[TW]NS \S+|GW_MODEL \S+")


def read_timing(path, corner):
    text = pathlib.Path(path).read_text()
    found = re.search(r"^Error.*$", text, re.M)
    if found:
        raise Missing(f"{path} holds an error of OpenSTA: {found.group(0)}")
    for line in text.splitlines():
        if line.startswith("GW_") and not TAGGED_LINES.fullmatch(line):
            raise Missing(f"unparsed timing line in {path}: {line}")
    found = re.search(r"^GW_CORNER (\S+)$", text, re.M)
    if not found or found.group(1) != corner:
        raise Missing(f"{path} is not a timing report of corner {corner}")

    paths = {}
    for match in re.finditer(r"^GW_PATH (\S+) (.*)$", text, re.M):
        paths[match.group(1)] = path_value(match, path)

    resets = {}
    found = re.search(r"^GW_RESET pins (\d+)$", text, re.M)
    if not found:
        raise Missing(f"GW_RESET pins line missing from {path}")
    resets["pins"] = int(found.group(1))
    for check in RESET_CHECKS:
        found = re.search(rf"^GW_RESET {check} (.*)$", text, re.M)
        if not found:
            raise Missing(f"GW_RESET {check} line missing from {path}")
        resets[check] = path_value(found, path)

    totals = {}
    if corner == "WC":
        for tag in ("TNS", "WNS"):
            found = re.search(rf"^GW_{tag} (\S+)$", text, re.M)
            if not found:
                raise Missing(f"GW_{tag} line missing from {path}")
            if found.group(1) == "none":
                raise Missing(f"no constrained path in {path}")
            totals[tag] = number(found.group(1), found.group(0))
    return paths, resets, totals


def number(text, line):
    try:
        value = float(text)
    except ValueError:
        value = math.nan
    if not math.isfinite(value):
        raise Missing(f"unparsed timing line: {line}")
    return value


def path_value(match, path):
    rest = match.group(match.lastindex).split()
    if rest == ["none"]:
        return None
    if len(rest) != 3:
        raise Missing(f"unparsed timing line in {path}: {match.group(0)}")
    return (number(rest[0], match.group(0)), rest[1], rest[2])


def reset_errors(resets, corner, where):
    if resets["pins"] == 0:
        return [f"no asynchronous reset pin in {where}"]
    errors = []
    for check in RESET_CHECKS:
        found = resets[check]
        if found is None:
            errors.append(f"reset {check} at {corner} has no path in {where}")
        elif negative(found[0]):
            errors.append(f"reset {check} slack {found[0]:.1f} ps at {corner} in {where}")
    return errors


def path_row(label, found):
    if found is None:
        return f"{label:<44} {'no path':>9}"
    slack, start, end = found
    return f"{label:<44} {slack:>9.1f}  {start} -> {end}"


def slack_cell(found):
    text = "no path" if found is None else f"{found[0]:.1f}"
    return f" {text:>12}"


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--timing", required=True, help="timing report at WC")
    parser.add_argument("--timing-bc", required=True, help="reset timing report at BC")
    parser.add_argument("--libs", required=True, help="space-separated Liberty files")
    parser.add_argument("--blackboxes", default="", help="space-separated units timed as models")
    parser.add_argument("--box-netlists", default="", help="netlists of their own runs, in the same order")
    parser.add_argument("--box-timing", default="", help="WC reports of their own runs, in the same order")
    parser.add_argument("--box-timing-bc", default="", help="BC reports of their own runs, in the same order")
    opts = parser.parse_args()

    boxes = opts.blackboxes.split()
    box_nets = dict(zip(boxes, opts.box_netlists.split()))
    box_reports = dict(zip(boxes, opts.box_timing.split()))
    box_reports_bc = dict(zip(boxes, opts.box_timing_bc.split()))
    try:
        areas = read_areas(opts.libs.split())
        modules = read_netlist(opts.netlist)
        if opts.top not in modules:
            raise Missing(f"top {opts.top} not in {opts.netlist}")
        paths, resets, totals = read_timing(opts.timing, "WC")
        _, resets_bc, _ = read_timing(opts.timing_bc, "BC")
        box_modules = {}
        box_runs = {}
        for box in boxes:
            if box not in box_nets or box not in box_reports or box not in box_reports_bc:
                raise Missing(f"no netlist or timing reports given for {box}")
            box_modules[box] = read_netlist(box_nets[box])
            if box not in box_modules[box]:
                raise Missing(f"{box} not in {box_nets[box]}")
            box_paths, box_resets, box_totals = read_timing(box_reports[box], "WC")
            _, box_resets_bc, _ = read_timing(box_reports_bc[box], "BC")
            box_runs[box] = (box_paths, box_resets, box_totals, box_resets_bc)
    except (Missing, OSError) as error:
        print(f"summary: {error}")
        return 1

    errors = []
    print(f"Synthesis summary of {opts.top}")
    print()
    units = []
    print(f"{'Unit':<34} {'Module':<22} {'Cells':>10} {'Area um2':>12}")
    if boxes:
        groups = unit_groups(modules, areas, opts.top, box_modules)
        for unit, (kind, cells, area) in sorted(groups.items()):
            if unit != "top":
                units.append((unit, kind))
            print(f"{unit:<34} {kind:<22} {cells:>10,} {area:>12,.1f}")
        cells = sum(row[1] for row in groups.values())
        area = sum(row[2] for row in groups.values())
        print(f"{'total':<34} {'':<22} {cells:>10,} {area:>12,.1f}")
    else:
        for name, kind, cells, area in unit_rows(modules, areas, opts.top):
            print(f"{name:<34} {kind:<22} {cells:>10,} {area:>12,.1f}")
    print()
    macros = macros_under(modules, opts.top, "")
    for name, kind in units:
        if kind in boxes:
            macros += macros_under(box_modules[kind], kind, f"{name}/")
    print(f"{'RAM instance':<58} {'Macro':<20} {'Count':>5} {'Area um2':>10}")
    if not macros:
        print("no RAM macros")
    grouped = {}
    for owner, kind in macros:
        grouped[(owner, kind)] = grouped.get((owner, kind), 0) + 1
    for (owner, kind), count in sorted(grouped.items()):
        print(f"{owner:<58} {kind:<20} {count:>5} {count * areas[kind]:>10,.1f}")

    # Worst paths of the run
    print()
    print(f"{'Worst path':<44} {'Slack ps':>9}  Start -> end")
    # The macro classes are due wherever the run's own netlist holds a macro
    own_macros = bool(macros_under(modules, opts.top, ""))
    rows = [(paths, tag, label, required or (own_macros and tag.startswith("macro")))
            for tag, label, required in TIMING_CLASSES]
    for name, kind in units:
        if kind in boxes:
            rows.append((box_runs[kind][0], "reg2reg", f"inside {name} (own run)", True))
        else:
            rows.append((paths, f"inside:{name}", f"inside {name}", True))
        rows.append((paths, f"boundary:{name}", f"across {name} boundary", True))
    for found, tag, label, required in rows:
        if tag not in found:
            if required:
                errors.append(f"timing class {tag} of {label} missing")
            continue
        if found[tag] is None and required:
            errors.append(f"no path {label}")
        print(path_row(label, found[tag]))
    for corner, run in (("WC", resets), ("BC", resets_bc)):
        for check in RESET_CHECKS:
            print(path_row(f"reset {check} at {corner}", run[check]))
        errors += reset_errors(run, corner, opts.top)
    print(f"{'worst slack, all paths':<44} {totals['WNS']:>9.1f}")
    print(f"{'total negative slack':<44} {totals['TNS']:>9.1f}")
    if negative(totals["WNS"]):
        errors.append(f"worst slack {totals['WNS']:.1f} ps at WC")

    # Own runs of the modelled units
    if boxes:
        print()
        print(f"{'Own run':<22} {'Worst slack':>12} {'TNS':>12} {'Recovery WC':>12} {'Removal WC':>12} "
              f"{'Recovery BC':>12} {'Removal BC':>12}")
        for box in boxes:
            _, box_resets, box_totals, box_resets_bc = box_runs[box]
            print(f"{box:<22} {box_totals['WNS']:>12.1f} {box_totals['TNS']:>12.1f}"
                  f"{slack_cell(box_resets['recovery'])}{slack_cell(box_resets['removal'])}"
                  f"{slack_cell(box_resets_bc['recovery'])}{slack_cell(box_resets_bc['removal'])}")
            if negative(box_totals["WNS"]):
                errors.append(f"worst slack {box_totals['WNS']:.1f} ps at WC in the own run of {box}")
            errors += reset_errors(box_resets, "WC", f"the own run of {box}")
            errors += reset_errors(box_resets_bc, "BC", f"the own run of {box}")
        print()
        print(f"The units {' '.join(boxes)} are timed with the Liberty models that OpenSTA writes from their")
        print("netlists at WC. Hold across their boundaries is not checked here, only where a layout runs,")
        print("and the recovery and removal of their own reset pins come from their own runs.")

    for error in errors:
        print(f"summary: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Missing as error:
        print(f"summary: {error}")
        sys.exit(1)
