#!/usr/bin/env python3
# ============================================================================
# coverage.py : coverage runs of the simulation tests and their summary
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
UNIT_TESTS = COVER / "unit_tests.toml"
IMAGE_TIMES = BUILD / "images.json"

# Same flags as the test runner, plus line, branch and cover property
# coverage. The start-up code of a coverage image holds one insert per point,
# so it is compiled without optimization.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-O2",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0",
    "--coverage-line", "--coverage-user",
]
COVER_FILES = ["dv/cover/coverage.vlt", "-f", "dv/cover/gw_cover.f"]

# coverage runs are slower than plain ones
TIMEOUT_SCALE = 3

GOAL = 90.0

# Units changed in releases 1.4 to 1.6. Each must have line and branch
# figures of its own in every run, full or reduced.
CHANGED_UNITS = ["construct", "enc", "host", "intake", "recovery", "result", "sched", "top"]
GATED_UNITS = ["scl", "path", "select"]

# Cover points of the verification plan, section 3: for each row, where it
# must be hit, the tests that count for that place, and its cover points.
RM_ALL = ["rm_repeat_e_equal_n", "rm_repeat_e_above_n", "rm_puncture", "rm_shorten",
          "rm_shorten_below_boundary", "rm_puncture_above_boundary"]
RM_REC = RM_ALL[:4]
N_ALL = ["n_32", "n_64", "n_128", "n_256", "n_512", "n_1024"]
PC_ALL = ["uci_segmented", "pc_with_row_weight", "pc_without_row_weight"]
SPC_ALL = ["spc_list_1", "spc_list_2", "spc_list_3_4", "spc_list_5_8", "spc_entry_flip", "spc_fork_flip",
           "spc_fork_minus"]
LIST_16 = [f"list_{size}" for size in range(9, 17)]
TIE_16 = ["tie_on_metric_l16", "tie_decided_by_parent_l16", "tie_decided_by_bit_l16"]
INF_16 = ["inf_kept_l16", "inf_dropped_l16", "inf_none_l16", "inf_metric_not_above_l16", "list_9_15_l16"]
PLACE_ALL = ["place_rank_free_now", "place_rank_finish", "place_rank_waiting", "place_tie_finish",
             "place_tie_free_now"]
GATE_ALL = [f"{kind}_gate_{event}" for kind in ("scl", "xbar", "path", "select") for event in ("rise", "low_job")]
AGE_ALL = ["record_older_than_lower_first", "enc_record_before_later_core", "reject_record_before_later_core",
           "wait_count_half_bound"]

