#!/usr/bin/env python3
# ============================================================================
# coverage.py : coverage build, run, merge and report of the simulation tests
# ============================================================================

import argparse
import collections
import contextlib
import concurrent.futures
import hashlib
import json
import os
import pathlib
import re
import subprocess
import sys
import threading
import time
import tomllib

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "coverage"
COVER = ROOT / "dv" / "cover"
EXCLUSIONS = COVER / "exclusions.txt"

# Same flags as the test runner, plus coverage. Testbench files are switched
# off in coverage.vlt and filtered again in the report. The start-up code of
# a coverage image holds one insert per point, so it is compiled without
# optimization, which saves most of the compile time of a top-level image.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-O2",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0",
    "--coverage-line", "--coverage-toggle", "--coverage-user",
]
EXPR_FLAGS = ["--coverage-expr"]
COVER_FILES = ["dv/cover/coverage.vlt", "-f", "dv/cover/gw_cover.f"]

# coverage runs are slower than plain ones
TIMEOUT_SCALE = 3

# Cover points of the verification plan, section 3: for each row, where it
# must be hit, the tests that count for that place, and its cover points.
RM_ALL = ["rm_repeat_e_equal_n", "rm_repeat_e_above_n", "rm_puncture", "rm_shorten",
          "rm_shorten_below_boundary", "rm_puncture_above_boundary"]
RM_REC = RM_ALL[:4]
N_ALL = ["n_32", "n_64", "n_128", "n_256", "n_512", "n_1024"]
PC_ALL = ["uci_segmented", "pc_with_row_weight", "pc_without_row_weight"]
PLACES = {
    "recovery": ("recovery_",),
    "construction": ("construct_",),
    "encoder": ("enc_",),
    "core": ("core_", "scl_"),
    "core (small-cell)": ("core_smallcell", "scl_"),
    "sorter": ("path_", "formal_path_sort"),
    "top level": ("top_",),
}
PLAN = [
    ("Every rate-matching mode, E next to the puncture/shorten boundary, E above N", [
        ("recovery", "gw_cover_recovery", RM_REC),
        ("construction", "gw_cover_construct", RM_ALL),
        ("encoder", "gw_cover_enc", RM_ALL),
        ("top level", "gw_cover_construct", RM_ALL),
        ("top level", "gw_cover_recovery", RM_REC),
        ("top level", "gw_cover_enc", RM_ALL),
    ]),
    ("N = 32, 64, 128, 256, 512 and 1024", [
        ("core", "gw_cover_walk", N_ALL),
        ("construction", "gw_cover_construct", N_ALL),
        ("top level", "gw_cover_construct", N_ALL),
        ("top level", "gw_cover_walk", N_ALL),
    ]),
    ("L = 1, 2, 4 and 8", [
        ("core", "gw_cover_core", ["list_1", "list_2", "list_4", "list_8"]),
        ("top level", "gw_cover_core", ["list_1", "list_2", "list_4", "list_8"]),
    ]),
    ("Each node type taken as a shortcut and walked", [
        ("core", "gw_cover_walk", ["rate0_shortcut", "rate1_shortcut", "rep_shortcut",
                                   "rate0_walked", "rate1_walked", "rep_walked"]),
    ]),
    ("Sorter ties on metric, on parent slot and on bit", [
        ("sorter", "gw_cover_sort", ["tie_on_metric", "tie_decided_by_parent", "tie_decided_by_bit"]),
        ("core", "gw_cover_sort", ["tie_on_metric", "tie_decided_by_parent", "tie_decided_by_bit"]),
    ]),
    ("All paths failing CRC", [
        ("core", "gw_cover_core", ["all_paths_crc_fail"]),
        ("top level", "gw_cover_core", ["all_paths_crc_fail"]),
    ]),
    ("DCI with each of four RNTI list entries matching", [
        ("core", "gw_cover_core", ["dci_rnti_0", "dci_rnti_1", "dci_rnti_2", "dci_rnti_3"]),
        ("top level", "gw_cover_core", ["dci_rnti_0", "dci_rnti_1", "dci_rnti_2", "dci_rnti_3"]),
    ]),
    ("Segmented UCI and PC bits with and without the row-weight bit", [
        ("construction", "gw_cover_construct", PC_ALL),
        ("encoder", "gw_cover_enc", PC_ALL),
        ("core (small-cell)", "gw_cover_core", PC_ALL),
        ("top level", "gw_cover_construct", PC_ALL),
    ]),
    ("Pool full, completion ring full, ring wrap-around", [
        ("top level", "gw_cover_sched", ["pool_full"]),
        ("top level", "gw_cover_result", ["cpl_ring_full", "cpl_ring_wrap"]),
        ("top level", "gw_cover_fetch", ["desc_ring_wrap"]),
    ]),
    ("Memory error on each requester", [
        ("top level", "gw_cover_top", ["mem_err_desc_read", "mem_err_intake_read", "mem_err_intake_write",
                                       "mem_err_recovery_read", "mem_err_enc_read", "mem_err_enc_write",
                                       "mem_err_result_write"]),
    ]),
    ("Reset during a read burst, a write burst and a stream segment", [
        ("top level", "gw_cover_top", ["reset_in_read_burst", "reset_in_write_burst",
                                       "reset_in_stream_segment"]),
    ]),
]

