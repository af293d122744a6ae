"""Writes a mapped netlist with every standard cell replaced by its Liberty
function: one continuous assignment per combinational cell and one register
per flop. Design modules, wires and their hierarchy are kept as they are.

Example: python3 syn/netlist_cells.py 1_2_yosys.v 1_2_yosys_cells.v LIB...
"""

import argparse
import gzip
import re
import sys
from pathlib import Path

CELL = re.compile(r"^\s*cell \((\w+)\)", re.M)
PIN = re.compile(r"(?<!\w)pin \((\w+)\)\s*\{")
FLOP = re.compile(r"ff \((\w+),\s*(\w+)\)\s*\{(.*?)\}", re.S)
ATTRIBUTE = re.compile(r'(\w+) : "?([^";]*)"?;')
INSTANCE = re.compile(r"^  (\w+) +(\\\S+|\w+) +\(\n(.*?)\n  \);\n", re.M | re.S)
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
NAME = re.compile(r"\b([A-Za-z_]\w*)\b")
MODULE = re.compile(r"^module .*?^endmodule\n", re.M | re.S)
# an escaped identifier is taken whole, so that no name inside it is replaced
TOKEN = re.compile(r"(\\\S+\s)|\b(_\d+_)\b")


def read_text(path):
    opener = gzip.open if path.suffix == ".gz" else open
    with opener(path, "rt") as handle:
        return handle.read()


def block(text, start):
    """Body of the group whose opening brace is at or after start."""
    depth, index = 0, text.index("{", start)
    begin = index
    while True:
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
            if depth == 0:
                return text[begin + 1:index]
        index += 1


def top_level(body):
    """Text of a group without its nested groups."""
    group = re.compile(r"\{[^{}]*\}")
    while group.search(body):
        body = group.sub("", body)
    return body


def verilog(function):
    """Liberty function to a Verilog expression over the pin names."""
    expression = function.replace("!", "~").replace("*", "&").replace("+", "|")
    return {"1": "1'b1", "0": "1'b0"}.get(expression.strip(), expression)


def factored(name, pins):
    """Product-of-sums or sum-of-products form named by the cell family, or
    None. Each is checked against the Liberty function before it is used."""
    match = re.match(r"(AOI|AO|OAI|OA|NAND|NOR|AND|OR|XNOR|XOR|INV|BUF)(\d*)x", name)
    if not match:
        return None
    family, digits = match.groups()
    if family in ("INV", "BUF"):
        return "~A" if family == "INV" else "A"
    if family in ("XOR", "XNOR"):
        return "A ^ B" if family == "XOR" else "~(A ^ B)"
    if family in ("AND", "OR", "NAND", "NOR"):
        letters = "ABCDE"[:int(digits)]
        operator = " & " if family in ("AND", "NAND") else " | "
        joined = operator.join(letters)
        return f"~({joined})" if family.startswith("N") else joined
    inner, outer = (" & ", " | ") if family.startswith("AO") else (" | ", " & ")
    groups = []
    for letter, size in zip("ABC", digits):
        names = [f"{letter}{index}" for index in range(1, int(size) + 1)] if int(size) > 1 else [letter]
        if any(item not in pins for item in names):
            return None
        groups.append("(" + inner.join(names) + ")")
    joined = outer.join(groups)
    return f"~({joined})" if family.endswith("I") else joined


def same_function(first, second, inputs):
    for value in range(1 << len(inputs)):
        bits = {pin: value >> index & 1 for index, pin in enumerate(inputs)}
        if eval(first, {}, dict(bits)) & 1 != eval(second, {}, dict(bits)) & 1:
            return False
    return True


def edge(condition):
    """Event and test of a clear or preset of the form PIN or !PIN."""
    condition = condition.strip()
    if re.fullmatch(r"!\w+", condition):
        return f"negedge {condition[1:]}", f"!{condition[1:]}"
    if re.fullmatch(r"\w+", condition):
        return f"posedge {condition}", condition
    raise SystemExit(f"unsupported clear or preset: {condition}")


