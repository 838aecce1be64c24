#!/usr/bin/env python3
# ============================================================================
# corners.py : elaboration at the ends of the parameter ranges
# ============================================================================

import argparse
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent

# Package values are replaced in copies of the package files named by the
# build's file list. Module parameters go to the top through -G.
CORNERS = [
    # name              build        top                  package values, top parameters
    ("lanes_16",        "layout",    "gw_core",           {"LANES": 16, "NMAX_DEC": 256}, {}),
    ("lanes_32",        "handset",   "gw_top",            {"LANES": 32}, {}),
    ("lanes_64_core",   "layout",    "gw_core",           {"LANES": 64, "NMAX_DEC": 1024}, {}),
    ("lmax_1",          "layout",    "gw_core",           {"LMAX": 1}, {}),
    ("lmax_1_top",      "smallcell", "gw_top",            {"LMAX": 1}, {}),
    ("lmax_2_top",      "handset",   "gw_top",            {"LMAX": 2}, {}),
    ("lmax_4_top",      "smallcell", "gw_top",            {"LMAX": 4}, {}),
    ("lmax_8_core",     "layout",    "gw_core",           {"LMAX": 8}, {}),
    ("lmax_16_core",    "layout",    "gw_core",           {"LMAX": 16, "FORK_CYCLES": 4}, {}),
    ("fork_4_core",     "layout",    "gw_core",           {"LMAX": 8, "FORK_CYCLES": 4}, {}),
    ("nmax_dec_32",     "layout",    "gw_core",           {"NMAX_DEC": 32, "LANES": 8}, {}),
    ("nmax_dec_64",     "layout",    "gw_core",           {"NMAX_DEC": 64, "LANES": 8}, {}),
    ("nmax_dec_256",    "layout",    "gw_core",           {"NMAX_DEC": 256, "LANES": 16}, {}),
    ("nmax_dec_1024",   "handset",   "gw_top",            {"NMAX_DEC": 1024}, {}),
    ("cores_2",         "smallcell", "gw_top",            {"NUM_CORES": 2}, {}),
    ("cores_3",         "handset",   "gw_top",            {"NUM_CORES": 3}, {}),
    ("nmax_enc_1024",   "smallcell", "gw_top",            {"NMAX_ENC": 1024}, {}),
    ("all_types",       "handset",   "gw_top",            {"DEC_TYPES": "8'b0000_0111", "ENC_TYPES": "8'b0111_0000",
                                                           "NMAX_DEC": 1024}, {}),
    ("crc_24_uci",      "smallcell", "gw_top",            {"DEC_CRC_W": 24}, {}),
    ("pool_8",          "handset",   "gw_top",            {"POOL_SIZE": 8}, {}),
    ("pool_30",         "smallcell", "gw_top",            {"POOL_SIZE": 30}, {}),
    ("pool_rsvd_1",     "handset",   "gw_top",            {"POOL_RSVD": 1}, {}),
    ("pool_rsvd_4",     "handset",   "gw_top",            {"POOL_RSVD": 4}, {}),
    ("fetch_fifo_8",    "handset",   "gw_recovery_fetch", {}, {"FIFO_DEPTH": 8}),
    ("fetch_fifo_64",   "handset",   "gw_recovery_fetch", {}, {"FIFO_DEPTH": 64}),
    ("read_fifo_16",    "handset",   "gw_intake_pack",    {}, {"READ_DEPTH": 16}),
    ("read_fifo_64",    "handset",   "gw_intake_pack",    {}, {"READ_DEPTH": 64}),
    ("data_fifo_32",    "handset",   "gw_intake_write",   {}, {"DATA_DEPTH": 32}),
    ("data_fifo_64",    "handset",   "gw_intake_write",   {}, {"DATA_DEPTH": 64}),
]

# Values just outside a range, which must fail to elaborate
EXCLUDED = [
    ("lanes_4",         "layout",    "gw_core",           {"LANES": 4, "NMAX_DEC": 64}, {}),
    ("lanes_8_n256",    "layout",    "gw_core",           {"LANES": 8, "NMAX_DEC": 256}, {}),
    ("lanes_128",       "layout",    "gw_core",           {"LANES": 128, "NMAX_DEC": 1024}, {}),
    ("lmax_3",          "layout",    "gw_core",           {"LMAX": 3}, {}),
    ("lmax_16_fork_3",  "layout",    "gw_core",           {"LMAX": 16, "FORK_CYCLES": 3}, {}),
    ("lmax_32",         "layout",    "gw_core",           {"LMAX": 32, "FORK_CYCLES": 4}, {}),
    ("fork_2",          "layout",    "gw_core",           {"FORK_CYCLES": 2}, {}),
    ("fork_5",          "layout",    "gw_core",           {"LMAX": 8, "FORK_CYCLES": 5}, {}),
    ("nmax_dec_16",     "layout",    "gw_core",           {"NMAX_DEC": 16, "LANES": 8}, {}),
    ("nmax_dec_2048",   "layout",    "gw_core",           {"NMAX_DEC": 2048, "LANES": 128}, {}),
    ("nmax_dec_256_top", "handset",  "gw_top",            {"NMAX_DEC": 256, "LANES": 16}, {}),
    ("nmax_dec_512_uci", "smallcell", "gw_top",           {"NMAX_DEC": 512}, {}),
    ("nmax_enc_256",    "smallcell", "gw_top",            {"NMAX_ENC": 256}, {}),
    ("nmax_enc_512_uci", "handset",  "gw_top",            {"NMAX_ENC": 512}, {}),
    ("cores_1",         "handset",   "gw_top",            {"NUM_CORES": 1}, {}),
    ("cores_4",         "smallcell", "gw_top",            {"NUM_CORES": 4}, {}),
    ("pool_7",          "handset",   "gw_top",            {"POOL_SIZE": 7}, {}),
    ("pool_31",         "handset",   "gw_top",            {"POOL_SIZE": 31}, {}),
    ("pool_rsvd_0",     "handset",   "gw_top",            {"POOL_RSVD": 0}, {}),
]


