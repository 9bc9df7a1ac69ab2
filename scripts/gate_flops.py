#!/usr/bin/env python3
# =============================================================================
# gate_flops.py : list the flops of a netlist for the unknown-state check
# =============================================================================
"""Writes an include with FLOPS, count_unknown() and list_unknown() over every
flop instance of a Yosys netlist, reached below the instance u_dut."""
import re
import sys

netlist, output = sys.argv[1], sys.argv[2]
flop = re.compile(r"^\s*(DFF\w+ASAP7_75t_R)\s+(\\\S+|\w+)\s+\(")
names = [match.group(2) for match in map(flop.match, open(netlist)) if match]
if not names:
    sys.exit(f"gate_flops: no flop in {netlist}")


def ref(name):
    return f"u_dut.{name} .QN" if name.startswith("\\") else f"u_dut.{name}.QN"


with open(output, "w") as out:
    out.write(f"localparam integer FLOPS = {len(names)};\n\n")
    out.write("task count_unknown(output integer count);\n  begin\n    count = 0;\n")
    for name in names:
        out.write(f"    if ({ref(name)} !== 1'b0 && {ref(name)} !== 1'b1) count = count + 1;\n")
    out.write("  end\nendtask\n\n")
    out.write("task list_unknown(input integer limit);\n  integer shown;\n  begin\n    shown = 0;\n")
    for name in names:
        text = name.replace("\\", "\\\\").replace('"', '\\"')
        out.write(f"    if ({ref(name)} !== 1'b0 && {ref(name)} !== 1'b1 && shown < limit) begin\n"
                  f"      $display(\"  unknown flop %s\", \"{text}\");\n      shown = shown + 1;\n    end\n")
    out.write("  end\nendtask\n")
