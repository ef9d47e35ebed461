#!/usr/bin/env python3
import argparse
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$.\[\]]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule", "supply0", "supply1", "tri"}


def read_modules(path):
    modules = {}
    order = []
    name = None
    lines = []
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = match.group(1)
                    lines = [line]
                continue
            lines.append(line)
            if line.strip().startswith("endmodule"):
                if name in modules:
                    sys.exit(f"netlist_part.py: module {name} is written twice in {path}")
                modules[name] = "".join(lines)
                order.append(name)
                name = None
    if name is not None:
        sys.exit(f"netlist_part.py: module {name} has no endmodule in {path}")
    return modules, order


def instances(text):
    found = []
    for line in text.splitlines()[1:]:
        match = INSTANCE.match(line)
        if match and match.group(1) not in KEYWORDS:
            found.append((match.group(1), match.group(2)))
    return found


def children(modules, name):
    return [(kind, instance) for kind, instance in instances(modules[name]) if kind in modules]


# MODULES BELOW A TOP
# Writes TOP and every module that it holds, down to the boxes, which are left out and must each be
# found exactly once below TOP. A box that synthesis flattened would otherwise pass unseen.
def part(arguments):
    modules, order = read_modules(arguments.netlist)
    if arguments.top not in modules:
        sys.exit(f"netlist_part.py: no module {arguments.top} in {arguments.netlist}")
    boxes = set(arguments.box)
    seen = {box: 0 for box in boxes}
    wanted = set()
    pending = [arguments.top]
    while pending:
        name = pending.pop()
        if name in wanted:
            continue
        wanted.add(name)
        for kind, _ in children(modules, name):
            if kind in boxes:
                seen[kind] += 1
            else:
                pending.append(kind)
    missing = sorted(box for box, count in seen.items() if count != 1)
    if missing:
        sys.exit("netlist_part.py: not one instance below " + arguments.top + " of " + " ".join(missing))
    with open(arguments.output, "w") as out:
        for name in order:
            if name in wanted:
                out.write(modules[name])


# HIERARCHY
# Prints each module with the modules it holds, one line each, for a check that the proved pieces
# cover the netlist.
def tree(arguments):
    modules, order = read_modules(arguments.netlist)
    for name in order:
        held = sorted(f"{kind}:{instance}" for kind, instance in children(modules, name))
        print(name, *held)


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("part")
    command.add_argument("netlist")
    command.add_argument("top")
    command.add_argument("output")
    command.add_argument("--box", action="append", default=[])
    command.set_defaults(run=part)
    command = commands.add_parser("tree")
    command.add_argument("netlist")
    command.set_defaults(run=tree)
    arguments = parser.parse_args()
    arguments.run(arguments)


if __name__ == "__main__":
    main()