# A place is the test name prefixes that count for it, and the build they
# must run in when the place names one.
PLACES = {
    "recovery": (("recovery_",), None),
    "construction": (("construct_",), None),
    "encoder": (("enc_",), None),
    "core": (("core_", "scl_"), None),
    "core (small-cell)": (("core_smallcell", "scl_"), None),
    "sorter": (("path_", "formal_path_sort"), None),
    "top level": (("top_",), None),
    "core (L=16)": (("core_", "scl_"), ("l16",)),
    "sorter (L=16)": (("path_", "formal_path_sort"), ("l16",)),
    "top level (L=16)": (("top_",), ("l16",)),
    "top level (LMAX 8)": (("top_",), ("handset", "smallcell")),
    "result writer": (("result_",), None),
    "scheduler (3 cores)": (("sched_",), ("smallcell",)),
    "result writer (3 cores)": (("result_",), ("smallcell",)),
    "top level (3 cores)": (("top_",), ("smallcell",)),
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
        ("core", "gw_cover_walk", ["rate0_shortcut", "rate1_shortcut", "rep_shortcut", "spc_shortcut",
                                   "rate0_walked", "rate1_walked", "rep_walked", "spc_walked"]),
    ]),
    ("SPC shortcut with each list size class, x_p flipped at entry, by a fork and before a fork", [
        ("core", "gw_cover_path", SPC_ALL),
        ("top level", "gw_cover_path", SPC_ALL),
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
    ("L = 9 to 16 in the L=16 build", [
        ("core (L=16)", "gw_cover_core", LIST_16),
        ("top level (L=16)", "gw_cover_core", LIST_16),
    ]),
    ("List field 0 in the builds of LMAX 8, and read as L = 16 in the L=16 build", [
        ("top level (LMAX 8)", "gw_cover_sched", ["list_field_0"]),
        ("top level (L=16)", "gw_cover_sched", ["list_field_0", "list_field_0_as_16"]),
    ]),
    ("SPC shortcut with list sizes 9 to 16", [
        ("core (L=16)", "gw_cover_path", ["spc_list_9_16"]),
        ("top level (L=16)", "gw_cover_path", ["spc_list_9_16"]),
    ]),
    ("L = 16 sorter ties on metric, on parent slot and on bit among 32 candidates", [
        ("sorter (L=16)", "gw_cover_sort", TIE_16),
        ("core (L=16)", "gw_cover_sort", TIE_16),
    ]),
    ("32-to-16 sort with infinite candidates kept, dropped and absent, an infinite candidate not above a "
     "finite one, and list sizes 9 to 15", [
        ("sorter (L=16)", "gw_cover_sort", INF_16),
        ("core (L=16)", "gw_cover_sort", INF_16),
    ]),
    ("Placement at three cores decided by each rank, ties on equal finishes and among free cores", [
        ("scheduler (3 cores)", "gw_cover_place", PLACE_ALL),
        ("top level (3 cores)", "gw_cover_place", PLACE_ALL),
    ]),
    ("Results of three cores at the result writer in one cycle", [
        ("result writer (3 cores)", "gw_cover_result_meet", ["results_three_cores"]),
        ("top level (3 cores)", "gw_cover_result_meet", ["results_three_cores"]),
    ]),
    ("Result writer age order under back-pressure, and a wait count at half its bound", [
        ("result writer", "gw_cover_result_age", AGE_ALL),
    ]),
    ("Gate enables of gw_scl, gw_path and gw_select banks and crossbar lane groups rising and low through a decode", [
        ("core", "gw_cover_gate", GATE_ALL),
        ("top level", "gw_cover_gate", GATE_ALL),
    ]),
    ("CTRL bit 5 set and cleared while a core decodes", [
        ("top level", "gw_cover_clk_on", ["clk_on_set_in_job", "clk_on_cleared_in_job"]),
    ]),
]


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


def image_current(mdir, top):
    """True when the image is newer than every input Verilator read for it.

    The dependency file lists the sources, include files and file lists of the
    image, and the Verilator binary, so an image of another build or testbench
    is not built again for a change that it does not read."""
    binary = mdir / f"V{top}"
    depends = mdir / f"V{top}__ver.d"
    if not binary.is_file() or not depends.is_file():
        return False
    built = binary.stat().st_mtime
    _, _, inputs = depends.read_text().partition(":")
    for name in inputs.split():
        if name == "\\":
            continue
        path = pathlib.Path(name) if os.path.isabs(name) else ROOT / name
        if not path.is_file() or path.stat().st_mtime > built:
            return False
    return True


def compile_image(key, jobs):
    build, top, filelists = key
    digest = hashlib.sha1(" ".join([*filelists, *VERILATOR_FLAGS]).encode()).hexdigest()[:8]
    mdir = BUILD / "img" / build / f"{top}_{digest}"
    cmd = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs), "-Mdir", str(mdir),
           "--top-module", top, "-f", f"rtl/gw_{build}.f"]
    for filelist in filelists:
        cmd += ["-f", filelist.format(build=build)]
    cmd += COVER_FILES
    mdir.mkdir(parents=True, exist_ok=True)
    binary = mdir / f"V{top}"
    if image_current(mdir, top):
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


def build_and_run(tests, jobs, build_jobs):
    """Compile every image and run each test as soon as its image is ready.

    Every compile process and every run holds one job token. A top-level
    image compiles with the processes that build_jobs gives its build (two
    by default), and only one of them at a time.
    """
    tokens = threading.Semaphore(jobs)
    top_lock = threading.Lock()
    record_lock = threading.Lock()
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
        width = max(1, min(build_jobs.get(key[0], 2), jobs)) if big else 1
        with top_lock if big else contextlib.nullcontext():
            for _ in range(width):
                tokens.acquire()
            try:
                binary, error, seconds = compile_image(key, width)
            finally:
                for _ in range(width):
                    tokens.release()
        print(f"{'built' if binary else 'FAILED'} {key[0]} {key[1]} in {seconds:.0f} s", flush=True)
        if binary and seconds:
            with record_lock:
                built = json.loads(IMAGE_TIMES.read_text()) if IMAGE_TIMES.is_file() else {}
                built[" ".join(key[:2])] = round(seconds)
                IMAGE_TIMES.write_text(json.dumps(built, indent=1))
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
# Summary of the verilator_coverage output
# ----------------------------------------------------------------------------


def tool(*args):
    result = subprocess.run(["verilator_coverage", *map(str, args)], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"verilator_coverage {' '.join(map(str, args[:2]))} failed: "
                           + (result.stdout + result.stderr)[-2000:])
    return result.stdout