def write_corner(out, build, values):
    """Copy the build's file list, replacing the named package values."""
    out.mkdir(parents=True, exist_ok=True)
    pending = dict(values)
    lines = []
    for line in (ROOT / "rtl" / f"gw_{build}.f").read_text().splitlines():
        path = line.strip()
        if path.endswith("_pkg.sv"):
            text = (ROOT / path).read_text()
            for name in list(pending):
                pattern = rf"(localparam\s[^=;]*\b{name}\s*=)\s*[^;]+;"
                text, count = re.subn(pattern, rf"\g<1> {pending[name]};", text)
                if count:
                    del pending[name]
            if text != (ROOT / path).read_text():
                copy = out / pathlib.Path(path).name
                copy.write_text(text)
                line = str(copy)
        elif path.startswith("+incdir+"):
            line = "+incdir+" + str(ROOT / path[len("+incdir+"):])
        elif path:
            line = str(ROOT / path)
        lines.append(line)
    if pending:
        raise SystemExit(f"corners: no package value named {', '.join(pending)}")
    (out / "files.f").write_text("\n".join(lines) + "\n")
    return out / "files.f"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="corners to run, all by default")
    parser.add_argument("--list", action="store_true", help="print the corner names, longest run first")
    args = parser.parse_args()

    # legal gw_core corners are also linted by Verilator, so they take longest
    if args.list:
        runs = sorted(CORNERS, key=lambda corner: corner[2] != "gw_core") + EXCLUDED
        print(" ".join(corner[0] for corner in runs))
        return 0

    for tool in ("slang", "verilator"):
        if shutil.which(tool) is None:
            print(f"corners: {tool} not found")
            return 1
    known = {corner[0] for corner in CORNERS + EXCLUDED}
    unknown = [name for name in args.names if name not in known]
    if unknown:
        print(f"corners: unknown corner {', '.join(unknown)}")
        return 1

    failed = []
    runs = [(corner, True) for corner in CORNERS] + [(corner, False) for corner in EXCLUDED]
    for (name, build, top, values, params), legal in runs:
        if args.names and name not in args.names:
            continue
        out = ROOT / "build" / "corners" / name
        files = write_corner(out, build, values)
        command = ["slang", "-q", "--top", top, "-f", str(files)]
        for param, value in params.items():
            command += ["-G", f"{param}={value}"]
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        (out / "slang.log").write_text(result.stdout + result.stderr)

        # gw_core corners are also linted, since Verilator reads them in the tests
        if legal and top == "gw_core" and result.returncode == 0:
            lint = subprocess.run(["verilator", "--lint-only", "-Wall", "lint/verilator.vlt", "-f", str(files),
                                   "--top-module", top], cwd=ROOT, capture_output=True, text=True)
            (out / "verilator.log").write_text(lint.stdout + lint.stderr)
            if lint.returncode != 0:
                result = lint
        setting = " ".join(f"{k}={v}" for k, v in {**values, **params}.items())
        errors = [line for line in (result.stdout + result.stderr).splitlines()
                  if "error" in line.lower() or "%Warning" in line]
        if legal and result.returncode != 0:
            failed.append(name)
            print(f"corners: {name:<18} {build:<9} {top:<17} {setting}: FAIL")
            for error in errors[:6]:
                print(f"    {error.replace(str(ROOT) + '/', '')}")
        elif legal:
            print(f"corners: {name:<18} {build:<9} {top:<17} {setting}: elaborates")
        elif result.returncode == 0:
            failed.append(name)
            print(f"corners: {name:<18} {build:<9} {top:<17} {setting}: FAIL, elaborates outside its range")
        elif not errors:
            failed.append(name)
            print(f"corners: {name:<18} {build:<9} {top:<17} {setting}: FAIL, slang stopped without an error")
        else:
            first = errors[0].replace(str(ROOT) + "/", "")
            print(f"corners: {name:<18} {build:<9} {top:<17} {setting}: refused ({first})")

    if len(args.names) != 1:
        print(f"corners: {'clean' if not failed else f'{len(failed)} failed'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
