#!/usr/bin/env python3
"""Write a flat synthesized netlist with every standard cell replaced by its Liberty function.

usage: netlist_liberty.py NETLIST OUT LIB...

Each combinational output becomes one continuous assignment of the pin's function. Each flop
and latch becomes a state variable with one always block, built from its ff or latch group
(clocked_on, next_state, clear, preset, enable, data_in), and its outputs are assignments of
that variable. Instances of cells that no library defines (the RAM macros) are copied as they
are. Liberty files may be gzipped. A cell, pin or group that this script cannot express fails it.
"""
import gzip
import re
import sys
from pathlib import Path

INSTANCE_RE = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\(\s*$")
PIN_RE = re.compile(r"^\s*\.(\w+)\((.*)\)\s*,?\s*$")
TOKEN_RE = re.compile(r"\s*(?:([A-Za-z_]\w*)|([!*+^&|()'])|([01])(?![\w]))")


class Cell:
    def __init__(self, name):
        self.name = name
        self.functions = {}
        self.inputs = set()
        self.state = None


def group_body(text, start):
    """Text of the braced group whose opening brace is at or after start, and the end index."""
    open_at = text.index("{", start)
    depth = 0
    for index in range(open_at, len(text)):
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
            if depth == 0:
                return text[open_at + 1:index], index + 1
    raise ValueError("unbalanced braces")


def attribute(body, name):
    match = re.search(rf"(?<![\w]){name}\s*:\s*\"([^\"]*)\"", body)
    return match.group(1) if match else None


def strip_groups(body, names):
    """The body without the named nested groups, so that their attributes are not read as the pin's."""
    out, position = [], 0
    pattern = re.compile(rf"\b({'|'.join(names)})\s*\([^)]*\)\s*\{{")
    while True:
        match = pattern.search(body, position)
        if not match:
            out.append(body[position:])
            return "".join(out)
        out.append(body[position:match.start()])
        _, position = group_body(body, match.start())


def read_liberty(paths):
    cells = {}
    for path in paths:
        opener = gzip.open if str(path).endswith(".gz") else open
        with opener(path, "rt") as handle:
            text = handle.read()
        for match in re.finditer(r"\n\s*cell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", text):
            body, _ = group_body(text, match.start())
            cell = Cell(match.group(1))
            for pin in re.finditer(r"\bpin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", body):
                pin_body, _ = group_body(body, pin.start())
                own = strip_groups(pin_body, ["timing", "internal_power", "receiver_capacitance"])
                direction = re.search(r"direction\s*:\s*(\w+)", own)
                if not direction:
                    continue
                if direction.group(1) == "input":
                    cell.inputs.add(pin.group(1))
                elif direction.group(1) == "output":
                    function = attribute(own, "function")
                    if function is not None:
                        cell.functions[pin.group(1)] = function
            for kind in ("ff", "latch"):
                group = re.search(rf"\b{kind}\s*\(\s*\"?(\w+)\"?\s*,\s*\"?(\w+)\"?\s*\)\s*\{{", body)
                if group:
                    state_body, _ = group_body(body, group.start())
                    cell.state = {"kind": kind, "var": group.group(1), "inverse": group.group(2)}
                    for name in ("clocked_on", "next_state", "clear", "preset", "enable", "data_in"):
                        value = attribute(state_body, name)
                        if value is None:
                            value = re.search(rf"\b{name}\s*:\s*(\w+)\s*;", state_body)
                            value = value.group(1) if value else None
                        cell.state[name] = value
            if cell.functions:
                cells[cell.name] = cell
    return cells


def expression(function, value):
    """A Liberty function in Verilog, with value(name) giving the expression of each name."""
    tokens = []
    position = 0
    text = function.strip()
    while position < len(text):
        match = TOKEN_RE.match(text, position)
        if not match or match.end() == position:
            raise ValueError(f"cannot read function {function!r}")
        position = match.end()
        if match.group(1):
            tokens.append(("name", match.group(1)))
        elif match.group(3):
            tokens.append(("const", match.group(3)))
        else:
            tokens.append(("op", match.group(2)))
        if text[position:].strip() == "":
            break

    # or of ands of unary terms; juxtaposition is an and, a trailing quote a not
    def parse_or(index):
        left, index = parse_xor(index)
        while index < len(tokens) and tokens[index] in (("op", "+"), ("op", "|")):
            right, index = parse_xor(index + 1)
            left = f"({left} | {right})"
        return left, index

    def parse_xor(index):
        left, index = parse_and(index)
        while index < len(tokens) and tokens[index] == ("op", "^"):
            right, index = parse_and(index + 1)
            left = f"({left} ^ {right})"
        return left, index

    def parse_and(index):
        left, index = parse_unary(index)
        while index < len(tokens):
            if tokens[index] in (("op", "*"), ("op", "&")):
                right, index = parse_unary(index + 1)
            elif tokens[index][0] in ("name", "const") or tokens[index] in (("op", "!"), ("op", "(")):
                right, index = parse_unary(index)
            else:
                break
            left = f"({left} & {right})"
        return left, index

    def parse_unary(index):
        if tokens[index] == ("op", "!"):
            inner, index = parse_unary(index + 1)
            term = f"(~{inner})"
        elif tokens[index] == ("op", "("):
            term, index = parse_or(index + 1)
            if index >= len(tokens) or tokens[index] != ("op", ")"):
                raise ValueError(f"unbalanced function {function!r}")
            index += 1
        elif tokens[index][0] == "const":
            term = f"1'b{tokens[index][1]}"
            index += 1
        elif tokens[index][0] == "name":
            term = value(tokens[index][1])
            index += 1
        else:
            raise ValueError(f"cannot read function {function!r}")
        while index < len(tokens) and tokens[index] == ("op", "'"):
            term = f"(~{term})"
            index += 1
        return term, index

    result, index = parse_or(0)
    if index != len(tokens):
        raise ValueError(f"cannot read function {function!r}")
    return result


def edge(function, pins):
    """The event control of a clock, clear or preset that is one pin or its complement."""
    match = re.fullmatch(r"\s*(!?)\s*(\w+)\s*", function or "")
    if not match:
        raise ValueError(f"cannot make an edge of {function!r}")
    return ("negedge " if match.group(1) else "posedge ") + pins(match.group(2))


def held_off(function, pins, constants):
    """True when a clear or preset pin is tied to the constant that keeps it inactive."""
    match = re.fullmatch(r"\s*(!?)\s*(\w+)\s*", function)
    if not match or pins.get(match.group(2)) not in constants:
        return False
    level = constants[pins[match.group(2)]]
    if level == (1 if match.group(1) else 0):
        return True
    raise ValueError(f"{function} is tied active")


def constant_nets(netlist, cells):
    """Nets driven by tie cells, whose every output function is a constant."""
    ties = {name: {pin: int(f.strip()) for pin, f in cell.functions.items()}
            for name, cell in cells.items()
            if not cell.state and all(f.strip() in ("0", "1") for f in cell.functions.values())}
    constants, current = {}, None
    with open(netlist) as source:
        for line in source:
            match = INSTANCE_RE.match(line)
            if match:
                current = ties.get(match.group(1))
                continue
            if current:
                pin = PIN_RE.match(line)
                if pin and pin.group(1) in current:
                    constants[pin.group(2).strip()] = current[pin.group(1)]
    return constants


def instance_text(cell, name, pins, state_name, constants):
    """Verilog lines of one standard cell instance."""
    def net(pin):
        conn = pins.get(pin, "")
        if conn == "":
            raise ValueError(f"{name}: pin {pin} of {cell.name} is unconnected")
        return f"({conn} )" if conn.startswith("\\") else f"({conn})"

    lines = []
    state = cell.state
    if state:
        var, inverse = state["var"], state["inverse"]
        lines.append(f"  reg {state_name};")

        def value(symbol):
            if symbol == var:
                return state_name
            if symbol == inverse:
                return f"(~{state_name})"
            return net(symbol)

        if state["kind"] == "ff":
            events = [edge(state["clocked_on"], net)]
            branches = []
            for kind, level in (("clear", "1'b0"), ("preset", "1'b1")):
                if not state[kind] or held_off(state[kind], pins, constants):
                    continue
                events.append(edge(state[kind], net))
                branches.append((expression(state[kind], value), level))
            # an edge-triggered block cannot follow the release of one of clear and preset while
            # the other is held, so a flop with both in use is refused
            if len(branches) > 1:
                raise ValueError(f"{name}: {cell.name} has both clear and preset driven")
            lines.append(f"  always @({' or '.join(events)})")
            keyword = "if"
            for condition, level in branches:
                lines.append(f"    {keyword} ({condition}) {state_name} <= {level};")
                keyword = "else if"
            next_state = expression(state["next_state"], value)
            lines.append(f"    {'else ' if branches else ''}{state_name} <= {next_state};")
        else:
            if state["clear"] or state["preset"]:
                raise ValueError(f"{cell.name}: latch with clear or preset")
            lines.append("  always_latch")
            lines.append(f"    if ({expression(state['enable'], value)}) "
                         f"{state_name} <= {expression(state['data_in'], value)};")
    else:
        def value(symbol):
            return net(symbol)
    for pin, function in cell.functions.items():
        if pins.get(pin, "") == "":
            continue
        target = pins[pin] + (" " if pins[pin].startswith("\\") else "")
        lines.append(f"  assign {target} = {expression(function, value)};")
    unknown = set(pins) - set(cell.functions) - cell.inputs
    if unknown:
        raise ValueError(f"{name}: {cell.name} has no pin {sorted(unknown)}")
    return lines


def convert(netlist, out, libs, rename=None):
    """Write the converted netlist; rename maps a module name to a new one. Returns the counts."""
    cells = read_liberty(libs)
    constants = constant_nets(netlist, cells)
    counts = {"cells": 0, "states": 0, "kept": 0, "renamed": 0}
    with open(netlist) as source, open(out, "w") as sink:
        block = None
        for line in source:
            if block is None:
                match = INSTANCE_RE.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire", "assign", "reg"):
                    block = [match.group(1), match.group(2).strip(), [line]]
                    continue
                if rename:
                    module = re.match(r"^module\s+(\w+)\s*\(", line)
                    if module and module.group(1) in rename:
                        line = line.replace(module.group(1), rename[module.group(1)], 1)
                        counts["renamed"] += 1
                sink.write(line)
                continue
            block[2].append(line)
            if not re.match(r"^\s*\);\s*$", line):
                continue
            cell_type, name, text = block
            block = None
            cell = cells.get(cell_type)
            if cell is None:
                counts["kept"] += 1
                sink.writelines(text)
                continue
            pins = {}
            for pin_line in text[1:-1]:
                pin = PIN_RE.match(pin_line)
                if not pin:
                    raise ValueError(f"{name}: cannot read {pin_line.strip()!r}")
                pins[pin.group(1)] = pin.group(2).strip()
            counts["cells"] += 1
            state_name = None
            if cell.state:
                state_name = f"cell_state_{counts['states']}"
                counts["states"] += 1
            sink.write("\n".join(instance_text(cell, name, pins, state_name, constants)) + "\n")
        if block is not None:
            raise ValueError(f"netlist ends inside instance {block[1]}")
    return counts


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    counts = convert(Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3:])
    print(f"{counts['cells']} cells from Liberty, {counts['states']} of them flops or latches, "
          f"{counts['kept']} instances kept")


if __name__ == "__main__":
    main()