BRANCH_ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
KINDS = ("line", "branch", "toggle", "expr")
RECORD = re.compile(r"^C '(.*)' (\d+)$")

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


def load_tests(selection, exact):
    tests, scripts = [], []
    for manifest in sorted(ROOT.glob("dv/**/tests.toml")):
        for test in tomllib.loads(manifest.read_text())["test"]:
            if exact:
                chosen = test["name"] in selection
            else:
                chosen = not selection or any(pattern in test["name"] for pattern in selection)
            if not chosen:
                continue
            if test.get("kind") == "script":
                scripts.append(test["name"])
                continue
            test.setdefault("args", [])
            test.setdefault("prep", [])
            test.setdefault("timeout", 900)
            test.setdefault("build", "handset")
            test.setdefault("filelists", [])
            tests.append(test)
    return tests, scripts


def image_key(test):
    return (test["build"], test["top"], tuple(test["filelists"]))


def local_paths(text):
    # case files of coverage runs stay under build/coverage
    return text.replace("build/cases/", "build/coverage/cases/")


def newest_source():
    # an image is built again when any source or file list changed
    paths = [*ROOT.glob("rtl/**/*"), *ROOT.glob("dv/**/*")]
    return max(path.stat().st_mtime for path in paths if path.is_file() and path.suffix in
               (".sv", ".svh", ".v", ".f", ".vlt"))


def compile_image(key, jobs, flags):
    build, top, filelists = key
    digest = hashlib.sha1(" ".join([*filelists, *flags]).encode()).hexdigest()[:8]
    mdir = BUILD / "img" / build / f"{top}_{digest}"
    cmd = ["verilator", *VERILATOR_FLAGS, *flags, "-j", str(jobs), "-Mdir", str(mdir),
           "--top-module", top, "-f", f"rtl/gw_{build}.f"]
    for filelist in filelists:
        cmd += ["-f", filelist.format(build=build)]
    cmd += COVER_FILES
    mdir.mkdir(parents=True, exist_ok=True)
    binary = mdir / f"V{top}"
    if binary.is_file() and binary.stat().st_mtime > newest_source():
        return binary, "", 0.0
    start = time.time()
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    (mdir / "compile.log").write_text(result.stdout + result.stderr)
    took = time.time() - start
    if result.returncode != 0:
        return None, (result.stdout[-2000:] + result.stderr[-4000:]).strip(), took
    return mdir / f"V{top}", "", took


