#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL mutants
# ============================================================================
"""Deliberate test bugs. Each row of dv/mutants/table.tsv is a one-line fault
applied to a copy of the tree and run against its catching test. A mutant is
killed only when that test fails in simulation (a check or the testbench's
cycle watchdog). A build error or a wall-clock time-out is not a kill.
A waived row must instead pass an equivalence proof against the clean RTL."""

import argparse
import concurrent.futures
import csv
import json
import os
import pathlib
import random
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
HISTORY = ROOT / "build" / "mutants" / "durations.json"

# A waiver's proof runs for minutes in one Yosys process, so without a
# recorded time it is placed among the first jobs.
PROOF_WEIGHT = 600
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "state"]

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("ge_to_gt", r">=", ">"),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:>])", "+"),
    ("drop_not", r"!(?!=)", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("xor_to_or", r"\^(?!\{)", "|"),
]

# A widened part-select or cast whose extra bits the assignment truncates,
# or a resized cast of a literal that still fits, gives an equivalent mutant.
# The script cannot see the target width, so these forms are never drawn.
LITERAL = re.compile(r"\s*(\d+|\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+)\s*")


def enclosing(code, position, opening, closing):
    """Start of the innermost opening bracket around position, or -1."""
    depth = 0
    for index in range(position - 1, -1, -1):
        if code[index] == closing:
            depth += 1
        elif code[index] == opening:
            if depth == 0:
                return index
            depth -= 1
    return -1


def closing_of(code, start, opening, closing):
    depth = 0
    for index in range(start, len(code)):
        if code[index] == opening:
            depth += 1
        elif code[index] == closing:
            depth -= 1
            if depth == 0:
                return index
    return -1


def equivalent_form(code, name, match):
    # upper bound of a part-select made wider
    if name == "minus_to_plus":
        bracket = enclosing(code, match.start(), "[", "]")
        if bracket >= 0:
            end = closing_of(code, bracket, "[", "]")
            inner = code[bracket + 1:end if end >= 0 else len(code)]
            colon = inner.find(":")
            if colon >= 0 and match.start() < bracket + 1 + colon:
                return True

    # width of a cast made wider, which the assignment truncates again
    if name == "minus_to_plus":
        paren = enclosing(code, match.start(), "(", ")")
        if paren >= 0:
            end = closing_of(code, paren, "(", ")")
            if end >= 0 and code[end + 1:end + 3] == "'(":
                return True

    # width of a cast of a literal
    if name in ("plus_to_minus", "minus_to_plus"):
        start = match.start()
        while True:
            paren = enclosing(code, start, "(", ")")
            if paren < 0:
                break
            end = closing_of(code, paren, "(", ")")
            if end >= 0 and code[end + 1:end + 3] == "'(":
                operand_end = closing_of(code, end + 2, "(", ")")
                if operand_end >= 0 and LITERAL.fullmatch(code[end + 3:operand_end]):
                    return True
            start = paren
    return False


def usable_matches(code, operator):
    name, pattern, _ = operator
    return [match for match in re.finditer(pattern, code) if not equivalent_form(code, name, match)]


CONTROL_HINTS = re.compile(r"state|phase|valid|ready|done|start|count|_q\s*<=|if\s*\(|case|last|free|busy")


def checker_lines(text):
    """Lines of `ifndef SYNTHESIS blocks and of elaboration checks.

    Neither is logic of the design. A fault in a simulation-only checker is
    caught by the checker itself, and a weakened parameter check only shows
    in an illegal configuration."""
    skipped, stack = set(), []
    for number, line in enumerate(text, start=1):
        word = line.strip().split()
        if word and word[0] in ("`ifdef", "`ifndef"):
            stack.append(word[0] == "`ifndef" and len(word) > 1 and word[1] == "SYNTHESIS")
        elif word and word[0] in ("`else", "`elsif") and stack:
            stack[-1] = False
        elif word and word[0] == "`endif" and stack:
            stack.pop()
        if any(stack):
            skipped.add(number)
        following = text[number] if number < len(text) else ""
        if re.search(r"\bbegin\s*:", line) and "$error" in following:
            skipped.add(number)
    return skipped


