#!/usr/bin/env python3
# ============================================================================
# check_summary.py : syn/summary.py on fabricated netlists and reports
# ============================================================================

import pathlib
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
SUMMARY = ROOT / "syn" / "summary.py"

LIBERTY = """library (cells) {
  cell (DFFASRHQNx1_ASAP7_75t_R) {
    area : 0.29;
  }
  cell (INVx1_ASAP7_75t_R) {
    area : 0.04;
  }
  cell (fakeram7_64x256) {
    area : 1200.0;
  }
}
"""

# ----------------------------------------------------------------------------
# Hierarchical run: gw_top with gw_core as a modelled unit
# ----------------------------------------------------------------------------

TOP_NETLIST = r"""module gw_top (clk_i, rst_ni, d_i, q_o);
  input clk_i;
  input rst_ni;
  input d_i;
  output q_o;
  wire n0, n1, rst_n, h0, c0;
  DFFASRHQNx1_ASAP7_75t_R \u_rst_sync.chain_q_reg[0]  (.CLK(clk_i), .D(1'b1), .RESETN(rst_ni), .SETN(1'b1), .QN(n0));
  DFFASRHQNx1_ASAP7_75t_R \u_rst_sync.chain_q_reg[1]  (.CLK(clk_i), .D(n0), .RESETN(rst_ni), .SETN(1'b1), .QN(n1));
  INVx1_ASAP7_75t_R _9_ (.A(n1), .Y(rst_n));
  DFFASRHQNx1_ASAP7_75t_R \u_host.state_q_reg  (.CLK(clk_i), .D(d_i), .RESETN(rst_n), .SETN(1'b1), .QN(h0));
  gw_core u_core0 (.clk_i(clk_i), .rst_ni(rst_n), .d_i(h0), .q_o(c0));
  DFFASRHQNx1_ASAP7_75t_R out_q_reg (.CLK(clk_i), .D(c0), .RESETN(rst_n), .SETN(1'b1), .QN(q_o));
endmodule
"""

CORE_NETLIST = r"""module gw_core (clk_i, rst_ni, d_i, q_o);
  input clk_i;
  input rst_ni;
  input d_i;
  output q_o;
  wire a;
  DFFASRHQNx1_ASAP7_75t_R \u_scl.lane_q_reg  (.CLK(clk_i), .D(d_i), .RESETN(rst_ni), .SETN(1'b1), .QN(a));
  INVx1_ASAP7_75t_R _1_ (.A(a), .Y(q_o));
endmodule
"""

TOP_WC = """GW_CORNER WC
GW_RESET pins 8
GW_RESET recovery 2139.8 u_rst_sync.chain_q_reg[1]/QN u_host.state_q_reg/RESETN
GW_RESET removal 58.9 u_rst_sync.chain_q_reg[1]/QN u_host.state_q_reg/RESETN
GW_PATH reg2reg 1500.2 u_host.state_q_reg/QN out_q_reg/D
GW_PATH input 1792.8 d_i u_host.state_q_reg/D
GW_PATH output 1753.6 out_q_reg/QN q_o
GW_PATH through none
GW_PATH inside:u_host 2300.0 u_host.state_q_reg/QN u_host.state_q_reg/D
GW_PATH boundary:u_host 1500.2 u_host.state_q_reg/QN u_core0/d_i
GW_PATH boundary:u_core0 1450.0 u_core0/q_o out_q_reg/D
GW_PATH inside:u_rst_sync 2400.0 u_rst_sync.chain_q_reg[0]/QN u_rst_sync.chain_q_reg[1]/D
GW_PATH boundary:u_rst_sync 2139.8 u_rst_sync.chain_q_reg[1]/QN u_host.state_q_reg/RESETN
GW_PATH boundary:top 1450.0 u_core0/q_o out_q_reg/D
GW_TNS 0.0
GW_WNS 1450.0
"""