def run_test(test, binary):
    name = test["name"]
    log = BUILD / "logs" / f"{name}.log"
    data = BUILD / "data" / f"{name}.dat"
    data.unlink(missing_ok=True)
    env = dict(os.environ, GW_BUILD=test["build"], PYTHONPATH=str(ROOT / "model"))
    timeout = test["timeout"] * TIMEOUT_SCALE
    text = ""
    start = time.time()
    try:
        for step in test["prep"]:
            prep = subprocess.run(local_paths(step.format(build=test["build"], name=name)), shell=True,
                                  cwd=ROOT, capture_output=True, text=True, env=env, timeout=timeout)
            text += prep.stdout + prep.stderr
            if prep.returncode != 0:
                log.write_text(text)
                return False, "case generation failed", time.time() - start
        args = [local_paths(a.format(build=test["build"], name=name)) for a in test["args"]]
        command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{test.get('seed', 1)}",
                   f"+verilator+coverage+file+{data}", *args]
        sim = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, env=env, timeout=timeout)
        text += sim.stdout + sim.stderr
    except subprocess.TimeoutExpired:
        log.write_text(text + "\nwall-clock time-out\n")
        return False, "wall-clock time-out", time.time() - start
    log.write_text(text)
    took = time.time() - start
    if sim.returncode != 0:
        return False, f"exit code {sim.returncode}", took
    if "TEST FAILED" in text or "%Error" in text or "Assertion failed" in text:
        return False, "failure reported", took
    if "TEST PASSED" not in text:
        return False, "no pass line", took
    if not data.is_file() or data.stat().st_size == 0:
        return False, "no coverage data file", took
    return True, "", took


def build_and_run(tests, jobs, flags):
    """Compile every image and run each test as soon as its image is ready.

    Every compile process and every run holds one job token. A top-level
    image compiles with two processes, and only one of them at a time.
    """
    tokens = threading.Semaphore(jobs)
    top_lock = threading.Lock()
    by_image = collections.defaultdict(list)
    for test in tests:
        by_image[image_key(test)].append(test)
    # top-level images first, they are the largest and run longest
    order = sorted(by_image, key=lambda key: (key[1] != "tb_top", key))
    runs = {}
    pending = []

    def one_run(test, binary):
        with tokens:
            runs[test["name"]] = run_test(test, binary)
        ok, why, seconds = runs[test["name"]]
        print(f"{'PASS' if ok else 'FAIL':4} {test['name']} {seconds:.0f} s {why}", flush=True)

    def one_image(key, runner):
        big = key[1] == "tb_top"
        width = min(2, jobs) if big else 1
        with top_lock if big else contextlib.nullcontext():
            for _ in range(width):
                tokens.acquire()
            try:
                binary, error, seconds = compile_image(key, width, flags)
            finally:
                for _ in range(width):
                    tokens.release()
        print(f"{'built' if binary else 'FAILED'} {key[0]} {key[1]} in {seconds:.0f} s", flush=True)
        if not binary:
            print(error, flush=True)
            for test in by_image[key]:
                runs[test["name"]] = (False, "compile failed", 0.0)
            return
        for test in by_image[key]:
            pending.append(runner.submit(one_run, test, binary))

    with concurrent.futures.ThreadPoolExecutor(max_workers=len(tests)) as runner:
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(order)) as builder:
            for future in [builder.submit(one_image, key, runner) for key in order]:
                future.result()
        for future in list(pending):
            future.result()
    return {test["name"]: runs[test["name"]] for test in tests}


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------


def parse_data(path):
    """Yield (fields, count) of every point; an unreadable line raises."""
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("# SystemC::Coverage"):
                continue
            match = RECORD.match(line)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line: {line[:120]!r}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise ValueError(f"{path}:{number}: unparsed field {item[:60]!r}")
                fields[key] = value
            for needed in ("f", "l", "page"):
                if needed not in fields:
                    raise ValueError(f"{path}:{number}: point without '{needed}'")
            yield fields, int(match.group(2))