def read_info(path):
    """DA and BRDA records of an lcov trace file, by source file."""
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    branches = collections.defaultdict(lambda: collections.defaultdict(int))
    source = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        tag, _, value = text.partition(":")
        try:
            if tag == "SF":
                source = value
            elif tag == "DA":
                line, count = value.split(",")[:2]
                lines[source][int(line)] += int(count)
            elif tag == "BRDA":
                line, block, rest = value.split(",", 2)
                name, taken = rest.rsplit(",", 1)
                branches[source][(int(line), block, name)] += 0 if taken == "-" else int(taken)
            elif tag not in ("TN", "BRF", "BRH", "LF", "LH", "end_of_record"):
                raise ValueError
        except ValueError:
            raise ValueError(f"{path.relative_to(ROOT)}:{number}: unparsed record {text[:100]!r}") from None
    return lines, branches


def gated_files():
    """Files of the gated units that hold clock gates, by unit."""
    files = collections.defaultdict(set)
    for unit in GATED_UNITS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if re.search(r"^\s*gw_clk_gate\b", path.read_text(), re.MULTILINE):
                files[unit].add(str(path.relative_to(ROOT)))
    return files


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


def function_lines(path, name):
    """Lines of function name, from its header to its endfunction."""
    start = None
    for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
        if start is None and re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", text):
            start = number
        elif start is not None and re.match(r"\s*endfunction\b", text):
            return [(start, number)]
    return []


QUOTED = re.compile(r'"([^"]*)"(?:\s+|$)')


def load_exclusions():
    """Rules of exclusions.txt.

    A numbered rule also holds the source text it expects, in double quotes,
    for its line or for the first and last line of its range."""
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
        texts = []
        if where == "ifndef-SYNTHESIS":
            ranges = synthesis_regions(path)
            if not ranges:
                raise ValueError(f"exclusions line {number}: no `ifndef SYNTHESIS block in {path}")
        elif where.startswith("function:"):
            ranges = []
            for name in where.partition(":")[2].split(","):
                found = function_lines(path, name)
                if not found:
                    raise ValueError(f"exclusions line {number}: no function {name} in {path}")
                ranges += found
        else:
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", where)
            if not match or not 0 < int(match.group(1)) <= int(match.group(2) or match.group(1)):
                raise ValueError(f"exclusions line {number}: unknown lines {where}")
            low, high = int(match.group(1)), int(match.group(2) or match.group(1))
            ranges = [(low, high)]

            # expected text of the line, or of both ends of the range
            for line in sorted({low, high}):
                quoted = QUOTED.match(reason)
                if not quoted:
                    raise ValueError(f"exclusions line {number}: no quoted source text for line {line} of {path}")
                texts.append((line, quoted.group(1)))
                reason = reason[quoted.end():]
            if not reason:
                raise ValueError(f"exclusions line {number}: needs a reason after the source text")
        chosen = {"line", "branch"} if kinds == "all" else set(kinds.split(","))
        if not chosen <= {"line", "branch"}:
            raise ValueError(f"exclusions line {number}: unknown kind in {kinds}")
        rules.append({"number": number, "file": path, "where": where, "ranges": ranges, "texts": texts,
                      "kinds": chosen, "reason": reason, "line": 0, "branch": 0})
    return rules


def squeezed(text):
    return "".join(text.split())


def moved_exclusions(rules):
    """Numbered rules whose lines no longer hold the text they expect."""
    problems = []
    for rule in rules:
        source = (ROOT / rule["file"]).read_text().splitlines()
        for line, expected in rule["texts"]:
            held = source[line - 1].strip() if line <= len(source) else "nothing, past the end of the file"
            if squeezed(held) == squeezed(expected):
                continue
            found = [str(at) for at, text in enumerate(source, 1) if squeezed(text) == squeezed(expected)]
            if not found:
                where = "no line holds that text"
            else:
                where = f"the text is at line{'s' if len(found) > 1 else ''} {', '.join(found)}"
            problems.append(f"exclusions line {rule['number']}: {rule['file']} line {line} holds\n"
                            f"    {held}\n  and not the expected\n    {expected}\n  ({where})")
    return problems


def excluded_by(rules, path, kind, line, tally=True):
    for rule in rules:
        if rule["file"] == path and kind in rule["kinds"]:
            if any(low <= line <= high for low, high in rule["ranges"]):
                if tally:
                    rule[kind] += 1
                return True
    return False


# ----------------------------------------------------------------------------
# Lines and branches
# ----------------------------------------------------------------------------


