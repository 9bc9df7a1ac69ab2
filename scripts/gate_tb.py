#!/usr/bin/env python3
# =============================================================================
# gate_tb.py : write the Icarus replay testbench of one gate-level netlist
# =============================================================================
"""Writes a testbench that replays a vector file on a netlist.

The stimulus ports take the packed input field of each vector line in the
order given, every other input is tied to zero, and the checked outputs form
the packed output field. Every input is zero, the reset asserted, from time
zero until the first line, as in the unit testbenches. A check while the
reset is asserted is counted apart: the unit testbenches compare outputs in
the first reset cycles, where the netlist's flops may still be unknown.

Every flop of the netlist is checked for an unknown state in the first cycle
after the first reset, at the first check of the leading output port and at
every check. The count at the end of the vectors is reported with the time
of its last change. The ports given with --tail are then asserted for one
cycle, the other inputs holding the last line's values, and the flops are
counted again two cycles later. Nothing is compared in the tail, which loads
registers that the vectors never load.
"""
import argparse
import re

parser = argparse.ArgumentParser()
parser.add_argument("netlist")
parser.add_argument("module")
parser.add_argument("name")
parser.add_argument("vectors")
parser.add_argument("output")
parser.add_argument("--stimulus", required=True, help="input ports in vector order")
parser.add_argument("--checked", required=True, help="output ports in vector order")
parser.add_argument("--tail", default="", help="tied inputs asserted for one cycle after the vectors")
args = parser.parse_args()

text = open(args.netlist).read()
body = text[text.index(f"module {args.module}("):]
body = body[: body.index("endmodule")]
ports = {}
for kind, msb, name in re.findall(r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);", body, re.M):
    ports[name] = (kind, int(msb) + 1 if msb else 1)

stimulus = args.stimulus.split(",")
checked = args.checked.split(",")
tail = args.tail.split(",") if args.tail else []
for name in stimulus + checked + tail:
    if name not in ports:
        raise SystemExit(f"gate_tb: port {name} not in {args.module}")
clock = "i_clk"
in_bits = sum(ports[name][1] for name in stimulus)
out_bits = sum(ports[name][1] for name in checked)


def decl(name):
    kind, width = ports[name]
    vector = f"[{width - 1}:0] " if width > 1 else ""
    return f"  {'reg ' if kind == 'input' else 'wire'} {vector}{name};"


lines = [
    f"// {args.name}: replay of {args.vectors} on {args.module}, written by gate_tb.py",
    "`timescale 1ns / 1ps",
    "",
    f"module apd_gate_{args.name};",
    f"  localparam integer IN_BITS = {in_bits};",
    f"  localparam integer OUT_BITS = {out_bits};",
    "",
]
lines += [decl(name) for name in ports]
lines += [
    "",
    f"  initial {clock} = 1'b0;",
    f"  always #5 {clock} = ~{clock};",
    "",
    f"  {args.module} u_dut (",
    ",\n".join(f"      .{name}({name})" for name in ports),
    "  );",
    "",
    '  `include "flops.svh"',
    "",
    "  reg [8*2:1] kind;",
    "  real at;",
    "  reg [IN_BITS-1:0] stimulus;",
    "  reg [OUT_BITS-1:0] want;",
    "  reg [OUT_BITS-1:0] mask;",
    "  reg [OUT_BITS-1:0] got;",
    "  integer fd, fields, lines, checks, errors, reset_errors, unknown, released, settled;",
    "  real known_at, settled_at;",
    "  reg was_reset, lead_checked;",
    "",
    "  initial begin",
]
for name in ports:
    if ports[name][0] == "input" and name != clock:
        lines.append(f"    {name} = 0;")
lines += [
    f'    fd = $fopen("{args.vectors}", "r");',
    "    lines = 0; checks = 0; errors = 0; reset_errors = 0; released = -1;",
    "    was_reset = 1'b0; lead_checked = 1'b0; known_at = -1.0; settled = -1; settled_at = 0.0;",
    f'    if (fd == 0) $fatal(1, "FAIL gate {args.name}: no vector file");',
    "    while (!$feof(fd)) begin",
    '      fields = $fscanf(fd, "%s %f %h %h %h\\n", kind, at, stimulus, want, mask);',
    f'      if (fields != 5) $fatal(1, "FAIL gate {args.name}: unparsed vector line %0d", lines + 1);',
    "      lines = lines + 1;",
    f'      if (lines % 1000 == 0) begin $display("gate {args.name}: line %0d", lines); $fflush; end',
    "      if (at > $realtime) #(at - $realtime);",
    f"      {{{', '.join(stimulus)}}} = stimulus;",
    "      if (!i_rst_n) was_reset = 1'b1;",
    '      if (i_rst_n && was_reset && released < 0) begin',
    "        count_unknown(unknown);",
    "        released = unknown;",
    f'        $display("gate {args.name}: %0d of %0d flops unknown in the first cycle after reset", unknown, FLOPS);',
    "        list_unknown(5);",
    "      end",
    '      if (kind == "C") begin',
    "        #0.001;",
    f"        got = {{{', '.join(checked)}}};",
    "        checks = checks + 1;",
    "        if ((got & mask) !== (want & mask) && !i_rst_n) begin",
    "          reset_errors = reset_errors + 1;",
    "        end else if ((got & mask) !== (want & mask)) begin",
    "          errors = errors + 1;",
    "          if (errors <= 10)",
    f'            $display("ERROR gate {args.name}: line %0d at %0.3f ns got %h expected %h mask %h", lines, at, got, want, mask);',
    "        end",
    "        count_unknown(unknown);",
    "        if (unknown != settled) begin",
    "          settled = unknown;",
    "          settled_at = at;",
    "        end",
    "        if (unknown == 0 && known_at < 0.0) begin",
    "          known_at = at;",
    f'          $display("gate {args.name}: every flop known from %0.3f ns, vector line %0d", at, lines);',
    "        end",
    "        if (!lead_checked && mask[OUT_BITS-1]) begin",
    "          lead_checked = 1'b1;",
    "          count_unknown(unknown);",
    f'          $display("gate {args.name}: %0d of %0d flops unknown at the first check of {checked[0]} (%0.3f ns)", unknown, FLOPS, at);',
    "          list_unknown(5);",
    "        end",
    "      end",
    "    end",
    "    count_unknown(unknown);",
    f'    $display("gate {args.name}: %0d vector lines, %0d checks, %0d mismatches, %0d in reset cycles, %0d flops unknown at the end of the vectors, from %0.3f ns", lines, checks, errors, reset_errors, unknown, settled_at);',
    "    list_unknown(5);",
]
if tail:
    lines += [
        f"    {{{', '.join(tail)}}} = '1;",
        "    #10;",
        f"    {{{', '.join(tail)}}} = '0;",
        "    #20;",
        "    count_unknown(unknown);",
        f'    $display("gate {args.name}: %0d flops unknown after one cycle of {" and ".join(tail)}", unknown);',
        "    list_unknown(5);",
    ]
lines += [
    f'    if (errors == 0 && unknown == 0 && checks > 0) $display("PASS gate {args.name}");',
    f'    else $display("FAIL gate {args.name}");',
    "    $finish;",
    "  end",
    "endmodule",
]
open(args.output, "w").write("\n".join(lines) + "\n")