TOP_BC = """GW_CORNER BC
GW_RESET pins 8
GW_RESET recovery 2176.2 u_rst_sync.chain_q_reg[1]/QN u_host.state_q_reg/RESETN
GW_RESET removal 18.1 u_rst_sync.chain_q_reg[1]/QN u_host.state_q_reg/RESETN
"""

CORE_WC = """GW_CORNER WC
GW_RESET pins 1
GW_RESET recovery 1435.3 rst_ni u_scl.lane_q_reg/RESETN
GW_RESET removal 52.0 rst_ni u_scl.lane_q_reg/RESETN
GW_PATH reg2reg 2494.6 u_scl.lane_q_reg/QN u_scl.lane_q_reg/D
GW_PATH input 1435.3 rst_ni u_scl.lane_q_reg/RESETN
GW_PATH output 1753.6 u_scl.lane_q_reg/QN q_o
GW_PATH through none
GW_TNS 0.0
GW_WNS 1435.3
GW_MODEL gw_core.lib
"""

CORE_BC = """GW_CORNER BC
GW_RESET pins 1
GW_RESET recovery 1429.8 rst_ni u_scl.lane_q_reg/RESETN
GW_RESET removal 18.1 rst_ni u_scl.lane_q_reg/RESETN
"""

# ----------------------------------------------------------------------------
# Run of one module with a RAM macro, as make synth gives it
# ----------------------------------------------------------------------------

UNIT_NETLIST = r"""module gw_select (clk_i, rst_ni, d_i, q_o);
  input clk_i;
  input rst_ni;
  input d_i;
  output q_o;
  wire [63:0] dout;
  wire a;
  DFFASRHQNx1_ASAP7_75t_R addr_q_reg (.CLK(clk_i), .D(d_i), .RESETN(rst_ni), .SETN(1'b1), .QN(a));
  fakeram7_64x256 \u_ram.g_tile[0].u_macro  (.clk(clk_i), .addr_in(a), .rd_out(dout));
  DFFASRHQNx1_ASAP7_75t_R out_q_reg (.CLK(clk_i), .D(dout[0]), .RESETN(rst_ni), .SETN(1'b1), .QN(q_o));
endmodule
"""

UNIT_WC = """GW_CORNER WC
GW_RESET pins 2
GW_RESET recovery 1435.3 rst_ni addr_q_reg/RESETN
GW_RESET removal 52.0 rst_ni addr_q_reg/RESETN
GW_PATH reg2reg 2100.0 addr_q_reg/QN out_q_reg/D
GW_PATH input 1435.3 rst_ni addr_q_reg/RESETN
GW_PATH output 1753.6 out_q_reg/QN q_o
GW_PATH through none
GW_PATH macro_out 1900.0 u_ram.g_tile[0].u_macro/rd_out[0] out_q_reg/D
GW_PATH macro_in 2000.0 addr_q_reg/QN u_ram.g_tile[0].u_macro/addr_in
GW_TNS 0.0
GW_WNS 1435.3
"""

UNIT_BC = """GW_CORNER BC
GW_RESET pins 2
GW_RESET recovery 1429.8 rst_ni addr_q_reg/RESETN
GW_RESET removal 18.1 rst_ni addr_q_reg/RESETN
"""

BASE_FILES = {
    "cells.lib": LIBERTY,
    "top.v": TOP_NETLIST,
    "core.v": CORE_NETLIST,
    "top_wc.rpt": TOP_WC,
    "top_bc.rpt": TOP_BC,
    "core_wc.rpt": CORE_WC,
    "core_bc.rpt": CORE_BC,
    "unit.v": UNIT_NETLIST,
    "unit_wc.rpt": UNIT_WC,
    "unit_bc.rpt": UNIT_BC,
}


