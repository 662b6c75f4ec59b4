#!/usr/bin/env python3
"""usage: flatten_netlist.py NETLIST OUT LIBERTY... [--keep MODULE...]"""

import gzip
import re
import sys

TOKEN = re.compile(r"[A-Za-z_][A-Za-z0-9_]*|[01]|[!*+^&|()']|\s+")
INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+ |\S+)\s*\(\s*$")
CONNECTION = re.compile(r"\.(\w+)\s*\((.*)\)\s*,?\s*$")
EMPTY_CELLS = re.compile(r"^(TAPCELL|FILLER|DECAP)")
INTERNAL_NET = re.compile(r"_[0-9]+_")
WIRE = re.compile(r"^\s*wire\s+(\S+)\s*;\s*$")
DECLARATION = re.compile(r"^\s*(?:wire|input|output|inout)\s+(?:\[[^\]]*\]\s*)?(\S+)\s*;\s*$")
BIT_SELECT = re.compile(r"\[[0-9]+\]$")
NET_SEPARATORS = re.compile(r"[\s{},]+")


def open_text(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


def read_liberty(path, cells):
    depth = 0
    cell = None
    pin = None
    group = None
    for line in open_text(path):
        text = line.strip()
        match = re.match(r"(\w+)\s*\(([^)]*)\)\s*\{", text)
        if match:
            kind, name = match.group(1), match.group(2).strip().strip('"')
            if kind == "cell" and depth == 1:
                cell = cells.setdefault(name, {"pins": {}, "ff": None, "latch": False})
            elif cell is not None and depth == 2:
                if kind == "pin":
                    pin = cell["pins"].setdefault(name, {})
                elif kind == "ff":
                    states = [state.strip() for state in name.split(",")]
                    cell["ff"] = {"states": states}
                    group = "ff"
                elif kind == "latch":
                    cell["latch"] = True
            depth += 1
            continue
        if text.endswith("{"):
            depth += 1
            continue
        if text.startswith("}"):
            depth -= 1
            if depth == 2:
                pin = None
                group = None
            if depth == 1:
                cell = None
            continue
        match = re.match(r"(\w+)\s*:\s*\"?([^\";]*)\"?\s*;", text)
        if not match or cell is None or depth != 3:
            continue
        key, value = match.group(1), match.group(2).strip()
        if pin is not None and key in ("direction", "function"):
            pin[key] = value
        elif group == "ff" and key in ("clocked_on", "next_state", "clear", "preset"):
            cell["ff"][key] = value


def expression(function, connections, cell):
    parts = []
    for token in TOKEN.findall(function):
        if token.isspace():
            continue
        if token == "!":
            parts.append("~")
        elif token in ("*", "&"):
            parts.append(" & ")
        elif token in ("+", "|"):
            parts.append(" | ")
        elif token == "^":
            parts.append(" ^ ")
        elif token in ("(", ")"):
            parts.append(token)
        elif token in ("0", "1"):
            parts.append("1'b" + token)
        elif token == "'":
            raise SystemExit(f"{cell}: postfix negation in '{function}' is not handled")
        elif token in connections:
            parts.append("(" + connections[token] + ")")
        else:
            raise SystemExit(f"{cell}: pin {token} of '{function}' is not connected")
    return "".join(parts)


def escaped(name):
    return "\\" + name.lstrip("\\").rstrip() + " "


def rewrite(cell_type, instance, connections, cells, out, counts, updates):
    cell = cells[cell_type]
    if cell["latch"]:
        raise SystemExit(f"{instance}: latch {cell_type} is not handled")
    flop = cell["ff"]
    names = {}
    if flop:
        if "clear" in flop or "preset" in flop:
            raise SystemExit(f"{instance}: {cell_type} has a clear or preset, which is not handled")
        state = escaped(instance.lstrip("\\").rstrip() + "/state")
        names[flop["states"][0]] = state
        if len(flop["states"]) > 1:
            names[flop["states"][1]] = "~" + state
        clock = expression(flop["clocked_on"], connections, instance)
        data = expression(flop["next_state"], connections, instance)
        out.write(f"  reg {state};\n")
        updates.setdefault(clock, []).append(f"    {state} <= {data};\n")
        counts["flops"] += 1
    for pin_name, pin in cell["pins"].items():
        if pin.get("direction") != "output" or pin_name not in connections:
            continue
        function = pin.get("function")
        if function is None:
            raise SystemExit(f"{instance}: output {pin_name} of {cell_type} has no function")
        if function in names:
            value = names[function]
        elif function.startswith("!") and function[1:] in names:
            value = "~" + names[function[1:]]
        else:
            value = expression(function, connections, instance)
        out.write(f"  assign {connections[pin_name]} = {value};\n")
    counts["cells"] += 1


def statements(netlist):
    statement = None
    with open(netlist) as source:
        for line in source:
            if statement is None:
                match = INSTANCE.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire", "assign", "inout"):
                    statement = [match.group(1), match.group(2), [], [line]]
                else:
                    yield None, None, None, [line]
                continue
            statement[3].append(line)
            if line.strip() != ");":
                match = CONNECTION.search(line.strip())
                if not match:
                    raise SystemExit(f"unparsed line in {statement[1]}: {line.rstrip()}")
                statement[2].append((match.group(1), match.group(2).strip()))
                continue
            cell_type, instance, pins, lines = statement
            statement = None
            yield cell_type, instance, {pin: value for pin, value in pins if value}, lines
    if statement is not None:
        raise SystemExit(f"netlist ends inside instance {statement[1]}")


def single_input(cell):
    if cell["ff"] or cell["latch"]:
        return None
    inputs = [pin for pin, info in cell["pins"].items() if info.get("direction") == "input"]
    outputs = [pin for pin, info in cell["pins"].items() if info.get("direction") == "output"]
    if len(inputs) != 1 or len(outputs) != 1:
        return None
    function = cell["pins"][outputs[0]].get("function", "").replace(" ", "")
    if function == inputs[0]:
        return inputs[0], outputs[0], False
    if function in ("!" + inputs[0], "(!" + inputs[0] + ")"):
        return inputs[0], outputs[0], True
    return None


def nets_of(value):
    return [net for net in NET_SEPARATORS.split(value) if net]


def folds_of(netlist, cells, keep):
    kept_nets = set()
    folds = {}
    for cell_type, _, connections, _ in statements(netlist):
        # a bus of a macro is connected as a concatenation of single nets
        if cell_type in keep:
            for value in connections.values():
                kept_nets.update(nets_of(value))
        elif cell_type in cells:
            pins = single_input(cells[cell_type])
            if pins and pins[0] in connections and INTERNAL_NET.fullmatch(connections.get(pins[1], "")):
                folds[connections[pins[1]]] = (connections[pins[0]], pins[2])
    for net in kept_nets:
        folds.pop(net, None)
    return folds


def resolve(net, folds):
    invert = False
    while net in folds:
        net, negate = folds[net]
        invert ^= negate
    return f"~({net})" if invert else net


def main():
    args = sys.argv[1:]
    keep = set()
    if "--keep" in args:
        index = args.index("--keep")
        keep = set(args[index + 1:])
        args = args[:index]
    if len(args) < 3:
        raise SystemExit(__doc__)
    netlist, output, libraries = args[0], args[1], args[2:]
    cells = {}
    for path in libraries:
        read_liberty(path, cells)
    counts = {"cells": 0, "flops": 0, "folded": 0, "kept": 0, "dropped": 0}

    # Inverters and buffers on internal nets are folded into their readers, to
    # cut the nets that the simulator's build holds. A net that a macro reads
    # keeps its driver.
    folds = folds_of(netlist, cells, keep)

    # A cell outside the Liberty files is copied only when --keep names it (the
    # RAM macros). Latches, flops with a clear or preset and unknown cells stop
    # the run, so that no cell is simulated by a guess.

    # The flip-flops of a clock share one always block, written at the end of
    # the module, since a process for each costs the simulator's build memory.
    updates = {}
    declared = set()
    macro_nets = set()
    with open(output, "w") as out:
        for cell_type, instance, connections, lines in statements(netlist):
            if cell_type is None:
                line = lines[0]
                match = WIRE.match(line)
                if match and match.group(1) in folds:
                    continue
                match = DECLARATION.match(line)
                if match:
                    declared.add(match.group(1))
                if line.strip() == "endmodule":
                    for clock, block in updates.items():
                        out.write(f"  always @(posedge {clock}) begin\n")
                        out.writelines(block)
                        out.write("  end\n")
                    updates = {}
                out.write(line)
            elif EMPTY_CELLS.match(cell_type):
                counts["dropped"] += 1
            elif cell_type in cells:
                pins = single_input(cells[cell_type])
                if pins and connections.get(pins[1]) in folds:
                    counts["folded"] += 1
                    continue
                resolved = {pin: resolve(net, folds) for pin, net in connections.items()}
                rewrite(cell_type, instance, resolved, cells, out, counts, updates)
            elif cell_type in keep:
                for value in connections.values():
                    macro_nets.update(nets_of(value))
                out.writelines(lines)
                counts["kept"] += 1
            else:
                raise SystemExit(f"{instance}: no Liberty function or model for cell {cell_type}")
        if updates:
            raise SystemExit("netlist ends without endmodule")

    # An undeclared net on a macro pin would be taken as an implicit wire with
    # no driver, which the simulator's build accepts without a word.
    missing = sorted(net for net in macro_nets if net not in declared and BIT_SELECT.sub("", net) not in declared)
    if missing:
        raise SystemExit(f"{len(missing)} nets of the kept macros are not declared, first {missing[0]}")

    print(f"{counts['cells']} cells written as functions, {counts['flops']} of them flip-flops, "
          f"{counts['folded']} inverters and buffers folded, "
          f"{counts['kept']} macros kept, {counts['dropped']} empty cells dropped")


if __name__ == "__main__":
    main()
