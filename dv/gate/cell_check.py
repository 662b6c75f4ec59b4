#!/usr/bin/env python3
"""usage: cell_check.py NETLIST OUT.sv LIBERTY..."""

import re
import sys

from flatten_netlist import EMPTY_CELLS, expression, read_liberty


def main():
    if len(sys.argv) < 4:
        raise SystemExit(__doc__)
    netlist, output, libraries = sys.argv[1], sys.argv[2], sys.argv[3:]
    cells = {}
    for path in libraries:
        read_liberty(path, cells)

    used = set()
    with open(netlist) as source:
        for line in source:
            match = re.match(r"^\s+(\w+_ASAP7_75t_R)\s", line)
            if match and not EMPTY_CELLS.match(match.group(1)):
                used.add(match.group(1))
    missing = sorted(name for name in used if name not in cells)
    if missing:
        raise SystemExit("no Liberty entry for " + " ".join(missing))

    # each cell type beside its kit model
    body = []
    checks = []
    for index, name in enumerate(sorted(used)):
        cell = cells[name]
        inputs = sorted(pin for pin, info in cell["pins"].items() if info.get("direction") == "input")
        outputs = sorted(pin for pin, info in cell["pins"].items()
                         if info.get("direction") == "output" and "function" in info)
        prefix = f"c{index}"
        connections = {pin: f"{prefix}_in[{bit}]" for bit, pin in enumerate(inputs)}
        body.append(f"  logic [{max(len(inputs), 1) - 1}:0] {prefix}_in;")
        for pin in outputs:
            body.append(f"  wire {prefix}_{pin}_kit, {prefix}_{pin}_rewrite;")
        ports = [f".{pin}({connections[pin]})" for pin in inputs]
        ports += [f".{pin}({prefix}_{pin}_kit)" for pin in outputs]
        ports = ", ".join(ports)
        body.append(f"  {name} u_{prefix} ({ports});")

        flop = cell["ff"]
        if flop:
            if cell["latch"] or "clear" in flop or "preset" in flop or len(outputs) != 1:
                raise SystemExit(f"{name}: only plain flip-flops are checked")
            clock = flop["clocked_on"]
            data = [pin for pin in inputs if pin != clock]
            state = f"{prefix}_state"
            data_connections = dict(connections)
            body.append(f"  logic {state};")
            body.append(f"  always @(posedge {connections[clock]}) {state} <= "
                        f"{expression(flop['next_state'], data_connections, name)};")
            function = cell["pins"][outputs[0]]["function"]
            value = state if function == flop["states"][0] else "~" + state
            body.append(f"  assign {prefix}_{outputs[0]}_rewrite = {value};")
            checks.append(("flop", name, prefix, inputs.index(clock), len(inputs), outputs))
        else:
            for pin in outputs:
                body.append(f"  assign {prefix}_{pin}_rewrite = "
                            f"{expression(cell['pins'][pin]['function'], connections, name)};")
            checks.append(("logic", name, prefix, None, len(inputs), outputs))

    # every input value of a gate, random clocked data for a flip-flop
    run = []
    for kind, name, prefix, clock_bit, width, outputs in checks:
        compare = " || ".join(f"{prefix}_{pin}_kit !== {prefix}_{pin}_rewrite" for pin in outputs)
        if kind == "logic":
            run.append(f"    for (value = 0; value < {1 << width}; value++) begin")
            run.append(f"      {prefix}_in = value; #1;")
            run.append(f"      if ({compare}) begin errors++; "
                       f"$display(\"{name}: inputs %b differ\", {prefix}_in); end")
            run.append("      vectors++;")
            run.append("    end")
        else:
            run.append(f"    {prefix}_in = 0; #1;")
            run.append("    for (value = 0; value < 64; value++) begin")
            run.append(f"      {prefix}_in = $urandom; {prefix}_in[{clock_bit}] = 1'b0; #1;")
            run.append(f"      {prefix}_in[{clock_bit}] = 1'b1; #1;")
            run.append(f"      if ({compare}) begin errors++; "
                       f"$display(\"{name}: after data %b differ\", {prefix}_in); end")
            run.append("      vectors++;")
            run.append("    end")

    with open(output, "w") as out:
        out.write("`timescale 1ns / 1ps\n\nmodule tb_cells;\n\n")
        out.write("\n".join(body))
        out.write("\n\n  integer value;\n  integer errors = 0;\n  integer vectors = 0;\n\n  initial begin\n")
        out.write("\n".join(run))
        out.write(f"\n    if (errors != 0 || vectors == 0) $error(\"FAIL: %0d of %0d vectors differ\", errors, vectors);\n")
        out.write(f"    else $display(\"PASS: {len(checks)} cell types, %0d vectors, rewrite equal to the kit's models\", vectors);\n")
        out.write("    $finish;\n  end\n\nendmodule\n")


if __name__ == "__main__":
    main()