def point_kind(fields):
    page = fields["page"].split("/", 1)[0]
    if page == "v_line":
        return "branch" if fields.get("o") in BRANCH_ARMS else "line"
    if page == "v_branch":
        return "branch"
    if page == "v_toggle":
        return "toggle"
    if page == "v_expr":
        return "expr"
    if page == "v_user":
        return "user"
    raise ValueError(f"unknown coverage page {fields['page']!r}")


def point_lines(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def unit_of(path):
    parts = pathlib.PurePosixPath(path).parts
    if len(parts) < 2 or parts[0] != "rtl":
        return None
    return parts[1] if len(parts) > 2 else "top"


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------


def synthesis_regions(path):
    """Line ranges of the `ifndef SYNTHESIS blocks of one file."""
    regions, stack = [], []
    for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
        word = text.strip().split()
        if not word:
            continue
        if word[0] in ("`ifdef", "`ifndef"):
            stack.append((number, word[0] == "`ifndef" and len(word) > 1 and word[1] == "SYNTHESIS"))
        elif word[0] in ("`else", "`elsif") and stack:
            start, wanted = stack[-1]
            if wanted:
                regions.append((start, number))
            stack[-1] = (number, False)
        elif word[0] == "`endif" and stack:
            start, wanted = stack.pop()
            if wanted:
                regions.append((start, number))
    return regions


def load_exclusions():
    rules = []
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 3)
        if len(fields) < 4:
            raise ValueError(f"exclusions line {number}: needs file, lines, kinds and a reason")
        path, where, kinds, reason = fields
        if not (ROOT / path).is_file():
            raise ValueError(f"exclusions line {number}: no file {path}")
        if where == "ifndef-SYNTHESIS":
            ranges = synthesis_regions(path)
            if not ranges:
                raise ValueError(f"exclusions line {number}: no `ifndef SYNTHESIS block in {path}")
        else:
            low, _, high = where.partition("-")
            ranges = [(int(low), int(high or low))]
        chosen = set(KINDS) if kinds == "all" else set(kinds.split(","))
        if not chosen <= set(KINDS):
            raise ValueError(f"exclusions line {number}: unknown kind in {kinds}")
        rules.append({"line": number, "file": path, "where": where, "ranges": ranges,
                      "kinds": chosen, "reason": reason, "points": 0})
    return rules


def excluded_by(rules, path, kind, lines):
    for rule in rules:
        if rule["file"] == path and kind in rule["kinds"]:
            if any(low <= line <= high for line in lines for low, high in rule["ranges"]):
                return rule
    return None


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------