def code_figures(merged, rules, tag="", tally=True):
    """Lines and branches of rtl/ per unit from the lcov data of the merged file."""
    infos = {}
    for kind in ("line", "branch"):
        infos[kind] = BUILD / f"{kind}{tag}.info"
        tool("--filter-type", kind, "--write-info", infos[kind], merged)
    block_lines, _ = read_info(infos["line"])
    arm_lines, arms = read_info(infos["branch"])

    # a statement line is hit when any block or branch point on it was hit
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    for source in (block_lines, arm_lines):
        for path, counts in source.items():
            for line, count in counts.items():
                lines[path][line] += count

    # the files with clock gates are also counted apart, as "<unit> gated"
    gated = {path: f"{unit} gated" for unit, paths in gated_files().items() for path in paths}
    totals = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    banks = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for path, counts in lines.items():
        unit = unit_of(path)
        if unit is None:
            continue
        for line, count in counts.items():
            if excluded_by(rules, path, "line", line, tally):
                continue
            for table, key in ((totals, unit), (banks, gated.get(path))):
                if key is not None:
                    table[key]["line"][0] += count > 0
                    table[key]["line"][1] += 1
    for path, counts in arms.items():
        unit = unit_of(path)
        if unit is None:
            continue
        for (line, _, _), count in counts.items():
            if excluded_by(rules, path, "branch", line, tally):
                continue
            for table, key in ((totals, unit), (banks, gated.get(path))):
                if key is not None:
                    table[key]["branch"][0] += count > 0
                    table[key]["branch"][1] += 1
    return totals, banks


# ----------------------------------------------------------------------------
# Cover points
# ----------------------------------------------------------------------------

POINT = re.compile(r"^[+-]?(\d+)\s+point: type=user comment=(\S+) hier=(\S+)")
MODULE = re.compile(r"^\s*module\s+(\w+)")


def test_points(data):
    """Cover points of one data file: (module, name) -> (file, count)."""
    folder = BUILD / "points" / data.stem
    if folder.is_dir():
        for old in folder.iterdir():
            old.unlink()
    tool("--filter-type", "user", "--annotate", folder, "--annotate-points", "--annotate-all",
         "--annotate-min", "1", data)
    found = {}
    for annotated in sorted(folder.glob("*")) if folder.is_dir() else []:
        module = None
        for text in annotated.read_text().splitlines():
            match = POINT.match(text)
            if match:
                if module is None:
                    raise ValueError(f"{annotated}: cover point outside a module")
                key = (module, match.group(2))
                count = int(match.group(1))
                # a point listed once per instance
                points = found.setdefault(key, {"file": annotated.name, "hier": {}})
                points["hier"][match.group(3)] = count
                continue
            match = MODULE.match(text[8:])
            if match:
                module = match.group(1)
    return {key: (entry["file"], sum(entry["hier"].values())) for key, entry in found.items()}


def module_units():
    """Unit of every RTL module, and of every cover module through its bind."""
    units = {}
    for path in ROOT.glob("rtl/**/*.sv"):
        for text in path.read_text().splitlines():
            match = MODULE.match(text)
            if match:
                units[match.group(1)] = unit_of(str(path.relative_to(ROOT)))
    for text in (COVER / "gw_cover_bind.sv").read_text().splitlines():
        match = re.match(r"^bind\s+(\w+)\s+(\w+)", text)
        if match and match.group(1) in units:
            units[match.group(2)] = units[match.group(1)]
    return units


def collect_points(data_files):
    points = {}
    for data in data_files:
        for key, (source, count) in test_points(data).items():
            entry = points.setdefault(key, {"file": source, "count": 0, "tests": collections.Counter()})
            entry["count"] += count
            if count:
                entry["tests"][data.stem] += count
    return points


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f} %" if total else "   n/a"


def hit_by(tests):
    ranked = sorted(tests.items(), key=lambda item: (-item[1], item[0]))
    shown = ", ".join(f"{test} {count}" for test, count in ranked[:4])
    return shown + (f" and {len(ranked) - 4} more tests" if len(ranked) > 4 else "")


def counts_at(place, tests, builds):
    prefixes, wanted = PLACES[place]
    return {test: count for test, count in tests.items()
            if test.startswith(prefixes) and (wanted is None or builds.get(test) in wanted)}


def plan_rows(points, builds):
    out, hit, total = [], 0, 0
    for title, places in PLAN:
        out.append(title)
        for place, module, names in places:
            for name in names:
                total += 1
                entry = points.get((module, name))
                if entry is None:
                    out.append(f"  {'ABSENT':<7} {place:<18} {module + '.' + name:<46} {0:>8}  (in no image that ran)")
                    continue
                tests = counts_at(place, entry["tests"], builds)
                if tests:
                    hit += 1
                    out.append(f"  {'hit':<7} {place:<18} {module + '.' + name:<46} {sum(tests.values()):>8}  "
                               f"{hit_by(tests)}")
                else:
                    out.append(f"  {'MISSED':<7} {place:<18} {module + '.' + name:<46} {0:>8}")
        out.append("")
    return out, hit, total


