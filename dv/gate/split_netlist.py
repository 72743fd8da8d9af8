#!/usr/bin/env python3
# =============================================================================
# split_netlist.py
# Hierarchical netlist split into one file per module
# =============================================================================
"""Read the hierarchical Verilog written by synthesis, give every module a
plain name, and write one file per module for Verilator's library search.
Modules of the same text are written once. List the modules of at least
--block-cells cells, and the top, as separately compiled blocks, each after
the blocks it contains, with its cells, its module files and the blocks
directly below it. Exit status 1 when a module is instantiated other
than exactly once or a line cannot be placed."""

import argparse
import os
import re
import sys

MODULE_RE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
INSTANCE_RE = re.compile(r"^(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s*\()")
CELL_SUFFIX = "_ASAP7_75t_R"
MACRO_PREFIX = "fakeram7_"


def plain_name(name, design, top):
    """Legal identifier for a synthesized module name."""
    if name == design:
        return top
    body = name.lstrip("\\")
    unit, _, path = body.partition("$")
    path = path.split(".", 1)[1] if "." in path else path
    return re.sub(r"_+", "_", re.sub(r"[^A-Za-z0-9_]", "_", f"{unit}__{path}")).strip("_")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("out_dir")
    parser.add_argument("--design", default="snz_d2d_top")
    parser.add_argument("--top", default="snz_d2d_top_netlist")
    parser.add_argument("--block-cells", type=int, default=25000)
    parser.add_argument("--blocks", required=True)
    parser.add_argument("--table", required=True)
    args = parser.parse_args()

    # Modules and their bodies
    modules = {}
    order = []
    current = None
    with open(args.netlist, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            match = MODULE_RE.match(line)
            if match:
                if current is not None:
                    sys.exit(f"split_netlist: module inside module at line {number}")
                current = match.group(1)
                if current in modules:
                    sys.exit(f"split_netlist: module {current} defined twice")
                modules[current] = [line]
                order.append(current)
                continue
            if current is None:
                if line.strip() and not line.startswith(("/*", "//", "(*")):
                    sys.exit(f"split_netlist: line {number} outside a module: {line.strip()}")
                continue
            modules[current].append(line)
            if line.startswith("endmodule"):
                current = None
    if current is not None:
        sys.exit(f"split_netlist: module {current} not closed")
    if args.design not in modules:
        sys.exit(f"split_netlist: top module {args.design} not found")

    # Plain names, unique and not clashing with a cell
    names = {name: plain_name(name, args.design, args.top) for name in order}
    if len(set(names.values())) != len(names):
        sys.exit("split_netlist: plain module names are not unique")
    for plain in names.values():
        if plain.endswith(CELL_SUFFIX) or plain.startswith(MACRO_PREFIX):
            sys.exit(f"split_netlist: module name {plain} clashes with a library cell")

    # Instances of modules and cells
    uses = {name: 0 for name in order}
    cells = {}
    children = {}
    for name in order:
        count = 0
        kids = []
        for index, line in enumerate(modules[name][1:], 1):
            match = INSTANCE_RE.match(line)
            if not match:
                continue
            kind = match.group(2)
            if kind in names:
                uses[kind] += 1
                kids.append((index, match.start(2), match.end(2), kind))
            elif kind.endswith(CELL_SUFFIX) or kind.startswith(MACRO_PREFIX):
                count += 1
        cells[name] = count
        children[name] = kids
    for name in order:
        expected = 0 if name == args.design else 1
        if uses[name] != expected:
            sys.exit(f"split_netlist: module {name} instantiated {uses[name]} times, expected {expected}")

    # Rename, children first. A module whose text then equals that of an
    # earlier one, but for its name, is replaced by it, so that identical
    # lane aligners, for example, are compiled once.
    same = {}
    texts = {}
    done = set()

    def rename(name):
        if name in done:
            return
        done.add(name)
        body = modules[name]
        for index, begin, finish, kind in children[name]:
            rename(kind)
            line = body[index]
            body[index] = line[:begin] + names[same[kind]] + line[finish:]
        header = body[0].replace(name, "", 1)
        key = header + "".join(body[1:])
        same[name] = texts.setdefault(key, name)
        body[0] = body[0].replace(name, names[name], 1)

    sys.setrecursionlimit(10000)
    rename(args.design)
    kept = [name for name in order if same[name] == name]

    # One file per kept module
    os.makedirs(args.out_dir, exist_ok=True)
    for name in kept:
        with open(os.path.join(args.out_dir, names[name] + ".v"), "w", encoding="ascii") as handle:
            handle.writelines(modules[name])

    # Hierarchical blocks, each listed after the blocks below it
    blocks = {name for name in kept if name == args.design or cells[name] >= args.block_cells}

    def below(name):
        """Blocks directly under a block, through inlined modules."""
        found = []
        for _, _, _, kind in children[name]:
            kind = same[kind]
            if kind in blocks:
                found.append(kind)
            else:
                found.extend(below(kind))
        return found

    def inlined(name):
        return cells[name] + sum(inlined(same[kid]) for _, _, _, kid in children[name]
                                 if same[kid] not in blocks)

    def members(name):
        """Modules compiled into a block, the block first."""
        found = [name]
        for _, _, _, kind in children[name]:
            kind = same[kind]
            if kind not in blocks:
                found.extend(item for item in members(kind) if item not in found)
        return found

    ordered = []

    def visit(name):
        for kid in below(name):
            if kid not in ordered:
                visit(kid)
        ordered.append(name)

    visit(args.design)
    with open(args.blocks, "w", encoding="ascii") as handle:
        for name in ordered:
            files = ",".join(names[item] + ".v" for item in members(name))
            kids = ",".join(sorted({names[kid] for kid in below(name)})) or "-"
            handle.write(f"{names[name]} {inlined(name)} {files} {kids}\n")

    # Cells per module
    with open(args.table, "w", encoding="ascii") as handle:
        handle.write(f"{'module':56} {'cells':>8} {'same_as':56} {'block_cells':>12}\n")
        for name in sorted(order, key=lambda item: (-cells[item], names[item])):
            copy = names[same[name]] if same[name] != name else "-"
            block = inlined(name) if name in blocks else 0
            handle.write(f"{names[name]:56} {cells[name]:8} {copy:56} {block:12}\n")

    total = sum(cells.values())
    compiled = sum(inlined(name) for name in ordered)
    print(f"split_netlist: {len(order)} modules, {total} cells, {len(kept)} distinct modules, "
          f"{len(ordered)} blocks of {compiled} cells, largest {max(inlined(name) for name in ordered)}")


if __name__ == "__main__":
    main()