def merge(data_files):
    merged = BUILD / "merged.dat"
    cmd = ["verilator_coverage", "--write", str(merged), *map(str, data_files)]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        raise RuntimeError("verilator_coverage merge failed: " + (result.stdout + result.stderr)[-2000:])
    annotate = BUILD / "annotated"
    result = subprocess.run(["verilator_coverage", "--annotate", str(annotate), "--annotate-min", "1", str(merged)],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("verilator_coverage annotate failed: " + (result.stdout + result.stderr)[-2000:])
    return merged


def code_figures(merged, rules):
    # points are summed over instances, builds and testbenches
    points = collections.defaultdict(int)
    for fields, count in parse_data(merged):
        kind = point_kind(fields)
        if kind == "user" or unit_of(fields["f"]) is None:
            continue
        key = (fields["f"], kind, fields["l"], fields.get("n", ""), fields.get("o", ""), fields.get("S", ""))
        points[key] += count

    lines = {}
    totals = collections.defaultdict(lambda: collections.defaultdict(lambda: [0, 0]))
    excluded = collections.defaultdict(int)
    misses = collections.defaultdict(list)
    for (path, kind, line, column, comment, span), count in points.items():
        fields = {"l": line, "S": span} if span else {"l": line}
        covered = point_lines(fields)
        rule = excluded_by(rules, path, kind, covered)
        if rule:
            rule["points"] += 1
            excluded[unit_of(path)] += 1
            continue
        # statement lines come from the line spans of blocks and branch arms
        if kind in ("line", "branch") and span:
            for number in covered:
                hit = lines.get((path, number), True)
                lines[(path, number)] = hit and count > 0
        if kind == "line":
            continue
        entry = totals[unit_of(path)][kind]
        entry[0] += count > 0
        entry[1] += 1
        if count == 0 and kind == "branch":
            misses[path].append((int(line), f"{comment} arm"))
    for (path, number), hit in lines.items():
        entry = totals[unit_of(path)]["line"]
        entry[0] += hit
        entry[1] += 1
        if not hit:
            misses[path].append((number, "line"))
    return totals, excluded, misses


def uncovered_regions(misses, limit):
    """Runs of uncovered lines per file, largest first."""
    regions = []
    for path, items in misses.items():
        numbers = sorted({number for number, _ in items})
        start = prev = None
        for number in numbers + [None]:
            if start is not None and (number is None or number > prev + 3):
                regions.append((path, start, prev))
                start = None
            if number is not None:
                if start is None:
                    start = number
                prev = number
    source = {}
    result = []
    for path, start, end in regions:
        if path not in source:
            source[path] = (ROOT / path).read_text().splitlines()
        points = sum(1 for number, _ in misses[path] if start <= number <= end)
        text = source[path][start - 1].strip() if start <= len(source[path]) else ""
        result.append((points, path, start, end, describe(source[path], start, text)))
    result.sort(key=lambda item: (-item[0], item[1], item[2]))
    per_unit = collections.defaultdict(list)
    for item in result:
        if len(per_unit[unit_of(item[1])]) < limit:
            per_unit[unit_of(item[1])].append(item)
    return per_unit


def describe(lines, start, text):
    # name the enclosing function, if any, ahead of the first uncovered line
    for number in range(start, max(0, start - 80), -1):
        candidate = lines[number - 1].strip()
        if candidate.startswith("endfunction"):
            break
        match = re.match(r"^function\s+automatic\s+.*?(\w+)\s*\(", candidate)
        if match:
            return f"in function {match.group(1)}: {text[:70]}"
    return text[:90]


def user_points(data_files):
    """Cover points: name, module, file, line, total count and hits per test."""
    found = {}
    for data in data_files:
        test = data.stem
        for fields, count in parse_data(data):
            if point_kind(fields) != "user":
                continue
            module = fields["page"].split("/", 1)[1].split("__", 1)[0]
            key = (module, fields.get("o", ""), fields["f"], int(fields["l"]))
            entry = found.setdefault(key, {"count": 0, "tests": collections.Counter()})
            entry["count"] += count
            if count:
                entry["tests"][test] += count
    return found


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f} %" if total else "   n/a"


