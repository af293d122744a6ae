#!/usr/bin/env python3
"""Merges identical modules of an RTLIL file in place.

The slang frontend gives every instance a module of its own, so the ten
detector blocks of the large build would be synthesized ten times. Modules
whose bodies are equal, up to the numbering of automatic names and source
attributes, are replaced by one of them, children first, and the parents'
cells point at that one. Prints how many modules were kept.
"""
import hashlib
import re
import sys
from pathlib import Path

AUTO_NAME = re.compile(r"(?<!\S)\$\S*")
DROPPED_ATTRIBUTES = ("attribute \\src ", "attribute \\hdlname ")


def split_modules(lines):
    """Header lines, and every module as (name, leading attributes, body lines)."""
    header, modules, pending = [], [], []
    index = 0
    while index < len(lines):
        line = lines[index]
        if line.startswith("attribute "):
            pending.append(line)
        elif line.startswith("module "):
            name = line.split()[1]
            body = []
            index += 1
            while lines[index] != "end":
                body.append(lines[index])
                index += 1
            modules.append((name, pending, body))
            pending = []
        elif line.strip():
            if pending:
                raise SystemExit(f"attribute without a module before: {line}")
            header.append(line)
        index += 1
    if pending:
        raise SystemExit("attributes at the end of the file")
    return header, modules


def cell_type(line):
    parts = line.split()
    return parts[1] if len(parts) >= 3 and parts[0] == "cell" else None


def normalized(body, representative):
    """Body text with child types replaced by their representatives and the
    automatic names numbered in order of appearance."""
    numbering = {}
    out = []
    for line in body:
        stripped = line.strip()
        if stripped.startswith(DROPPED_ATTRIBUTES):
            continue
        child = cell_type(stripped)
        if child is not None:
            parts = stripped.split()
            parts[1] = representative.get(child, child)
            out.append("cell " + parts[1] + " " + AUTO_NAME.sub(
                lambda m: numbering.setdefault(m.group(0), f"$#{len(numbering)}"), " ".join(parts[2:])))
            continue
        out.append(AUTO_NAME.sub(lambda m: numbering.setdefault(m.group(0), f"$#{len(numbering)}"),
                                 stripped))
    return "\n".join(out)


def main():
    path = Path(sys.argv[1])
    lines = path.read_text().splitlines()
    header, modules = split_modules(lines)
    by_name = {name: (attributes, body) for name, attributes, body in modules}

    # children before parents
    children = {name: {cell_type(l.strip()) for l in body if cell_type(l.strip()) in by_name}
                for name, (_, body) in by_name.items()}
    order, state = [], {}

    def visit(name):
        if state.get(name) == "done":
            return
        if state.get(name) == "open":
            raise SystemExit(f"recursive hierarchy at {name}")
        state[name] = "open"
        for child in sorted(children[name]):
            visit(child)
        state[name] = "done"
        order.append(name)

    for name in by_name:
        visit(name)

    representative, seen = {}, {}
    for name in order:
        attributes, body = by_name[name]
        key = hashlib.sha256(normalized(body, representative).encode()).hexdigest()
        representative[name] = seen.setdefault(key, name)

    kept = [name for name in order if representative[name] == name]
    text = header[:]
    for name, attributes, body in modules:
        if representative[name] != name:
            continue
        text += attributes
        text.append(f"module {name}")
        for line in body:
            child = cell_type(line.strip())
            if child is not None and child in representative:
                line = line.replace(f"cell {child} ", f"cell {representative[child]} ", 1)
            text.append(line)
        text.append("end")
    path.write_text("\n".join(text) + "\n")
    print(f"{path.name}: {len(kept)} of {len(modules)} modules kept")


if __name__ == "__main__":
    main()