def rtl_lines(units, files=None):
    candidates = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if files and str(path.relative_to(ROOT)) not in files:
                continue
            text = path.read_text().splitlines()
            skipped = checker_lines(text)
            for number, line in enumerate(text, start=1):
                stripped = line.strip()
                if not stripped or stripped.startswith("//") or stripped.startswith("`"):
                    continue
                if number in skipped:
                    continue
                if re.match(r"^(input|output|logic|localparam|parameter|typedef|import|module|endmodule|end|begin)\b",
                            stripped):
                    continue
                code = line.split("//")[0]
                if re.search(r"assert|\|->|\|=>|GW_|function|genvar|for\s*\(|rst_ni\)|^\s*\)|^\s*[a-z_]+_t\b", code):
                    continue
                if not re.search(r"<=|[^=!<>]=[^=]|\bif\s*\(|\?", code):
                    continue
                if any(usable_matches(code, op) for op in OPERATORS):
                    kind = "control" if CONTROL_HINTS.search(line) else "datapath"
                    candidates.append((unit, str(path.relative_to(ROOT)), number, kind, line))
    return candidates


def changed_lines(revision):
    """Lines of rtl/ that the diff from revision to the work tree adds or rewrites."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl/"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    changed = set()
    current = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            current = line[6:] if line.startswith("+++ b/") else None
            continue
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk and current:
            first = int(hunk.group(1))
            changed.update((current, number) for number in range(first, first + int(hunk.group(2) or 1)))
    return changed


def draw(opts):
    rows = load()
    taken = {(row["file"], int(row["line"])) for row in rows}
    files = set(opts.files.split(",")) if opts.files else None
    candidates = [c for c in rtl_lines(opts.units.split(","), files) if (c[1], c[2]) not in taken]
    if opts.since:
        changed = changed_lines(opts.since)
        candidates = [c for c in candidates if (c[1], c[2]) in changed]
    # the draw order comes from shuf with a fixed random source, as the flow prescribes
    listing = "\n".join(f"{i}" for i in range(len(candidates)))
    seed_file = ROOT / "build" / "mutants" / "seed"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(random.Random(opts.seed).randbytes(1 << 16))
    order = subprocess.run(["shuf", f"--random-source={seed_file}"], input=listing, capture_output=True,
                           text=True, check=True).stdout.split()
    control = [candidates[int(i)] for i in order if candidates[int(i)][3] == "control"]
    datapath = [candidates[int(i)] for i in order if candidates[int(i)][3] == "datapath"]
    chooser = random.Random(opts.seed)
    wanted = opts.control if opts.control is not None else (opts.count + 1) // 2
    picked = control[:wanted] + datapath[: opts.count - wanted]
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    drawn = []
    for unit, file, number, kind, line in picked:
        code = line.split("//")[0]
        usable = [op for op in OPERATORS if usable_matches(code, op)]
        operator = chooser.choice(usable)
        match = chooser.choice(usable_matches(code, operator))
        replacement = operator[2]
        new = line[: match.start()] + replacement + line[match.end():]
        drawn.append({"id": str(next_id), "unit": unit, "file": file, "line": str(number), "kind": kind,
                      "old": line.strip(), "new": new.strip(), "test": opts.test_for.get(unit, ""),
                      "state": "drawn"})
        next_id += 1
    append(drawn)
    print(f"drew {len(picked)} mutants into {TABLE.relative_to(ROOT)}")
    return 0


def load():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def append(rows):
    # The new rows go below the existing text, so the comment rows of lines
    # that are gone stay where they are.
    if not TABLE.exists():
        save(rows)
        return
    with TABLE.open("a", newline="") as handle:
        csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t").writerows(rows)


def save(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the tree.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)


def seed_images(test_name, build_dir):
    """Copy the clean image of the test into the mutant's build folder.

    The mutant tree is still verilated from its own sources. The copy only
    lets make keep the objects of generated files that the mutation left
    unchanged."""
    sys.path.insert(0, str(ROOT / "scripts"))
    import run_tests
    clean = pathlib.Path(os.environ.get("GW_BUILD_DIR", ROOT / "build" / "sim")).resolve()
    for test in run_tests.load_tests([test_name], exact=True):
        key = run_tests.image_key(test)
        if key[0] == "script":
            continue
        source = clean / run_tests.image_name(key)
        if (source / f"V{key[1]}").is_file():
            shutil.copytree(source, build_dir / run_tests.image_name(key), symlinks=True, dirs_exist_ok=True)


def prune_seeds():
    """Reduce the clean images that seeded the mutant trees to their executables."""
    sys.path.insert(0, str(ROOT / "scripts"))
    import run_tests
    clean = pathlib.Path(os.environ.get("GW_BUILD_DIR", ROOT / "build" / "sim")).resolve()
    for name in sorted(run_tests.mutant_images()):
        if (clean / name).is_dir():
            run_tests.prune_image(clean / name)


def mutate(row, tree):
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def proof_build(row):
    """Build of the row's catching test, else the first file list that holds its file.

    A line that matters only at LMAX = 16 is caught by a test of the l16 build,
    and its proof must elaborate with that build's configuration package."""
    sys.path.insert(0, str(ROOT / "scripts"))
    import run_tests
    for test in run_tests.load_tests([row["test"]], exact=True) if row["test"] else []:
        if test.get("kind") != "script" and (ROOT / "rtl" / f"gw_{test['build']}.f").is_file():
            return test["build"]
    for build in ["handset", "smallcell", "l16"]:
        if row["file"] in (ROOT / "rtl" / f"gw_{build}.f").read_text().split():
            return build
    return "smallcell"


