#!/usr/bin/env python3
# ============================================================================
# check_regs.py : register header against gw_pkg
# ============================================================================

import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[3]
PKG = ROOT / "rtl" / "common" / "gw_pkg.sv"
HEADER = ROOT / "sw" / "gw_regs.h"

ENUM_WIDTH = {"job_type_e": 4, "status_e": 4}
STRUCTS = {"desc_t": "GW_DESC_", "record_t": "GW_REC_", "cpl_t": "GW_CPL_"}


def clog2(value):
    return (value - 1).bit_length()


def sv_literal(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    return None


def package_values(source):
    values = {}
    for match in re.finditer(r"localparam\s+([^=;]*?)\b(\w+)\s*=\s*([^;]+);", source):
        name, expr = match.group(2), match.group(3).strip()
        literal = sv_literal(expr)
        if literal is not None:
            values[name] = literal
            continue
        expr = expr.replace("$clog2", "clog2").replace("<<<", "<<").replace("/", "//")
        try:
            values[name] = int(eval(expr, {"clog2": clog2}, dict(values)))
        except (NameError, SyntaxError, TypeError, AttributeError):
            pass
    return values


def enum_values(source, name):
    body = re.search(r"typedef enum logic \[\d+:0\] \{([^}]*)\}\s*" + name + ";", source).group(1)
    return {key: sv_literal(value) for key, value in re.findall(r"(\w+)\s*=\s*([^,\s]+)", body)}


def struct_fields(source, name, values):
    body = re.search(r"typedef struct packed \{([^{}]*)\}\s*" + name + ";", source).group(1)
    fields = []
    for line in body.strip().splitlines():
        line = line.strip().rstrip(";")
        match = re.fullmatch(r"logic\s*\[(.+):0\]\s+(\w+)", line)
        if match:
            width = int(eval(match.group(1).replace("$clog2", "clog2"), {"clog2": clog2}, dict(values))) + 1
            fields.append((match.group(2), width))
            continue
        match = re.fullmatch(r"logic\s+(\w+)", line)
        if match:
            fields.append((match.group(1), 1))
            continue
        match = re.fullmatch(r"(\w+_e)\s+(\w+)", line)
        if match:
            fields.append((match.group(2), ENUM_WIDTH[match.group(1)]))
            continue
        raise ValueError(f"{name}: cannot read field '{line}'")
    position = 0
    layout = {}
    for field, width in reversed(fields):
        layout[field] = (position, width)
        position += width
    return layout, position


def header_values(text):
    defines = {}
    for match in re.finditer(r"^#define\s+(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", text, re.M):
        defines[match.group(1)] = int(match.group(2), 0)
    return defines


def build_ids():
    ids = {}
    for path in sorted((ROOT / "rtl" / "common").glob("gw_cfg_*_pkg.sv")):
        name = re.fullmatch(r"gw_cfg_(\w+)_pkg\.sv", path.name).group(1)
        ids[name] = package_values(path.read_text())["BUILD_ID"]
    return ids


def list_macros():
    """GW_LIST_SIZE of every field and GW_LIST_FIELD of every size, from the compiled header."""
    program = "\n".join([
        '#include <stdio.h>',
        '#include "gw_regs.h"',
        'int main(void) {',
        '  for (unsigned v = 0; v < 16; v++) printf("size %u %u\\n", v, GW_LIST_SIZE(v));',
        '  for (unsigned v = 1; v <= 16; v++) printf("field %u %u\\n", v, GW_LIST_FIELD(v));',
        '  return 0;',
        '}',
    ])
    with tempfile.TemporaryDirectory() as folder:
        source = pathlib.Path(folder) / "list.c"
        binary = pathlib.Path(folder) / "list"
        source.write_text(program + "\n")
        subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-I", str(HEADER.parent), "-o", str(binary),
                        str(source)], check=True)
        output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    return [tuple(int(word) if word.isdigit() else word for word in line.split()) for line in output.splitlines()]


def main():
    source = PKG.read_text()
    defines = header_values(HEADER.read_text())
    values = package_values(source)
    problems = []
    checked = 0

    def expect(name, value):
        nonlocal checked
        checked += 1
        if name not in defines:
            problems.append(f"{name} missing from the header (package value {value:#x})")
        elif defines[name] != value:
            problems.append(f"{name} is {defines[name]:#x}, package gives {value:#x}")

    # register offsets and strides
    for name, value in values.items():
        if name.startswith("REG_") and name not in ("REG_ADDR_W", "REG_DATA_W"):
            expect("GW_" + name, value)
        elif name.startswith(("RING_", "TAG_")) and name not in ("RING_IDX_W", "TAG_GEN_W"):
            expect("GW_" + name, value)
        elif name.startswith(("CTRL_", "IRQ_")):
            expect("GW_" + name + "_BIT", value)
        elif name.startswith("ERR_"):
            expect("GW_" + name + "_BIT", value)
    expect("GW_ID_VALUE", values["GW_ID_VALUE"])
    expect("GW_RELEASE", values["GW_RELEASE"])
    expect("GW_NUM_RINGS", values["NUM_RINGS"])
    expect("GW_NUM_TAGS", values["NUM_TAGS"])
    expect("GW_DESC_BYTES", values["DESC_BYTES"])
    expect("GW_RECORD_BYTES", values["RECORD_BYTES"])
    expect("GW_CPL_BYTES", values["CPL_BYTES"])

    # build numbers of the configuration packages
    for name, value in build_ids().items():
        expect("GW_BUILD_" + name.upper(), value)

    # list field, 0 standing for 16
    for kind, value, result in list_macros():
        checked += 1
        wanted = (16 if value == 0 else value) if kind == "size" else value % 16
        if result != wanted:
            macro = "GW_LIST_SIZE" if kind == "size" else "GW_LIST_FIELD"
            problems.append(f"{macro}({value}) is {result}, expected {wanted}")

    # job types and status codes
    for key, value in enum_values(source, "job_type_e").items():
        expect("GW_" + key, value)
    for key, value in enum_values(source, "status_e").items():
        expect("GW_" + key, value)

    # host-memory formats
    for struct, prefix in STRUCTS.items():
        layout, total = struct_fields(source, struct, values)
        named = set()
        for field, (position, width) in layout.items():
            if field.startswith("rsvd"):
                continue
            if position // 32 != (position + width - 1) // 32:
                problems.append(f"{struct}.{field} crosses a 32-bit word")
            base = prefix + field.upper()
            named.add(base)
            expect(base + "_WORD", position // 32)
            expect(base + "_SHIFT", position % 32)
            expect(base + "_WIDTH", width)
        extra = {re.sub(r"_(WORD|SHIFT|WIDTH)$", "", name) for name in defines
                 if name.startswith(prefix) and re.search(r"_(WORD|SHIFT|WIDTH)$", name)} - named
        for name in sorted(extra):
            problems.append(f"{name} names no field of {struct}")
        if struct == "desc_t" and total != 8 * values["DESC_BYTES"]:
            problems.append(f"desc_t is {total} bits")
        if struct == "record_t" and total != 8 * values["RECORD_BYTES"]:
            problems.append(f"record_t is {total} bits")
        if struct == "cpl_t" and total != 8 * values["CPL_BYTES"]:
            problems.append(f"cpl_t is {total} bits")

    for problem in problems:
        print(problem)
    print(f"{checked} header values compared with gw_pkg")
    if problems or checked < 100:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