def build_rows(by_build):
    """Lines and branches per build and unit, for information only."""
    out = ["Lines and branches per build", "----------------------------", ""]
    out.append("A build's figures count only the tests of that build. The goal applies to the")
    out.append("figures of all builds together.")
    out.append("")
    header = f"{'build':<10} {'unit':<10} {'lines':>13} {'':>7}   {'branches':>13} {'':>7}"
    out.append(header)
    out.append("-" * len(header))
    for build, totals in by_build.items():
        for unit in sorted(totals):
            cells = []
            for kind in ("line", "branch"):
                hit, total = totals[unit][kind]
                cells.append(f"{f'{hit} / {total}':>13} {percent(hit, total):>7}")
            out.append(f"{build:<10} {unit:<10} " + "   ".join(cells))
    out.append("")
    return out


def write_summary(totals, banks, rules, points, runs, scripts, known_issue, took, builds, by_build):
    units = module_units()
    point_totals = collections.defaultdict(lambda: [0, 0])
    for (module, _), entry in points.items():
        unit = units.get(module, "other")
        point_totals[unit][0] += entry["count"] > 0
        point_totals[unit][1] += 1

    out = ["Coverage of rtl/ over the simulation tests", "=" * 42, ""]
    out.append("Lines and branches are the DA and BRDA records of verilator_coverage --write-info,")
    out.append("cover points the user points of its --annotate-points listing (dv/cover/README.md).")
    out.append("Lines never hit are marked % in build/coverage/annotated.")
    out.append("")
    header = f"{'unit':<10} {'lines':>13} {'':>7}   {'branches':>13} {'':>7}   {'cover points':>12}"
    out.append(header)
    out.append("-" * len(header))
    grand = {"line": [0, 0], "branch": [0, 0], "point": [0, 0]}
    for unit in sorted(set(totals) | set(point_totals)):
        cells = []
        for kind in ("line", "branch"):
            hit, total = totals[unit][kind] if unit in totals else (0, 0)
            grand[kind][0] += hit
            grand[kind][1] += total
            cells.append(f"{f'{hit} / {total}':>13} {percent(hit, total):>7}")
        hit, total = point_totals.get(unit, (0, 0))
        grand["point"][0] += hit
        grand["point"][1] += total
        cells.append(f"{f'{hit} / {total}':>12}")
        out.append(f"{unit:<10} " + "   ".join(cells))
    out.append("-" * len(header))
    cells = [f"{f'{grand[kind][0]} / {grand[kind][1]}':>13} {percent(*grand[kind]):>7}" for kind in ("line", "branch")]
    points_hit, points_total = grand["point"]
    cells.append(f"{f'{points_hit} / {points_total}':>12}")
    out.append(f"{'all':<10} " + "   ".join(cells))
    out.append("")

    out.append("Files with clock gates of the gated units, counted again apart:")
    out.append("")
    for name in sorted(banks):
        cells = []
        for kind in ("line", "branch"):
            hit, total = banks[name][kind]
            cells.append(f"{f'{hit} / {total}':>13} {percent(hit, total):>7}")
        out.append(f"{name:<14} " + "   ".join(cells))
    out.append("")

    # a changed unit without figures of its own fails the run
    missing = [unit for unit in CHANGED_UNITS + GATED_UNITS
               if unit not in totals or not all(totals[unit][kind][1] for kind in ("line", "branch"))]
    missing += [f"{unit} gated" for unit in GATED_UNITS
                if f"{unit} gated" not in banks or not all(banks[f"{unit} gated"][kind][1]
                                                           for kind in ("line", "branch"))]
    out.append("Changed units without line or branch records: " + (", ".join(missing) if missing else "none"))
    out.append("")
    below = []
    goal_met = True
    for kind, label in (("line", "lines"), ("branch", "branches")):
        hit, total = grand[kind]
        state = "met" if total and 100.0 * hit / total >= GOAL else "NOT met"
        goal_met &= state == "met"
        out.append(f"Goal {GOAL:.0f} % of {label} of rtl/: {percent(hit, total).strip()}, {state}")
        for unit, figures in sorted(totals.items()) + sorted(banks.items()):
            unit_hit, unit_total = figures[kind]
            if unit_total and 100.0 * unit_hit / unit_total < GOAL:
                below.append(f"{unit} {label} {percent(unit_hit, unit_total).strip()}")
    # the goal holds for every unit as well as for rtl/ as a whole
    goal_met &= not below
    out.append(f"Goal {GOAL:.0f} % of lines and of branches of each unit, units below it: "
               + (", ".join(below) if below else "none"))
    out.append("")
    out += build_rows(by_build)

    out.append("Cover points of the verification plan")
    out.append("-------------------------------------")
    out.append("")
    rows, plan_hit, plan_total = plan_rows(points, builds)
    out += rows
    out.append(f"Plan cover points hit at their place: {plan_hit} of {plan_total}")
    out.append("")
    planned = {(module, name) for _, places in PLAN for _, module, names in places for name in names}
    out.append("Other cover points")
    out.append("------------------")
    out.append("")
    for (module, name), entry in sorted(points.items()):
        if (module, name) in planned:
            continue
        state = "hit" if entry["count"] else "MISSED"
        out.append(f"  {state:<7} {module + '.' + name:<46} {entry['count']:>9}  {hit_by(entry['tests'])}")
    out.append("")

    out.append("Exclusions")
    out.append("----------")
    out.append("")
    for rule in rules:
        state = "" if rule["line"] + rule["branch"] else "  (matched no record)"
        out.append(f"{rule['file']} {rule['where']} {','.join(sorted(rule['kinds']))}: {rule['line']} lines, "
                   f"{rule['branch']} branches{state}. {rule['reason']}")
        # the first line of each range, to see that a rule still points at its code
        source = (ROOT / rule["file"]).read_text().splitlines()
        for low, _ in rule["ranges"]:
            out.append(f"    {low:>5}: {source[low - 1].strip()[:90]}")
    out.append("")

    out.append("Runs")
    out.append("----")
    out.append("")
    for name, (ok, why, seconds) in runs.items():
        known = f" (known issue: {known_issue[name]})" if name in known_issue else ""
        out.append(f"{'PASS' if ok else 'FAIL':4} {name:<40} {seconds:7.1f} s {why}{known}")
    for name in scripts:
        out.append(f"SKIP {name:<40} script test, no simulation image")
    out.append("")
    if took is None:
        out.append("Summary made again from the stored data files and run records (--report).")
    else:
        out.append(f"Wall-clock time of the whole run: {took / 60:.1f} minutes")
    stale = [rule for rule in rules if not rule["line"] + rule["branch"]]
    return "\n".join(out) + "\n", goal_met, plan_hit == plan_total, stale, missing


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