def write_summary(totals, excluded, rules, regions, found, runs, scripts, took):
    out = []
    out.append("Coverage of rtl/ over the simulation tests")
    out.append("=" * 43)
    out.append("")
    out.append("Lines are the source lines of RTL statements, taken from the line spans of")
    out.append("Verilator's block and branch points. A line counts as hit when every point that")
    out.append("spans it was hit. A continuous assignment without ?: has no such point and")
    out.append("counts through toggles only. Branches are")
    out.append("Verilator's branch points, the arms of if/else (an absent else included), case")
    out.append("items and ?: operators. Toggles count each bit of")
    out.append("each signal once per direction, up to Verilator's default width limit. The expr")
    out.append("column holds Verilator's --coverage-expr terms (scripts/coverage.py --expr only)")
    out.append("and is not part of the goal. Counts are summed over both builds, every instance")
    out.append("and every testbench. Excluded points are left out of every figure.")
    out.append("")
    header = f"{'unit':<10} {'lines':>15} {'':>7} {'branches':>15} {'':>7} {'toggles':>17} {'':>7} {'expr':>13} {'':>7} {'excl':>5}"
    out.append(header)
    out.append("-" * len(header))
    grand = collections.defaultdict(lambda: [0, 0])
    for unit in sorted(totals):
        row = totals[unit]
        cells = []
        for kind in KINDS:
            hit, total = row[kind]
            grand[kind][0] += hit
            grand[kind][1] += total
            width = 17 if kind == "toggle" else (13 if kind == "expr" else 15)
            cells.append(f"{f'{hit} / {total}':>{width}} {percent(hit, total):>7}")
        out.append(f"{unit:<10} " + " ".join(cells) + f" {excluded.get(unit, 0):>5}")
    out.append("-" * len(header))
    cells = []
    for kind in KINDS:
        hit, total = grand[kind]
        width = 17 if kind == "toggle" else (13 if kind == "expr" else 15)
        cells.append(f"{f'{hit} / {total}':>{width}} {percent(hit, total):>7}")
    out.append(f"{'all':<10} " + " ".join(cells) + f" {sum(excluded.values()):>5}")
    out.append("")
    line_hit, line_total = grand["line"]
    branch_hit, branch_total = grand["branch"]
    goal = 90.0
    for label, (hit, total) in (("lines", grand["line"]), ("branches", grand["branch"])):
        state = "met" if total and 100.0 * hit / total >= goal else "NOT met"
        out.append(f"Goal {goal:.0f} % of {label}: {percent(hit, total).strip()}, {state}")
    out.append("")

    out.append("Cover points of the verification plan")
    out.append("--------------------------------------")
    out.append("")
    by_name = {}
    for (module, name, _, _), entry in found.items():
        merged = by_name.setdefault((module, name), {"count": 0, "tests": collections.Counter()})
        merged["count"] += entry["count"]
        merged["tests"].update(entry["tests"])
    planned = set()
    plan_hit = plan_total = 0
    for title, places in PLAN:
        out.append(title)
        for place, module, names in places:
            prefixes = PLACES[place]
            for name in names:
                planned.add((module, name))
                entry = by_name.get((module, name))
                plan_total += 1
                if entry is None:
                    out.append(f"  {'ABSENT':<7} {place:<18} {module + '.' + name:<46} {0:>8}  (not in any image that ran)")
                    continue
                tests = {test: count for test, count in entry["tests"].items() if test.startswith(prefixes)}
                if tests:
                    plan_hit += 1
                    ranked = sorted(tests.items(), key=lambda item: (-item[1], item[0]))
                    shown = ", ".join(f"{test} {count}" for test, count in ranked[:4])
                    more = f" and {len(ranked) - 4} more tests" if len(ranked) > 4 else ""
                    out.append(f"  {'hit':<7} {place:<18} {module + '.' + name:<46} {sum(tests.values()):>8}  {shown}{more}")
                else:
                    out.append(f"  {'MISSED':<7} {place:<18} {module + '.' + name:<46} {0:>8}")
        out.append("")
    out.append(f"Plan cover points hit at their place: {plan_hit} of {plan_total}")
    out.append("")
    out.append("Other cover points (design and extra)")
    out.append("-------------------------------------")
    out.append("")
    for (module, name), entry in sorted(by_name.items()):
        if (module, name) in planned:
            continue
        if entry["count"]:
            ranked = sorted(entry["tests"].items(), key=lambda item: (-item[1], item[0]))
            shown = ", ".join(f"{test} {count}" for test, count in ranked[:4])
            more = f" and {len(ranked) - 4} more tests" if len(ranked) > 4 else ""
            out.append(f"  {'hit':<7} {module + '.' + name:<46} {entry['count']:>9}  {shown}{more}")
        else:
            out.append(f"  {'MISSED':<7} {module + '.' + name:<46} {0:>9}")
    out.append("")

    out.append("Exclusions")
    out.append("----------")
    out.append("")
    for rule in rules:
        state = "" if rule["points"] else "  (matched no point)"
        out.append(f"{rule['file']} {rule['where']} {','.join(sorted(rule['kinds']))}: "
                   f"{rule['points']} points{state}. {rule['reason']}")
    out.append("")

    out.append("Largest uncovered regions per unit")
    out.append("----------------------------------")
    out.append("")
    for unit in sorted(regions):
        out.append(f"{unit}:")
        for points, path, start, end, text in regions[unit]:
            span = f"{start}" if start == end else f"{start}-{end}"
            out.append(f"  {path}:{span}  {points} uncovered  {text}")
    out.append("")

    out.append("Runs")
    out.append("----")
    out.append("")
    for name, (ok, why, seconds) in runs.items():
        out.append(f"{'PASS' if ok else 'FAIL':4} {name:<40} {seconds:7.1f} s {why}")
    for name in scripts:
        out.append(f"SKIP {name:<40} script test, no simulation image")
    out.append("")
    if took is None:
        out.append("Report made again from the stored data files and run records (--report).")
    else:
        out.append(f"Wall-clock time of the whole run: {took / 60:.1f} minutes")
    return "\n".join(out) + "\n"


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="substrings of test names")
    parser.add_argument("-j", "--jobs", type=int, default=3, help="parallel compiles and runs")
    parser.add_argument("--exact", action="store_true", help="match whole test names")
    parser.add_argument("--report", action="store_true", help="report from the data files already present")
    parser.add_argument("--expr", action="store_true", help="add Verilator expression coverage")
    parser.add_argument("--regions", type=int, default=6, help="uncovered regions listed per unit")
    opts = parser.parse_args()
    began = time.time()

    tests, scripts = load_tests(opts.select, opts.exact)
    if not tests:
        print("no simulation test matched")
        return 1
    for folder in ("logs", "data", "cases"):
        (BUILD / folder).mkdir(parents=True, exist_ok=True)
    rules = load_exclusions()

    record = BUILD / "runs.json"
    runs = {}
    if not opts.report:
        runs = build_and_run(tests, opts.jobs, EXPR_FLAGS if opts.expr else [])
        known = json.loads(record.read_text()) if record.is_file() else {}
        known.update(runs)
        record.write_text(json.dumps(known, indent=1))
    else:
        # outcome of the last coverage run of each test
        known = json.loads(record.read_text()) if record.is_file() else {}
        for test in tests:
            present = (BUILD / "data" / f"{test['name']}.dat").is_file()
            if test["name"] in known:
                runs[test["name"]] = tuple(known[test["name"]])
            else:
                runs[test["name"]] = (False, "no record of a coverage run", 0.0)
            if not present:
                runs[test["name"]] = (False, "no coverage data file", runs[test["name"]][2])

    data_files = [BUILD / "data" / f"{test['name']}.dat" for test in tests]
    missing = [str(path.relative_to(ROOT)) for path in data_files if not path.is_file()]
    failed = [name for name, (ok, _, _) in runs.items() if not ok]
    present = [path for path in data_files if path.is_file()]
    if not present:
        print("no coverage data to report")
        return 1

    merged = merge(present)
    totals, excluded, misses = code_figures(merged, rules)
    regions = uncovered_regions(misses, opts.regions)
    found = user_points(present)
    summary = write_summary(totals, excluded, rules, regions, found, runs, scripts,
                            None if opts.report else time.time() - began)
    (BUILD / "summary.txt").write_text(summary)
    start = summary.index("Largest uncovered regions per unit")
    (BUILD / "uncovered.txt").write_text(summary[start:summary.index("Runs\n----", start)])
    print(summary)

    if failed or missing:
        print(f"coverage: {len(failed)} failed runs, {len(missing)} missing data files")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
