#!/usr/bin/env python3
"""Gate netlist with every cell written as its Liberty function, one statement a cell.

Usage: gates_compact.py NETLIST OUTPUT LIBERTY... [--cells CHECK_VERILOG]

Combinational cells become one continuous assignment per output, and flops
an always block on their own state, so Verilator builds one statement a cell
instead of an instance of the cell's model. Instances of anything that is not a Liberty
cell (netlist modules, RAM macros) are copied unchanged. With --cells, one
module per combinational cell used is also written, with a Yosys script
beside it (.ys) that proves each equal to the cell's Liberty view.
"""

import re
import sys

TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[!*+^()&|01'])")


def groups(text, start):
    """Yield (kind, name, body) of the brace groups directly inside text[start:]."""
    depth = 0
    index = start
    header = re.compile(r"(\w+)\s*\(([^)]*)\)\s*\{")
    while index < len(text):
        if depth == 0:
            match = header.match(text, index)
            if match:
                body_start = match.end()
                level = 1
                cursor = body_start
                while level:
                    next_open = text.find("{", cursor)
                    next_close = text.find("}", cursor)
                    if next_open != -1 and next_open < next_close:
                        level += 1
                        cursor = next_open + 1
                    else:
                        level -= 1
                        cursor = next_close + 1
                yield match.group(1), match.group(2).strip(), text[body_start:cursor - 1]
                index = cursor
                continue
        if text[index] == "}":
            return
        index += 1


def attribute(body, name):
    match = re.search(r"\b" + name + r'\s*:\s*"?([^";]*)"?\s*;', body)
    return match.group(1).strip() if match else None


def read_liberty(paths):
    cells = {}
    for path in paths:
        text = open(path).read()
        library = text.index("{") + 1
        for kind, name, body in groups(text, library):
            if kind != "cell":
                continue
            pins = {}
            state = None
            for inner_kind, inner_name, inner_body in groups(body, 0):
                if inner_kind == "pin":
                    pins[inner_name] = (attribute(inner_body, "direction"),
                                        attribute(inner_body, "function"))
                elif inner_kind == "ff":
                    state = {
                        "vars": [part.strip() for part in inner_name.split(",")],
                        "clock": attribute(inner_body, "clocked_on"),
                        "next": attribute(inner_body, "next_state"),
                        "clear": attribute(inner_body, "clear"),
                        "preset": attribute(inner_body, "preset"),
                        "both": attribute(inner_body, "clear_preset_var1"),
                    }
                elif inner_kind == "latch":
                    state = {"latch": True}
            cells[name] = {"pins": pins, "state": state}
    return cells


def expression(function, names):
    """Liberty function as a Verilog expression, names mapped through names."""
    out = []
    position = 0
    function = function.strip()
    while position < len(function):
        match = TOKEN.match(function, position)
        if not match:
            raise ValueError(f"cannot read function {function!r}")
        token = match.group(1)
        position = match.end()
        if token in ("!",):
            out.append("~")
        elif token in ("*", "&"):
            out.append(" & ")
        elif token in ("+", "|"):
            out.append(" | ")
        elif token == "^":
            out.append(" ^ ")
        elif token in ("(", ")"):
            out.append(token)
        elif token == "0":
            out.append("1'b0")
        elif token == "1":
            out.append("1'b1")
        elif token == "'":
            raise ValueError(f"postfix negation in {function!r}")
        else:
            out.append(names[token])
    return "(" + "".join(out) + ")"


def flop(cell, connections, number):
    state = cell["state"]
    if state.get("latch"):
        raise ValueError("latch cells are not handled")
    reg = f"cell_state_{number}"
    primary, complement = state["vars"]
    inputs = {pin: f"({net})" for pin, net in connections.items()}
    lines = [f"  reg {reg};"]
    events = [f"posedge {expression(state['clock'], inputs)}"]
    branches = []
    clear = expression(state["clear"], inputs) if state["clear"] else None
    preset = expression(state["preset"], inputs) if state["preset"] else None
    both = {"L": "1'b0", "H": "1'b1", "X": "1'bx"}.get(state["both"] or "X", "1'bx")
    if clear and preset:
        branches.append(f"if ({clear} && {preset}) {reg} <= {both};")
    if clear:
        events.append(f"posedge {clear}")
        branches.append(f"if ({clear}) {reg} <= 1'b0;")
    if preset:
        events.append(f"posedge {preset}")
        branches.append(f"if ({preset}) {reg} <= 1'b1;")
    branches.append(f"{reg} <= {expression(state['next'], inputs)};")
    lines.append(f"  always @({' or '.join(events)}) " + " else ".join(branches))
    names = dict(inputs)
    names[primary] = reg
    names[complement] = f"(~{reg})"
    for pin, (direction, function) in cell["pins"].items():
        if direction == "output" and connections.get(pin):
            lines.append(f"  assign {connections[pin]} = {expression(function, names)};")
    return lines


def combinational(cell, connections):
    inputs = {pin: f"({net})" for pin, net in connections.items()}
    lines = []
    for pin, (direction, function) in cell["pins"].items():
        if direction == "output" and connections.get(pin):
            if function is None:
                raise ValueError(f"output {pin} has no function")
            lines.append(f"  assign {connections[pin]} = {expression(function, inputs)};")
    return lines


def translate(netlist, output, cells):
    instance = re.compile(r"^  (\S+) (\\\S+ |\S+) ?\($")
    pin = re.compile(r"^    \.(\w+)\((.*)\),?$")
    used = set()
    number = 0
    with open(netlist) as source, open(output, "w") as target:
        lines = iter(source)
        for line in lines:
            match = instance.match(line.rstrip("\n"))
            if not match or match.group(1) not in cells:
                target.write(line)
                continue
            name = match.group(1)
            connections = {}
            for inner in lines:
                inner = inner.rstrip("\n")
                if inner == "  );":
                    break
                pin_match = pin.match(inner)
                if not pin_match:
                    raise ValueError(f"cannot read pin line {inner!r} of {name}")
                connections[pin_match.group(1)] = pin_match.group(2)
            cell = cells[name]
            used.add(name)
            if cell["state"]:
                target.write("\n".join(flop(cell, connections, number)) + "\n")
                number += 1
            else:
                target.write("\n".join(combinational(cell, connections)) + "\n")
    return used


def check_modules(path, cells, used, libraries):
    """One module per cell used, in the cell's own port names, and its proof."""
    checked = sorted(name for name in used if not cells[name]["state"])
    with open(path.rsplit(".", 1)[0] + ".ys", "w") as script:
        for library in libraries:
            script.write(f"read_liberty -ignore_miss_func {library}\n")
        script.write(f"read_verilog {path}\n")
        for name in checked:
            script.write(f"miter -equiv -flatten -make_assert {name} check_{name} miter_{name}\n")
            script.write(f"sat -verify -prove-asserts miter_{name}\n")
    with open(path, "w") as target:
        for number, name in enumerate(sorted(used)):
            cell = cells[name]
            if cell["state"]:
                continue
            ports = sorted(cell["pins"])
            target.write(f"module check_{name}({', '.join(ports)});\n")
            for port in ports:
                direction = cell["pins"][port][0]
                target.write(f"  {'input' if direction == 'input' else 'output'} {port};\n")
            connections = {port: port for port in ports}
            target.write("\n".join(combinational(cell, connections)) + "\nendmodule\n")


def main(argv):
    check_path = None
    if "--cells" in argv:
        at = argv.index("--cells")
        check_path = argv[at + 1]
        argv = argv[:at] + argv[at + 2:]
    if len(argv) < 3:
        sys.exit(__doc__)
    netlist, output, libraries = argv[0], argv[1], argv[2:]
    cells = read_liberty(libraries)
    used = translate(netlist, output, cells)
    if check_path:
        check_modules(check_path, cells, used, libraries)
    print(f"{len(used)} cell types written as functions")


if __name__ == "__main__":
    main(sys.argv[1:])