# ----------------------------------------------------------------------------
# Tests of the reduced run
# ----------------------------------------------------------------------------

# compile seconds of an image that no run has timed yet
IMAGE_WEIGHTS = {"tb_top": 900, "tb_core": 300, "tb_scl": 240}
UNIT_MARGIN = 2.0


def test_records(data, rules):
    """Line and branch records of one data file, by unit and gated file group.

    Returns the records seen and the records hit."""
    seen = collections.defaultdict(set)
    hits = collections.defaultdict(set)
    gated = {path: f"{unit} gated" for unit, paths in gated_files().items() for path in paths}
    infos = {}
    for kind in ("line", "branch"):
        infos[kind] = BUILD / "choose" / f"{kind}.info"
        tool("--filter-type", kind, "--write-info", infos[kind], data)
    block_lines, _ = read_info(infos["line"])
    arm_lines, arms = read_info(infos["branch"])
    found = []
    for source in (block_lines, arm_lines):
        for path, counts in source.items():
            found += [(path, "line", line, ("line", path, line), count) for line, count in counts.items()]
    for path, counts in arms.items():
        found += [(path, "branch", key[0], ("branch", path, *key), count) for key, count in counts.items()]
    for path, kind, line, record, count in found:
        if unit_of(path) is None or excluded_by(rules, path, kind, line, False):
            continue
        for key in filter(None, (unit_of(path), gated.get(path))):
            seen[key].add(record)
            if count:
                hits[key].add(record)
    return seen, hits