def top_args(work):
    return ["--top", "gw_top", "--netlist", f"{work}/top.v", "--timing", f"{work}/top_wc.rpt",
            "--timing-bc", f"{work}/top_bc.rpt", "--libs", f"{work}/cells.lib", "--blackboxes", "gw_core",
            "--box-netlists", f"{work}/core.v", "--box-timing", f"{work}/core_wc.rpt",
            "--box-timing-bc", f"{work}/core_bc.rpt"]


def unit_args(work):
    return ["--top", "gw_select", "--netlist", f"{work}/unit.v", "--timing", f"{work}/unit_wc.rpt",
            "--timing-bc", f"{work}/unit_bc.rpt", "--libs", f"{work}/cells.lib"]


# ----------------------------------------------------------------------------
# Cases: name, run, edits (file, old text, new text), failure text or None
# ----------------------------------------------------------------------------

CASES = [
    ("hierarchical run passes", top_args, [], None),
    ("module run passes", unit_args, [], None),

    # Worst slack
    ("negative WNS of the top run", top_args,
     [("top_wc.rpt", "GW_WNS 1450.0", "GW_WNS -3.2")], "worst slack -3.2 ps at WC"),
    ("WNS of the top run rounded to -0.0", top_args,
     [("top_wc.rpt", "GW_WNS 1450.0", "GW_WNS -0.0")], "worst slack -0.0 ps at WC"),
    ("negative WNS of a modelled unit's own run", top_args,
     [("core_wc.rpt", "GW_WNS 1435.3", "GW_WNS -12.5")], "own run of gw_core"),
    ("WNS of a modelled unit rounded to -0.0", top_args,
     [("core_wc.rpt", "GW_WNS 1435.3", "GW_WNS -0.0")], "own run of gw_core"),
    ("negative WNS of a module run", unit_args,
     [("unit_wc.rpt", "GW_WNS 1435.3", "GW_WNS -1.0")], "worst slack -1.0 ps at WC"),

    # Reset checks of the top run
    ("negative recovery at WC, top", top_args,
     [("top_wc.rpt", "recovery 2139.8", "recovery -5.0")], "reset recovery slack -5.0 ps at WC in gw_top"),
    ("negative removal at WC, top", top_args,
     [("top_wc.rpt", "removal 58.9", "removal -12.8")], "reset removal slack -12.8 ps at WC in gw_top"),
    ("removal at WC rounded to -0.0, top", top_args,
     [("top_wc.rpt", "removal 58.9", "removal -0.0")], "reset removal slack -0.0 ps at WC"),
    ("negative recovery at BC, top", top_args,
     [("top_bc.rpt", "recovery 2176.2", "recovery -5.0")], "reset recovery slack -5.0 ps at BC in gw_top"),
    ("negative removal at BC, top", top_args,
     [("top_bc.rpt", "removal 18.1", "removal -15.8")], "reset removal slack -15.8 ps at BC in gw_top"),
    ("removal at BC rounded to -0.0, top", top_args,
     [("top_bc.rpt", "removal 18.1", "removal -0.0")], "reset removal slack -0.0 ps at BC"),

    # Reset checks of a modelled unit's own runs
    ("negative recovery at WC, own run", top_args,
     [("core_wc.rpt", "recovery 1435.3", "recovery -1.0")], "recovery slack -1.0 ps at WC in the own run"),
    ("negative recovery at BC, own run", top_args,
     [("core_bc.rpt", "recovery 1429.8", "recovery -1.0")], "recovery slack -1.0 ps at BC in the own run"),
    ("negative removal at WC, own run", top_args,
     [("core_wc.rpt", "removal 52.0", "removal -12.8")], "removal slack -12.8 ps at WC in the own run"),
    ("removal at WC rounded to -0.0, own run", top_args,
     [("core_wc.rpt", "removal 52.0", "removal -0.0")], "removal slack -0.0 ps at WC in the own run"),
    ("negative removal at BC, own run", top_args,
     [("core_bc.rpt", "removal 18.1", "removal -0.4")], "removal slack -0.4 ps at BC in the own run"),
    ("negative removal at WC, module run", unit_args,
     [("unit_wc.rpt", "removal 52.0", "removal -3.0")], "reset removal slack -3.0 ps at WC in gw_select"),

    # Missing or empty figures
    ("removal line missing at BC, top", top_args,
     [("top_bc.rpt", "GW_RESET removal 18.1 u_rst_sync.chain_q_reg[1]/QN u_host.state_q_reg/RESETN\n", "")],
     "GW_RESET removal line missing"),
    ("removal line missing at WC, top", top_args,
     [("top_wc.rpt", "GW_RESET removal 58.9 u_rst_sync.chain_q_reg[1]/QN u_host.state_q_reg/RESETN\n", "")],
     "GW_RESET removal line missing"),
    ("removal line missing at WC, own run", top_args,
     [("core_wc.rpt", "GW_RESET removal 52.0 rst_ni u_scl.lane_q_reg/RESETN\n", "")],
     "GW_RESET removal line missing"),
    ("removal line missing at WC, module run", unit_args,
     [("unit_wc.rpt", "GW_RESET removal 52.0 rst_ni addr_q_reg/RESETN\n", "")],
     "GW_RESET removal line missing"),
    ("removal line missing at BC, own run", top_args,
     [("core_bc.rpt", "GW_RESET removal 18.1 rst_ni u_scl.lane_q_reg/RESETN\n", "")],
     "GW_RESET removal line missing"),
    ("recovery line missing at WC, own run", top_args,
     [("core_wc.rpt", "GW_RESET recovery 1435.3 rst_ni u_scl.lane_q_reg/RESETN\n", "")],
     "GW_RESET recovery line missing"),
    ("reset pin count missing", top_args,
     [("top_bc.rpt", "GW_RESET pins 8\n", "")], "GW_RESET pins line missing"),
    ("no reset pin", top_args,
     [("top_wc.rpt", "GW_RESET pins 8", "GW_RESET pins 0")], "no asynchronous reset pin"),
    ("reset check without a path", top_args,
     [("core_bc.rpt", "GW_RESET removal 18.1 rst_ni u_scl.lane_q_reg/RESETN", "GW_RESET removal none")],
     "reset removal at BC has no path"),
    ("removal at WC without a path, own run", top_args,
     [("core_wc.rpt", "GW_RESET removal 52.0 rst_ni u_scl.lane_q_reg/RESETN", "GW_RESET removal none")],
     "reset removal at WC has no path in the own run of gw_core"),
    ("WNS line missing", top_args, [("top_wc.rpt", "GW_WNS 1450.0\n", "")], "GW_WNS line missing"),
    ("TNS line missing in an own run", top_args, [("core_wc.rpt", "GW_TNS 0.0\n", "")], "GW_TNS line missing"),
    ("no constrained path", top_args, [("core_wc.rpt", "GW_WNS 1435.3", "GW_WNS none")], "no constrained path"),
    ("register class missing", top_args,
     [("top_wc.rpt", "GW_PATH reg2reg 1500.2 u_host.state_q_reg/QN out_q_reg/D\n", "")],
     "timing class reg2reg"),
    ("register class without a path", unit_args,
     [("unit_wc.rpt", "GW_PATH reg2reg 2100.0 addr_q_reg/QN out_q_reg/D", "GW_PATH reg2reg none")],
     "no path register to register"),
    ("own run without a register path", top_args,
     [("core_wc.rpt", "GW_PATH reg2reg 2494.6 u_scl.lane_q_reg/QN u_scl.lane_q_reg/D\n", "")],
     "timing class reg2reg of inside u_core0 (own run) missing"),
    ("unit boundary missing", top_args,
     [("top_wc.rpt", "GW_PATH boundary:u_core0 1450.0 u_core0/q_o out_q_reg/D\n", "")],
     "timing class boundary:u_core0"),
    ("flattened unit missing", top_args,
     [("top_wc.rpt", "GW_PATH inside:u_host 2300.0 u_host.state_q_reg/QN u_host.state_q_reg/D\n", "")],
     "timing class inside:u_host"),
    ("macro class missing where the netlist holds a macro", unit_args,
     [("unit_wc.rpt", "GW_PATH macro_in 2000.0 addr_q_reg/QN u_ram.g_tile[0].u_macro/addr_in\n", "")],
     "timing class macro_in"),

    # Lines that do not parse
    ("slack that is not a number", top_args,
     [("top_wc.rpt", "GW_PATH reg2reg 1500.2", "GW_PATH reg2reg 15x0.2")], "unparsed timing line"),
    ("path line with a missing end", top_args,
     [("top_bc.rpt", "GW_RESET removal 18.1 u_rst_sync.chain_q_reg[1]/QN u_host.state_q_reg/RESETN",
       "GW_RESET removal 18.1 u_rst_sync.chain_q_reg[1]/QN")], "unparsed timing line"),
    ("class line without a value", top_args,
     [("top_wc.rpt", "GW_PATH through none", "GW_PATH through")], "unparsed timing line"),
    ("unknown reset check", top_args,
     [("top_bc.rpt", "GW_RESET removal", "GW_RESET removel")], "unparsed timing line"),
    ("WNS line with a trailing word", top_args,
     [("core_wc.rpt", "GW_WNS 1435.3", "GW_WNS 1435.3 ps")], "unparsed timing line"),
    ("TNS that is not finite", top_args, [("top_wc.rpt", "GW_TNS 0.0", "GW_TNS nan")], "unparsed timing line"),

    # Runs that did not finish or do not match
    ("error of OpenSTA in a report", top_args,
     [("core_bc.rpt", "GW_CORNER BC\n", "GW_CORNER BC\nError: sta.tcl, 40 no such pin\n")],
     "holds an error of OpenSTA"),
    ("WC report given as BC", top_args,
     [("top_bc.rpt", None, TOP_WC)], "is not a timing report of corner BC"),
    ("BC report of an own run missing", top_args, [("core_bc.rpt", None, None)], "summary:"),
    ("unit netlist without its module", top_args,
     [("core.v", "module gw_core", "module gw_kore")], "gw_core not in"),
    ("cell without an area", top_args,
     [("cells.lib", "cell (INVx1_ASAP7_75t_R)", "cell (INVx2_ASAP7_75t_R)")], "has no area"),
]