def cells_of(libraries, used):
    cells = {}
    for path in libraries:
        text = read_text(path)
        for match in CELL.finditer(text):
            name = match.group(1)
            if name not in used:
                continue
            body = block(text, match.end())
            outputs, inputs = {}, []
            for pin in PIN.finditer(body):
                pin_body = block(body, pin.end() - 1)
                attributes = dict(ATTRIBUTE.findall(top_level(pin_body)))
                if attributes.get("direction") == "output":
                    outputs[pin.group(1)] = attributes.get("function")
                elif attributes.get("direction") == "input":
                    inputs.append(pin.group(1))
            flop = FLOP.search(body)
            cells[name] = {"outputs": outputs, "inputs": inputs,
                           "flop": (flop.group(1), flop.group(2), dict(ATTRIBUTE.findall(flop.group(3))))
                           if flop else None}
    missing = sorted(used - set(cells))
    if missing:
        raise SystemExit(f"no Liberty cell for {', '.join(missing)}")
    unknown = sorted(name for name, cell in cells.items() if None in cell["outputs"].values())
    if unknown:
        raise SystemExit(f"no output function in the Liberty files for {', '.join(unknown)}")

    # one operator per gate where the family form computes the same function
    for name, cell in cells.items():
        for output, function in cell["outputs"].items():
            if cell["flop"] or verilog(function).startswith("1'b"):
                continue
            form = factored(name, cell["inputs"])
            if form and same_function(form, verilog(function), cell["inputs"]):
                cell["outputs"][output] = form
                cell["factored"] = True
    return cells


def substitute(expression, pins):
    return NAME.sub(lambda match: f"({pins[match.group(1)]})" if match.group(1) in pins else match.group(1),
                    expression)


def expand(cell, pins, counter):
    lines = []
    flop = cell["flop"]
    if flop:
        state, inverse, attributes = flop
        register = f"nl_state_{counter}"
        events = [f"posedge {pins[attributes['clocked_on']]}"]
        branches = []
        for key, value in (("clear", "1'b0"), ("preset", "1'b1")):
            if key in attributes:
                event, test = edge(attributes[key])
                events.append(substitute(event, pins))
                branches.append((substitute(test, pins), value))
        lines.append(f"  reg {register};")
        lines.append(f"  always @({' or '.join(events)})")
        keyword = "if"
        for test, value in branches:
            lines.append(f"    {keyword} ({test}) {register} <= {value};")
            keyword = "else if"
        assignment = f"{register} <= {substitute(verilog(attributes['next_state']), pins)};"
        lines.append(f"    else {assignment}" if branches else f"    {assignment}")
        pins = dict(pins, **{state: register, inverse: f"~{register}"})
    for output, function in cell["outputs"].items():
        if output in pins and pins[output].strip():
            lines.append(f"  assign {pins[output]} = {substitute(verilog(function), pins)};")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path)
    parser.add_argument("out", type=Path)
    parser.add_argument("libraries", type=Path, nargs="+")
    args = parser.parse_args()

    text = args.netlist.read_text()
    text = re.sub(r"^\s*\(\*.*?\*\)\n", "", text, flags=re.M)
    used = {match.group(1) for match in INSTANCE.finditer(text)}
    cells = cells_of(args.libraries, {name for name in used if not name.startswith("avr_")})
    counter = 0
    aliases = {}

    def replace(match):
        nonlocal counter
        cell = cells.get(match.group(1))
        if cell is None:
            return match.group(0)
        pins = {}
        for line in match.group(3).splitlines():
            connection = CONNECTION.match(line)
            if not connection:
                raise SystemExit(f"unparsed connection of {match.group(2)}: {line}")
            pins[connection.group(1)] = connection.group(2)
        absent = [pin for pin in cell["inputs"] if not pins.get(pin, "").strip()]
        if absent:
            raise SystemExit(f"{match.group(2)} ({match.group(1)}) has no connection on {', '.join(absent)}")
        counter += 1

        # A buffer between two internal wires becomes one wire, which saves
        # the simulators a net and a gate per buffer.
        source, target = pins.get("A", "").strip(), pins.get("Y", "").strip()
        if cell["outputs"] == {"Y": "A"} and re.fullmatch(r"_\d+_", target) and re.fullmatch(r"_\d+_", source):
            aliases[target] = source
            return ""
        return expand(cell, pins, counter)

    def module(match):
        aliases.clear()
        body = INSTANCE.sub(replace, match.group(0))
        if not aliases:
            return body

        def resolve(name):
            while name in aliases:
                name = aliases[name]
            return name

        body = re.sub(r"^  wire (_\d+_);\n", lambda line: "" if line.group(1) in aliases else line.group(0),
                      body, flags=re.M)
        return TOKEN.sub(lambda token: token.group(1) or resolve(token.group(2)), body)

    args.out.write_text(MODULE.sub(module, text))
    factored_types = sum(1 for cell in cells.values() if cell.get("factored"))
    print(f"{counter} cells written as their functions, {len(cells)} cell types, "
          f"{factored_types} of them in their family's form", file=sys.stderr)


if __name__ == "__main__":
    main()