def choose_unit_tests(tests, rules, runs):
    """Cheapest tests that bring every unit near its full-run figures.

    A test costs its run time, and the first test of an image also the
    compile time of that image. Tests are added until every unit and gated
    file group holds the goal plus UNIT_MARGIN, or all that the full run
    reached, in the merged data of the chosen tests. A data file lists an
    arm on a body line only where that line holds more than one point, so
    the records of single tests only steer the choice, and the merged data
    of the chosen tests decides."""
    (BUILD / "choose").mkdir(parents=True, exist_ok=True)
    built = json.loads(IMAGE_TIMES.read_text()) if IMAGE_TIMES.is_file() else {}
    records, cost, image = {}, {}, {}
    seen, reach = collections.defaultdict(set), collections.defaultdict(set)
    for test in tests:
        data = BUILD / "data" / f"{test['name']}.dat"
        if not data.is_file() or not runs.get(test["name"], (False,))[0]:
            continue
        test_seen, records[test["name"]] = test_records(data, rules)
        for unit in test_seen:
            seen[unit] |= test_seen[unit]
            reach[unit] |= records[test["name"]][unit]
        cost[test["name"]] = max(1.0, runs[test["name"]][2])
        image[test["name"]] = image_key(test)
    image_cost = {key: built.get(" ".join(key[:2]), IMAGE_WEIGHTS.get(key[1], 60)) for key in image.values()}

    def count(records, unit, kind):
        return sum(1 for record in records[unit] if record[0] == kind)

    target = {(unit, kind): GOAL + UNIT_MARGIN for unit in seen for kind in ("line", "branch")}
    chosen, have, images, reasons = [], collections.defaultdict(set), set(), collections.defaultdict(set)
    while True:
        aims = {goal: min(count(reach, *goal), -(-percent_of * count(seen, *goal) // 100))
                for goal, percent_of in target.items()}
        short = {goal: aim - count(have, *goal) for goal, aim in aims.items() if aim > count(have, *goal)}
        if not short:
            # the merged data of the chosen tests decides
            merged = BUILD / "choose" / "merged.dat"
            tool("--write", merged, *[BUILD / "data" / f"{name}.dat" for name in chosen])
            totals, banks = code_figures(merged, rules, "_choose", tally=False)
            figures = {**totals, **banks}
            raised = False
            for (unit, kind), percent_of in target.items():
                hit, total = figures.get(unit, {}).get(kind, (0, 0))
                if total and 100.0 * hit / total < GOAL + UNIT_MARGIN and percent_of < 100.0:
                    target[(unit, kind)] = min(100.0, percent_of + 1.0)
                    raised = True
            if not raised:
                break
            continue
        best, best_rate = None, 0.0
        for name, hits in records.items():
            if name in chosen:
                continue
            gain = sum(min(count({unit: hits[unit] - have[unit]}, unit, kind), missing) / aims[(unit, kind)]
                       for (unit, kind), missing in short.items())
            spend = cost[name] + (0 if image[name] in images else image_cost[image[name]])
            if gain / spend > best_rate:
                best, best_rate = name, gain / spend
        if best is None:
            raise ValueError("no test brings the units closer to their aims")
        chosen.append(best)
        images.add(image[best])
        for unit, kind in short:
            if records[best][unit] - have[unit]:
                reasons[unit.split()[0]].add(best)
        for unit, hits in records[best].items():
            have[unit] |= hits

    out = ["# " + "=" * 76,
           "# unit_tests.toml : tests of the reduced coverage run, per unit",
           "# " + "=" * 76,
           "# Generated by scripts/coverage.py --choose from the data files of a full run.",
           "", "[units]"]
    for unit in sorted(reasons):
        out.append(f"{unit} = [")
        out += [f'    "{name}",' for name in chosen if name in reasons[unit]]
        out.append("]")
    UNIT_TESTS.write_text("\n".join(out) + "\n")
    return chosen


def parse_build_jobs(text):
    """Compile processes of a top-level image: N for every build, or build=N,..."""
    jobs = {}
    for item in filter(None, text.split(",")):
        build, _, count = item.rpartition("=")
        for name in [build] if build else ["handset", "smallcell", "l16", "layout"]:
            jobs[name] = int(count)
    return jobs


def unit_test_names():
    """Tests of the reduced run: the union of the lists of every unit."""
    if not UNIT_TESTS.is_file():
        raise ValueError(f"no {UNIT_TESTS.relative_to(ROOT)}, write it with --report --choose after a full run")
    units = tomllib.loads(UNIT_TESTS.read_text())["units"]
    absent = [unit for unit in CHANGED_UNITS + GATED_UNITS if not units.get(unit)]
    if absent:
        raise ValueError(f"{UNIT_TESTS.relative_to(ROOT)}: no tests for {', '.join(absent)}")
    return sorted({name for names in units.values() for name in names})


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="substrings of test names")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="parallel compiles and runs")
    parser.add_argument("--build-jobs", default="", help="compile processes of a top-level image, N or build=N,...")
    parser.add_argument("--reduced", action="store_true", help="only the tests listed per unit in unit_tests.toml")
    parser.add_argument("--exact", action="store_true", help="match whole test names")
    parser.add_argument("--report", action="store_true", help="summary of the data files already present")
    parser.add_argument("--choose", action="store_true",
                        help="with --report after a full run, write unit_tests.toml for --reduced")
    parser.add_argument("--check-exclusions", action="store_true",
                        help="only check the numbered exclusions against their source text")
    opts = parser.parse_args()
    began = time.time()

    # A numbered exclusion whose line moved would drop the records of other
    # code, so it stops the run before any image is built.
    try:
        rules = load_exclusions()
    except ValueError as error:
        print(f"coverage: {error}")
        return 1
    moved = moved_exclusions(rules)
    for problem in moved:
        print(problem)
    if moved:
        print(f"coverage: {len(moved)} {'lines' if len(moved) > 1 else 'line'} of the numbered exclusions "
              "without their expected text")
        return 1
    if opts.check_exclusions:
        checked = sum(len(rule["texts"]) for rule in rules)
        print(f"coverage: {checked} lines of {sum(1 for rule in rules if rule['texts'])} numbered exclusions "
              "hold their expected text")
        return 0

    if opts.reduced:
        if opts.select:
            print("--reduced takes no test names")
            return 1
        opts.select, opts.exact = unit_test_names(), True
    tests, scripts = load_tests(opts.select, opts.exact)
    if opts.reduced and len(tests) != len(opts.select):
        known_names = {test["name"] for test in tests}
        print("unit_tests.toml names unknown tests: " + ", ".join(n for n in opts.select if n not in known_names))
        return 1
    if not tests:
        print("no simulation test matched")
        return 1
    for folder in ("logs", "data", "cases", "points"):
        (BUILD / folder).mkdir(parents=True, exist_ok=True)

    record = BUILD / "runs.json"
    known = json.loads(record.read_text()) if record.is_file() else {}
    if opts.report:
        runs = {}
        for test in tests:
            runs[test["name"]] = tuple(known.get(test["name"], (False, "no record of a coverage run", 0.0)))
    else:
        runs = build_and_run(tests, opts.jobs, parse_build_jobs(opts.build_jobs))
        known.update(runs)
        record.write_text(json.dumps(known, indent=1))

    data_files = [BUILD / "data" / f"{test['name']}.dat" for test in tests]
    present = [path for path in data_files if path.is_file()]
    for path in data_files:
        if not path.is_file():
            runs[path.stem] = (False, "no coverage data file", runs[path.stem][2])
    # a test of the lists' known issues is listed but does not fail the target
    known_issue = {test["name"]: test["known_issue"] for test in tests if test.get("known_issue")}
    failed = [name for name, (ok, _, _) in runs.items() if not ok and name not in known_issue]
    if not present:
        print("no coverage data to summarize")
        return 1

    merged = BUILD / "merged.dat"
    tool("--write", merged, *present)
    tool("--annotate", BUILD / "annotated", "--annotate-min", "1", merged)
    totals, banks = code_figures(merged, rules)
    builds = {test["name"]: test["build"] for test in tests}
    by_build = {}
    for build in sorted({builds[path.stem] for path in present}):
        merged_build = BUILD / f"merged_{build}.dat"
        tool("--write", merged_build, *[path for path in present if builds[path.stem] == build])
        by_build[build], _ = code_figures(merged_build, rules, f"_{build}", tally=False)
    points = collect_points(present)
    summary, goal_met, plan_met, stale, missing = write_summary(totals, banks, rules, points, runs, scripts,
                                                                known_issue,
                                                                None if opts.report else time.time() - began,
                                                                builds, by_build)
    (BUILD / "summary.txt").write_text(summary)
    print(summary)
    if opts.choose:
        if opts.select or not opts.report:
            print("--choose needs --report on the data of a full run")
            return 1
        chosen = choose_unit_tests(tests, rules, runs)
        print(f"{UNIT_TESTS.relative_to(ROOT)}: {len(chosen)} tests in "
              f"{len({image_key(t) for t in tests if t['name'] in chosen})} images")

    problems = []
    if failed:
        problems.append(f"{len(failed)} failed runs")
    # A subset of tests cannot be held to the goal, the plan or the
    # exclusions. A reduced run is held to the goal and to the figures of the
    # changed units, and only a full run to the plan and the exclusions.
    full = not opts.select
    if full or opts.reduced:
        if not goal_met:
            problems.append("the 90 % goal not met")
        if missing:
            problems.append("no figures for " + ", ".join(missing))
    if full:
        if not plan_met:
            problems.append("plan cover points missed")
        if stale:
            problems.append(f"{len(stale)} exclusions that match no record")
    if opts.reduced:
        print("coverage: reduced run, plan cover points and exclusions are judged on a full run only")
    if problems:
        print("coverage: " + ", ".join(problems))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
