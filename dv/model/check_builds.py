#!/usr/bin/env python3
# ============================================================================
# check_builds.py : model build table against the build packages
# ============================================================================

import pathlib
import re
import sys

from gwmodel import construct as con
from gwmodel import params as prm

ROOT = pathlib.Path(__file__).resolve().parents[2]

failures = []


def check(condition, text):
    if not condition:
        failures.append(text)


def package_values(path):
    values = {}
    for match in re.finditer(r"localparam\s+[^=;]*?\b([A-Z_0-9]+)\s*=\s*([^;]+);", path.read_text()):
        text = match.group(2).strip()
        sized = re.fullmatch(r"\d+'([bdh])([0-9a-fA-F_]+)", text)
        if sized:
            base = {"b": 2, "d": 10, "h": 16}[sized.group(1)]
            values[match.group(1)] = int(sized.group(2).replace("_", ""), base)
        elif re.fullmatch(r"\d+", text):
            values[match.group(1)] = int(text)
    return values


def type_mask(job_types):
    return sum(1 << job_type for job_type in job_types)


# ----------------------------------------------------------------------------
# Every build of the model against its package, and every package is modelled
# ----------------------------------------------------------------------------

packages = {path.name[len("gw_cfg_"):-len("_pkg.sv")]
            for path in (ROOT / "rtl" / "common").glob("gw_cfg_*_pkg.sv")}
check(packages == set(prm.BUILDS), "build packages {} against model builds {}".format(
    sorted(packages), sorted(prm.BUILDS)))

for name, build in sorted(prm.BUILDS.items()):
    path = ROOT / "rtl" / "common" / "gw_cfg_{}_pkg.sv".format(name)
    check((ROOT / "rtl" / "gw_{}.f".format(name)).exists(), name + " file list missing")
    if not path.exists():
        check(False, name + " package missing")
        continue
    values = package_values(path)
    wanted = {
        "BUILD_ID":  build["id"],
        "NMAX_DEC":  1 << build["n_max_dec"],
        "NMAX_ENC":  1 << build["n_max_enc"],
        "NUM_CORES": build["cores"],
        "LMAX":      build["list_max"],
        "LANES":     build["lanes"],
        "DEC_TYPES": type_mask(build["decode"]),
        "ENC_TYPES": type_mask(build["encode"]),
        "FORK_CYCLES": build["fork"],
        "SELECT_CYCLES": con.COST_SELECT,
    }
    for key, value in wanted.items():
        check(values.get(key) == value, "{} {}: package {} model {}".format(name, key, values.get(key), value))
    print("{}: {}".format(name, " ".join("{}={}".format(key, values.get(key)) for key in wanted)))

# ----------------------------------------------------------------------------
# Build limits in the field checks and the cost table
# ----------------------------------------------------------------------------

for name, build in sorted(prm.BUILDS.items()):
    job_type = build["decode"][0]
    a, e = (32, 864) if job_type == prm.DEC_PBCH else (40, 1 << build["n_max_dec"])
    check(prm.fields_ok(job_type, a, e, build["list_max"], build=name), name + " largest decode accepted")
    check(not prm.fields_ok(job_type, a, e, build["list_max"] + 1, build=name), name + " L above LMAX accepted")

    lanes = build["lanes"]
    top = lanes.bit_length() - 1
    for stage in range(1, 11):
        inner = 1 if stage <= top else (1 << (stage - 1)) // lanes + 2
        check(con.op_cost(stage, 11, lanes) == inner, "{} op({}) not {}".format(name, stage, inner))
        check(con.op_cost(stage, stage, lanes) == max(1, (1 << (stage - 1)) // lanes) + 2,
              "{} op({}) at the root".format(name, stage))

# UCI at A = 40, E = 512 needs N = 512, above the layout build's NMAX
check(prm.code_params(prm.DEC_UCI, 40, 512)["n_log2"] == 9, "N of A = 40, E = 512")
check(prm.fields_ok(prm.DEC_UCI, 40, 512, build="smallcell"), "A = 40, E = 512 in the small-cell build")
check(not prm.fields_ok(prm.DEC_UCI, 40, 512, build="layout"), "A = 40, E = 512 in the layout build")

for text in failures:
    print("failure:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