def run_case(name, make_args, edits, failure):
    with tempfile.TemporaryDirectory() as folder:
        work = pathlib.Path(folder)
        for file_name, text in BASE_FILES.items():
            (work / file_name).write_text(text)
        for file_name, old, new in edits:
            path = work / file_name
            if new is None:
                path.unlink()
            elif old is None:
                path.write_text(new)
            else:
                text = path.read_text()
                if old not in text:
                    return f"{name}: edit text not found in {file_name}"
                path.write_text(text.replace(old, new))
        run = subprocess.run([sys.executable, str(SUMMARY), *make_args(work)], capture_output=True, text=True,
                             timeout=60)
    output = run.stdout + run.stderr
    if "Traceback" in output:
        return f"{name}: summary.py crashed\n{output}"
    if failure is None:
        if run.returncode != 0:
            return f"{name}: exit {run.returncode}, expected a pass\n{output}"
        return None
    if run.returncode == 0:
        return f"{name}: passed, expected a failure with '{failure}'\n{output}"
    if failure not in output:
        return f"{name}: failed without '{failure}'\n{output}"
    return None


failures = []
for case in CASES:
    problem = run_case(*case)
    print(f"{'FAIL' if problem else 'ok  '} {case[0]}")
    if problem:
        failures.append(problem)

for text in failures:
    print("failure:", text)
print("TEST FAILED" if failures else "TEST PASSED")
sys.exit(1 if failures else 0)
