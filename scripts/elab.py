#!/usr/bin/env python3
# ============================================================================
# elab.py : Yosys elaboration check of one build
# ============================================================================

import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent


def main():
    build = sys.argv[1]
    top = sys.argv[2] if len(sys.argv) > 2 else "gw_top"
    out = ROOT / "build" / "elab" / build
    out.mkdir(parents=True, exist_ok=True)
    script = f"""
read_slang -D SYNTHESIS -f rtl/gw_{build}.f --top {top}
hierarchy -check -top {top}
proc
opt_clean
check
tee -q -o {out}/latches.txt select -list t:$dlatch t:$adlatch %u t:$dlatchsr %u t:$sr %u a:src=*gw_clk_gate.sv:* %d
tee -q -o {out}/gate_latches.txt select -list t:$dlatch a:src=*gw_clk_gate.sv:* %i
tee -o {out}/stat.txt stat
"""
    (out / "elab.ys").write_text(script)
    result = subprocess.run(["yosys", "-q", "-l", str(out / "elab.log"), "-s", str(out / "elab.ys")],
                            cwd=ROOT, capture_output=True, text=True)
    log = (out / "elab.log").read_text() if (out / "elab.log").exists() else ""
    if result.returncode != 0:
        print(result.stdout[-3000:] + result.stderr[-3000:])
        print(f"elab {build}: yosys failed with exit code {result.returncode}")
        return 1

    findings = []
    for line in log.splitlines():
        if re.search(r"Warning: .*(found logic loop|multiple conflicting drivers|is used but has no driver|"
                     r"Latch inferred|Replacing memory .* with list of registers)", line):
            findings.append(line.strip())
        if re.search(r"^\s*Warning:.*(undriven|combinatorial loop|logic loop)", line, re.I):
            findings.append(line.strip())
    # The enable latch of gw_clk_gate is the one intended latch, because the
    # clock gate needs it to hold its enable while the clock is high. Every
    # other latch is a finding.
    listed = {}
    for name in ("latches", "gate_latches"):
        listing = out / f"{name}.txt"
        if listing.exists():
            listed[name] = [l.strip() for l in listing.read_text().splitlines() if "/" in l]
        else:
            findings.append(f"{listing.name} not written by Yosys")
            listed[name] = []
    findings += [f"latch: {l}" for l in listed["latches"]]
    found = re.search(r"Found and reported (\d+) problems", log)
    if found is None:
        findings.append("check summary line not found in the Yosys log")
    elif int(found.group(1)) != 0:
        findings.append(f"check reported {found.group(1)} problems")

    findings = sorted(set(findings))
    for finding in findings:
        print(f"elab {build}: {finding}")
    waived = len(listed["gate_latches"])
    note = f", {waived} clock-gate enable latches waived" if waived else ""
    print(f"elab {build}: {'clean' if not findings else f'{len(findings)} findings'}{note}")
    return 1 if findings else 0


if __name__ == "__main__":
    sys.exit(main())
