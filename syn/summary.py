#!/usr/bin/env python3
# ============================================================================
# summary.py : cells, macros and slack of one synthesis run
# ============================================================================

import argparse
import gzip
import pathlib
import re
import sys

MACRO_PREFIX = "fake"
# The reset synchronizer's paths are false paths in the SDC.
UNTIMED_UNITS = ("u_rst_sync",)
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

def read_timing(path):
    text = pathlib.Path(path).read_text()
    paths = {}
    for match in re.finditer(r"^GW_PATH (\S+) (.*)$", text, re.M):
        tag, rest = match.group(1), match.group(2).split()
        if rest == ["none"]:
            paths[tag] = None
        elif len(rest) == 3:
            paths[tag] = (float(rest[0]), rest[1], rest[2])
        else:
            raise Missing(f"unparsed timing line: {match.group(0)}")
    totals = {}
    for tag in ("TNS", "WNS"):
        found = re.search(rf"^GW_{tag} (-?[0-9.]+)$", text, re.M)
        if not found:
            raise Missing(f"GW_{tag} line missing from {path}")
        totals[tag] = float(found.group(1))
    return paths, totals


def path_row(label, found):
    if found is None:
        return f"{label:<44} {'no path':>9}"
    slack, start, end = found
    return f"{label:<44} {slack:>9.1f}  {start} -> {end}"


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--timing", required=True)
    parser.add_argument("--libs", required=True, help="space-separated Liberty files")
    parser.add_argument("--blackboxes", default="", help="space-separated units timed as models")
    parser.add_argument("--box-netlists", default="", help="netlists of their own runs, in the same order")
    parser.add_argument("--box-timing", default="", help="timing reports of their own runs, in the same order")
    opts = parser.parse_args()

    boxes = opts.blackboxes.split()
    box_nets = dict(zip(boxes, opts.box_netlists.split()))
    box_reports = dict(zip(boxes, opts.box_timing.split()))
    try:
        areas = read_areas(opts.libs.split())
        modules = read_netlist(opts.netlist)
        if opts.top not in modules:
            raise Missing(f"top {opts.top} not in {opts.netlist}")
        paths, totals = read_timing(opts.timing)
        box_modules = {}
        box_paths = {}
        for box in boxes:
            if box not in box_nets or box not in box_reports:
                raise Missing(f"no netlist or timing report given for {box}")
            box_modules[box] = read_netlist(box_nets[box])
            if box not in box_modules[box]:
                raise Missing(f"{box} not in {box_nets[box]}")
            box_paths[box], _ = read_timing(box_reports[box])
    except (Missing, OSError) as error:
        print(f"summary: {error}")
        return 1

    status = 0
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

    print()
    print(f"{'Worst path':<44} {'Slack ps':>9}  Start -> end")
    rows = [(paths, tag, label, required) for tag, label, required in TIMING_CLASSES]
    for name, kind in units:
        if kind in boxes:
            rows.append((box_paths[kind], "reg2reg", f"inside {name} (own run)", True))
        else:
            rows.append((paths, f"inside:{name}", f"inside {name}", name not in UNTIMED_UNITS))
        rows.append((paths, f"boundary:{name}", f"across {name} boundary", name not in UNTIMED_UNITS))
    for found, tag, label, required in rows:
        if tag not in found:
            if required:
                print(f"summary: timing class {tag} of {label} missing")
                status = 1
            continue
        if found[tag] is None and required:
            status = 1
        print(path_row(label, found[tag]))
    print(f"{'worst slack, all paths':<44} {totals['WNS']:>9.1f}")
    print(f"{'total negative slack':<44} {totals['TNS']:>9.1f}")
    if boxes:
        print()
        print(f"The units {' '.join(boxes)} are timed with the Liberty models that OpenSTA writes from their")
        print("netlists. The models hold setup at the slow corner only, so hold across their boundaries")
        print("is not checked here; it is checked only where a layout runs.")
        if totals["WNS"] < 0:
            print(f"summary: setup fails by {-totals['WNS']:.1f} ps")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