def prove_one(row, workdir):
    """Prove a waived mutant equivalent to the clean RTL with the Yosys equiv passes.

    The module is elaborated on its own with its default parameters, so a
    waiver on a module whose parent overrides them needs a proof at the parent.
    Registers are matched by name, so the proof is sequential over the same
    state."""
    if workdir.exists():
        shutil.rmtree(workdir)
    for side in ["gold", "gate"]:
        shutil.copytree(ROOT / "rtl", workdir / side / "rtl")
    if not mutate(row, workdir / "gate"):
        return "line gone"
    module = re.search(r"^module\s+(\w+)", (ROOT / row["file"]).read_text(), re.M).group(1)
    build = proof_build(row)

    # the widened select may run past the vector, which slang rejects by default
    script = []
    for side in ["gold", "gate"]:
        script += [f"read_slang -D SYNTHESIS -Wno-error=range-oob --dir-prefix {side}/ -I {side}/rtl/common "
                   f"-f {side}/rtl/gw_{build}.f --top {module}",
                   "proc", "flatten", f"rename {module} {side}", f"design -stash {side}"]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "memory_map", "async2sync", "opt_clean",
               "equiv_make gold gate equiv", "hierarchy -top equiv",
               "equiv_simple", "equiv_induct", "equiv_status -assert"]
    (workdir / "equiv.ys").write_text("\n".join(script) + "\n")
    try:
        result = subprocess.run(["yosys", "-q", "-l", "equiv.log", "-s", "equiv.ys"], cwd=workdir,
                                capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return "proof timed out"
    except FileNotFoundError:
        return "no yosys"
    log = (workdir / "equiv.log").read_text() if (workdir / "equiv.log").exists() else ""
    if result.returncode == 0 and "Equivalence successfully proven!" in log:
        return "proven equivalent"
    if re.search(r"Found \d+ unproven \$equiv cells in 'equiv_status -assert'", log):
        return "not proven equivalent"
    return "proof failed to run"


def run_one(row, workdir, compile_jobs=4):
    if workdir.exists():
        shutil.rmtree(workdir)
    workdir.mkdir(parents=True)
    for part in ["rtl", "dv", "model", "scripts", "lint", "formal"]:
        shutil.copytree(ROOT / part, workdir / part)
    if not mutate(row, workdir):
        return "line gone"
    # same folder depth as the clean build, so the generated makefiles match
    seed_images(row["test"], workdir / "build" / "sim")
    env = dict(os.environ, GW_BUILD_DIR=str(workdir / "build" / "sim"))
    result = subprocess.run([sys.executable, "scripts/run_tests.py", "-j", "2", "--compile-jobs", str(compile_jobs),
                             "--exact", row["test"]], cwd=workdir, capture_output=True, text=True, env=env)
    out = result.stdout
    # The mutant's images are not reused, and a full run of them would fill
    # several GB: keep the copied tree and the logs only.
    for image in (workdir / "build" / "sim").glob("*/*"):
        if image.is_dir() and image.parent.name != "logs":
            shutil.rmtree(image)
    if "compile failed" in out:
        return "does not build"
    if "wall-clock time-out" in out:
        return "survived (time-out)"
    if re.search(r"^0 passed, 1 failed", out, re.M):
        return "killed"
    if re.search(r"^1 passed, 0 failed", out, re.M):
        return "survived"
    return "no result"


def load_history():
    try:
        return json.loads(HISTORY.read_text())
    except (OSError, ValueError):
        return {}


def expected_seconds(row, history):
    """Time of the row's last run, else the clean build and run time of its test."""
    if row["id"] in history:
        return history[row["id"]]
    if row["state"].startswith("waived"):
        return PROOF_WEIGHT
    sys.path.insert(0, str(ROOT / "scripts"))
    import run_tests
    tests = run_tests.load_tests([row["test"]], exact=True)
    if not tests:
        return 0
    clean = run_tests.load_history()
    key = run_tests.image_key(tests[0])
    if key[0] == "script":
        compile_time = 0
    else:
        compile_time = clean.get("compile " + run_tests.image_name(key),
                                 run_tests.HEAVY_IMAGES.get(key[1], run_tests.LIGHT_WEIGHT))
    return compile_time + clean.get(tests[0]["name"], tests[0]["timeout"] / 6)


def run(opts):
    rows = load()
    if not rows:
        print("no mutant table")
        return 1
    units = set(opts.units.split(",")) if opts.units else None
    ids = set(opts.ids.split(",")) if opts.ids else None
    chosen = [row for row in rows
              if (units is None or row["unit"] in units) and (ids is None or row["id"] in ids)]
    selected = [row for row in chosen if row["test"] and not row["state"].startswith("waived")]
    waived = [row for row in chosen if row["state"].startswith("waived")]
    if opts.part == "proofs":
        selected = []
    elif opts.part == "runs":
        waived = []
    if not selected and not waived:
        print("no mutant selected")
        return 1
    workers = opts.jobs or max(1, (os.cpu_count() or 2) // 2)
    history = load_history()

    # Runs and proofs share one pool, and the longest start first
    def timed(action, row):
        begin = time.monotonic()
        if action is run_one:
            state = run_one(row, ROOT / "build" / "mutants" / row["id"], opts.compile_jobs)
        else:
            state = action(row, ROOT / "build" / "mutants" / row["id"])
        history[row["id"]] = round(time.monotonic() - begin, 1)
        return state

    jobs = [(run_one, row) for row in selected] + [(prove_one, row) for row in waived]
    jobs.sort(key=lambda job: -expected_seconds(job[1], history))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {job[1]["id"]: pool.submit(timed, *job) for job in jobs}
        outcome = {key: future.result() for key, future in futures.items()}
    states = [outcome[row["id"]] for row in selected]
    proofs = [outcome[row["id"]] for row in waived]
    # the proofs and the runs may finish in separate processes
    recorded = {row["id"] for row in selected + waived}
    merged = load_history()
    merged.update({key: value for key, value in history.items() if key in recorded})
    HISTORY.parent.mkdir(parents=True, exist_ok=True)
    HISTORY.write_text(json.dumps(merged, indent=1, sort_keys=True) + "\n")
    if opts.prune:
        prune_seeds()

    # a row recorded as killed must stay killed; listed survivors are reported
    killed = survived = regressions = 0
    for row, state in zip(selected, states):
        expected = row["state"]
        listed = expected.startswith("survived")
        note = " (listed survivor)" if listed and state != "killed" else ""
        print(f"mutant {row['id']:>3} {row['unit']:<10} {state}{note}: {row['file']}:{row['line']}")
        if state == "killed":
            killed += 1
        else:
            survived += 1
            if not listed:
                regressions += 1

    # a waiver holds only while its equivalence proof passes
    unproven = 0
    for row, state in zip(waived, proofs):
        print(f"mutant {row['id']:>3} {row['unit']:<10} {state} (waived): {row['file']}:{row['line']}")
        if state != "proven equivalent":
            unproven += 1
    print(f"mutants: {killed} killed, {survived} not killed, {len(waived)} waived, {unproven} waivers unproven")
    print(f"{killed + survived - regressions + len(waived) - unproven} passed, {regressions + unproven} failed")
    return 0 if regressions + unproven == 0 else 1


def relocate(_opts):
    """Move each row whose line shifted to the one line that still holds its old text."""
    with TABLE.open(newline="") as handle:
        lines = handle.read().splitlines(keepends=True)
    moved = 0
    for number, line in enumerate(lines):
        fields = line.rstrip("\r\n").split("\t")
        if line.startswith("#") or len(fields) != len(FIELDS) or fields[0] == "id":
            continue
        row = dict(zip(FIELDS, fields))
        path = ROOT / row["file"]
        text = [source.strip() for source in path.read_text().splitlines()] if path.exists() else []
        index = int(row["line"]) - 1
        if index < len(text) and text[index] == row["old"]:
            continue
        hits = [position + 1 for position, source in enumerate(text) if source == row["old"]]
        if len(hits) != 1:
            print(f"mutant {row['id']:>3} {row['file']}:{row['line']}: {len(hits)} lines hold the old text, left")
            continue
        print(f"mutant {row['id']:>3} {row['file']}:{row['line']} moved to line {hits[0]}")
        fields[FIELDS.index("line")] = str(hits[0])
        lines[number] = "\t".join(fields) + line[len(line.rstrip("\r\n")):]
        moved += 1
    with TABLE.open("w", newline="") as handle:
        handle.write("".join(lines))
    print(f"{moved} rows moved")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--units", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--control", type=int, default=None, help="how many of them in control logic")
    draw_parser.add_argument("--tests", default="", help="unit=test,...")
    draw_parser.add_argument("--since", default="", help="only lines changed since this revision")
    draw_parser.add_argument("--files", default="", help="only these files of the units, paths from the top")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("-j", "--jobs", type=int, default=0, help="mutants at a time")
    run_parser.add_argument("--compile-jobs", type=int, default=4, help="C++ jobs per mutant image build")
    run_parser.add_argument("--part", choices=["all", "proofs", "runs"], default="all",
                            help="only the equivalence proofs of the waived rows, or only the mutant runs")
    run_parser.add_argument("--prune", action="store_true",
                            help="afterwards keep only the executables of the clean images the mutants copied")
    sub.add_parser("relocate")
    opts = parser.parse_args()
    if opts.command == "draw":
        opts.test_for = dict(item.split("=") for item in opts.tests.split(",") if item)
        return draw(opts)
    if opts.command == "relocate":
        return relocate(opts)
    return run(opts)


if __name__ == "__main__":
    sys.exit(main())
