#!/usr/bin/env python3
import argparse
import re
import sys

# Output ports checked for unknown values, by the last part of their name.
# A wider port is checked only as a vector of flags or a credit count, so
# the payload of a done interface (done.done) is left out.
CONTROL = re.compile(r"(valid|ready|request|credit|busy|done|squash|hold|taken|pending|grant|stall|full|empty|free)$")
CONTROL_VECTOR = re.compile(r"(valid|ready|request|credit|busy|grant|free|events)$")

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.MULTILINE)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--high", action="append", default=[], help="an input set to all ones when reset ends")
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()

    with open(args.netlist) as source:
        text = source.read()
    start = re.search(r"^module\s+" + re.escape(args.unit) + r"\s*\(", text, re.MULTILINE)
    if not start:
        sys.exit(f"unit_reset_tb: no module {args.unit} in {args.netlist}")
    body = text[start.start():text.index("endmodule", start.start())]

    ports = []
    for direction, msb, lsb, name in PORT.findall(body):
        width = int(msb) - int(lsb) + 1 if msb else 1
        ports.append((direction, width, name))
    names = [name for _, _, name in ports]
    if "clk" not in names or "rst" not in names:
        sys.exit(f"unit_reset_tb: {args.unit} has no clk or rst port")
    checked = []
    for direction, width, name in ports:
        field = name.lstrip("\\").split(".")[-1]
        if direction == "output" and (CONTROL if width == 1 else CONTROL_VECTOR).search(field):
            checked.append((width, name))
    if not checked:
        sys.exit(f"unit_reset_tb: {args.unit} has no control output")

    lines = ["`timescale 1ns / 1ps", "", "module kok_gate_unit_reset_tb;", ""]
    lines += ["  int unsigned reset_cycles;", "  int unsigned errors;", "  logic clk;", "  logic rst;"]
    signals = {}
    for index, (direction, width, name) in enumerate(ports):
        if name in ("clk", "rst"):
            continue
        signals[name] = f"port_{index}"
        lines.append(f"  logic [{width - 1}:0] port_{index};  // {name.lstrip(chr(92))}")
    lines += ["", f"  {args.unit} u_unit ("]
    connections = [f"      .{name} ({signals.get(name, name)})" for name in names]
    lines += [",\n".join(connections), "  );", ""]

    lines += ["  initial clk = 1'b0;", "  always #1 clk = ~clk;", ""]
    lines += ["  initial begin",
              "    if (!$value$plusargs(\"reset_cycles=%d\", reset_cycles)) reset_cycles = 1;",
              "    errors = 0;",
              "    rst = 1'b1;"]
    for direction, width, name in ports:
        if direction == "input" and name not in ("clk", "rst"):
            lines.append(f"    {signals[name]} = '0;")
    lines += ["    repeat (reset_cycles) @(negedge clk);",
              "    rst = 1'b0;"]
    for field in args.high:
        name = "\\" + field if "." in field else field
        if (name not in signals or ("input", name) not in [(d, n) for d, _, n in ports]):
            sys.exit(f"unit_reset_tb: {args.unit} has no input {field}")
        lines.append(f"    {signals[name]} = '1;")
    lines += ["    for (int cycle = 0; cycle < 80; cycle++) begin",
              "      @(negedge clk);"]
    for width, name in checked:
        label = name.lstrip("\\")
        lines += [f"      if ($isunknown({signals[name]})) begin",
                  f"        if (errors == 0) $display(\"kok_gate_reset: FAIL {label} = %b is unknown %0d cycles after reset\", {signals[name]}, cycle);",
                  "        errors++;",
                  "      end"]
    lines += ["    end",
              "    if (errors == 0)",
              f"      $display(\"kok_gate_reset: PASS {args.unit}, reset held %0d cycles, 80 cycles watched, {len(checked)} control outputs\", reset_cycles);",
              "    else $display(\"kok_gate_reset: %0d checks failed\", errors);",
              "    $finish;",
              "  end", "", "endmodule", ""]

    with open(args.output, "w") as testbench:
        testbench.write("\n".join(lines))


if __name__ == "__main__":
    main()
