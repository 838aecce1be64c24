#!/usr/bin/env python3
# ============================================================================
# box_budget.py : boundary timing model of black-boxed modules
# ============================================================================
"""Liberty budget model of the modules kept as black boxes in synthesis. An
input must arrive within the SDC input delay after the clock edge, and an
output appears at the clock period less the SDC output delay, which is what
the module's own run assumes of its neighbours."""

import argparse
import pathlib
import re
import sys


def sdc_budget(sdc_text):
    period = re.search(r"^\s*set\s+clk_period\s+([0-9.]+)", sdc_text, re.M)
    fraction = re.search(r"^\s*set\s+io_max\s+\[expr\s+\{\$clk_period\s*\*\s*([0-9.]+)\}\]", sdc_text, re.M)
    if not period or not fraction:
        sys.exit("box_budget: clk_period or io_max not found in the SDC")
    return float(period.group(1)), float(fraction.group(1))


def module_ports(rtlil_text, module):
    ports = []
    inside = False
    for line in rtlil_text.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "module":
            inside = words[1].lstrip("\\") == module
            continue
        if inside and words[0] == "end":
            break
        if inside and words[0] == "wire":
            width = 1
            direction = None
            index = 1
            while index < len(words) - 1:
                if words[index] == "width":
                    width = int(words[index + 1])
                    index += 2
                elif words[index] in ("input", "output", "inout"):
                    direction = words[index]
                    index += 2
                elif words[index] in ("offset", "upto", "signed"):
                    index += 2 if words[index] == "offset" else 1
                else:
                    index += 1
            if direction:
                ports.append((words[-1].lstrip("\\"), direction, width))
    return ports


def liberty(cells, clock, untimed, period, fraction):
    setup = period * (1.0 - fraction)
    delay = period * (1.0 - fraction)
    widths = sorted({width for ports in cells.values() for _, _, width in ports if width > 1})
    out = ["library (blackbox_budget) {",
           "  delay_model : table_lookup;",
           "  time_unit : \"1ps\";",
           "  voltage_unit : \"1V\";",
           "  current_unit : \"1mA\";",
           "  leakage_power_unit : \"1nW\";",
           "  pulling_resistance_unit : \"1kohm\";",
           "  capacitive_load_unit (1, ff);",
           "  nom_process : 1;",
           "  nom_temperature : 100;",
           "  nom_voltage : 0.63;",
           "  input_threshold_pct_rise : 50;",
           "  input_threshold_pct_fall : 50;",
           "  output_threshold_pct_rise : 50;",
           "  output_threshold_pct_fall : 50;",
           "  slew_lower_threshold_pct_rise : 10;",
           "  slew_lower_threshold_pct_fall : 10;",
           "  slew_upper_threshold_pct_rise : 90;",
           "  slew_upper_threshold_pct_fall : 90;"]
    for width in widths:
        out += [f"  type (bus_{width}) {{",
                "    base_type : array;",
                "    data_type : bit;",
                f"    bit_width : {width};",
                f"    bit_from : {width - 1};",
                "    bit_to : 0;",
                "    downto : true;",
                "  }"]
    for module, ports in cells.items():
        out += cell(module, ports, clock, untimed, setup, delay)
    out.append("}")
    return "\n".join(out) + "\n"


def cell(module, ports, clock, untimed, setup, delay):
    out = [f"  cell ({module}) {{",
           "    area : 0;",
           "    dont_use : true;",
           "    interface_timing : true;"]
    for name, direction, width in ports:
        kind = f"bus ({name}) {{\n      bus_type : bus_{width};" if width > 1 else f"pin ({name}) {{"
        out.append(f"    {kind}")
        out.append(f"      direction : {direction};")
        if name == clock:
            out += ["      clock : true;", "      capacitance : 1.0;", "    }"]
            continue
        if direction == "input":
            out.append("      capacitance : 1.0;")
            if name not in untimed:
                out += ["      timing () {",
                        f"        related_pin : \"{clock}\";",
                        "        timing_type : setup_rising;",
                        f"        rise_constraint (scalar) {{ values (\"{setup:.1f}\"); }}",
                        f"        fall_constraint (scalar) {{ values (\"{setup:.1f}\"); }}",
                        "      }"]
        else:
            out += ["      timing () {",
                    f"        related_pin : \"{clock}\";",
                    "        timing_type : rising_edge;",
                    f"        cell_rise (scalar) {{ values (\"{delay:.1f}\"); }}",
                    f"        cell_fall (scalar) {{ values (\"{delay:.1f}\"); }}",
                    "        rise_transition (scalar) { values (\"20.0\"); }",
                    "        fall_transition (scalar) { values (\"20.0\"); }",
                    "      }"]
        out.append("    }")
    out.append("  }")
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtlil", required=True, help="design read by synthesis, black box included")
    parser.add_argument("--module", required=True, nargs="+")
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--untimed", default="rst_ni", help="comma-separated input pins left untimed")
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    period, fraction = sdc_budget(pathlib.Path(opts.sdc).read_text())
    rtlil = pathlib.Path(opts.rtlil).read_text()
    cells = {}
    for module in opts.module:
        ports = module_ports(rtlil, module)
        if not ports:
            sys.exit(f"box_budget: no ports of {module} found in {opts.rtlil}")
        if opts.clock not in [name for name, _, _ in ports]:
            sys.exit(f"box_budget: {module} has no clock pin {opts.clock}")
        cells[module] = ports
    untimed = set(opts.untimed.split(",")) if opts.untimed else set()
    pathlib.Path(opts.out).write_text(liberty(cells, opts.clock, untimed, period, fraction))
    for module, ports in cells.items():
        print(f"box_budget: {module}, {len(ports)} ports, input setup and output delay "
              f"{period * (1.0 - fraction):.1f} ps of {period:.1f} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
