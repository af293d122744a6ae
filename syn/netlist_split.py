import argparse
import re
from pathlib import Path

MODULE = re.compile(r"^module (\S+?)\s*\(", re.M)
INSTANCE = re.compile(r"^  (\\\S+|[A-Za-z_]\w*) +(\\\S+|[A-Za-z_]\w*) +\(", re.M)


def modules_of(text):
    found = {}
    starts = [(match.group(1), match.start()) for match in MODULE.finditer(text)]
    for name, start in starts:
        end = text.index("endmodule", start) + len("endmodule\n")
        found[name] = text[start:end]
    return found


def children_of(modules):
    children = {}
    for name, body in modules.items():
        children[name] = sorted({kind for kind, _ in INSTANCE.findall(body) if kind in modules})
    return children


def instance_counts(top, modules):
    """Elaborated instances of every module below top."""
    kinds = {name: INSTANCE.findall(body) for name, body in modules.items()}
    counts = dict.fromkeys(modules, 0)

    def walk(name, times):
        counts[name] += times
        for kind, _ in kinds[name]:
            if kind in modules:
                walk(kind, times)

    walk(top, 1)
    return counts


def subtree(name, children):
    names = [name]
    for child in children[name]:
        names += [item for item in subtree(child, children) if item not in names]
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path)
    parser.add_argument("top")
    parser.add_argument("out", type=Path)
    parser.add_argument("--lines", type=int, default=50000,
                        help="a child of the top with a larger subtree becomes a block of its own")
    parser.add_argument("--repeat-lines", type=int, default=4000,
                        help="a module without submodules, instantiated more than once and larger than "
                             "this, becomes a block of its own")
    args = parser.parse_args()

    modules = modules_of(args.netlist.read_text())
    children = children_of(modules)

    # plain names, so that each block can be verilated and wrapped on its own
    plain = {name: name if name == args.top else
             f"nl{index}_" + re.sub(r"\W", "_", name.lstrip("\\").split("$")[0])
             for index, name in enumerate(modules)}

    def renamed(body):
        body = MODULE.sub(lambda match: f"module {plain[match.group(1)]}(", body, count=1)
        return INSTANCE.sub(lambda match: f"  {plain.get(match.group(1), match.group(1))} {match.group(2)} (",
                            body)

    args.out.mkdir(parents=True, exist_ok=True)
    counts = instance_counts(args.top, modules)
    lines = {name: body.count("\n") for name, body in modules.items()}

    # Repeated leaves are compiled once and instantiated through their
    # wrappers, because Verilator writes the code of a module once per instance.
    leaves = [name for name in subtree(args.top, children)
              if not children[name] and counts[name] > 1 and lines[name] > args.repeat_lines]
    blocks = []
    for child in children[args.top]:
        names = [name for name in subtree(child, children) if name not in leaves]
        size = sum(lines[name] * counts[name] for name in names)
        if child not in leaves and size > args.lines:
            blocks.append((child, names))
    # the top keeps every module it reaches without passing a block
    roots = set(leaves) | {name for name, _ in blocks}
    rest = [args.top]
    for name in rest:
        rest += [child for child in children[name] if child not in roots and child not in rest]

    # build order: leaves, then blocks, whose code may instantiate leaves
    order = [(name, [name]) for name in leaves] + blocks
    with open(args.out / "blocks.txt", "w") as manifest:
        for name, names in order:
            (args.out / f"{plain[name]}.v").write_text("".join(renamed(modules[item]) for item in names))
            manifest.write(f"{plain[name]}\n")
            print(f"block {plain[name]}: {counts[name]} instances, "
                  f"{sum(lines[item] for item in names)} lines")
    (args.out / f"{args.top}.v").write_text("".join(renamed(modules[name]) for name in rest))
    print(f"top {args.top}: {sum(lines[name] * counts[name] for name in rest)} lines elaborated")


if __name__ == "__main__":
    main()
