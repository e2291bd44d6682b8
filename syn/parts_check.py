#!/usr/bin/env python3
"""Parameters and netlist checks of a synthesis in parts (make synth-parts)."""

import argparse
import collections
import gzip
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "scripts"))
import yosys_netlist  # noqa: E402

LIB_CELL_RE = re.compile(r"^\s*cell\s*\(\s*\"?([^\s\")]+)\"?\s*\)")


class Module:

    def __init__(self, name, path):
        self.name = name
        self.path = path
        self.ports = {}
        self.instances = collections.Counter()
        self.used_ports = collections.defaultdict(set)
        self.parameters = []


def read_netlist(path, modules, errors):
    module = None
    try:
        for item in yosys_netlist.read(path):
            if isinstance(item, yosys_netlist.Module):
                if item.name in modules:
                    errors.append(f"module {item.name} defined in {modules[item.name].path} "
                                  f"and {path}")
                module = Module(item.name, path)
                modules[item.name] = module
            elif isinstance(item, yosys_netlist.Port):
                module.ports[item.name] = (item.direction, item.width)
            elif isinstance(item, yosys_netlist.Instance):
                module.instances[item.cell] += 1
                module.used_ports[item.cell].update(item.pins)
                if item.parameters is not None:
                    module.parameters.append(f"{path}:{item.number}")
    except yosys_netlist.NetlistError as error:
        errors.append(str(error))


def read_boxes(path):
    """Ports of the black-box modules of an RTLIL file, as Yosys gave them to the top."""
    boxes = {}
    blackbox = False
    module = None
    with open(path, encoding="utf-8", errors="replace") as rtlil:
        for line in rtlil:
            stripped = line.strip()
            if stripped == "attribute \\blackbox 1":
                blackbox = True
            elif stripped.startswith("module "):
                if blackbox:
                    module = yosys_netlist.bare(stripped.split()[1])
                    boxes[module] = {}
                blackbox = False
            elif stripped == "end":
                module = None
            elif module is not None and stripped.startswith("wire "):
                words = stripped.split()
                width = int(words[words.index("width") + 1]) if "width" in words else 1
                for direction in ("input", "output", "inout"):
                    if direction in words:
                        boxes[module][yosys_netlist.bare(words[-1])] = (direction, width)
    return boxes


def read_lib_cells(paths):
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt", encoding="utf-8", errors="replace") as lib:
            for line in lib:
                match = LIB_CELL_RE.match(line)
                if match:
                    cells[match.group(1)] = path
    return cells


def leaf_counts(modules, lib_cells, top, errors):
    """Liberty cells below each module, with every instance counted."""
    counts = {}

    def count(name, stack):
        if name in counts:
            return counts[name]
        if name in stack:
            errors.append(f"module {name} instantiates itself")
            return 0
        total = 0
        for child, number in modules[name].instances.items():
            if child in modules:
                total += number * count(child, stack | {name})
            elif child in lib_cells:
                total += number
        counts[name] = total
        return total

    count(top, frozenset())
    return counts


def check(args):
    errors = []
    modules = {}
    part_files = dict(item.split("=", 1) for item in args.part)
    read_netlist(args.top_netlist, modules, errors)
    for path in part_files.values():
        read_netlist(path, modules, errors)
    lib_cells = read_lib_cells(args.liberty)
    boxes = read_boxes(args.top_rtlil)

    if args.top not in modules:
        errors.append(f"top {args.top} is not in {args.top_netlist}")
    for part, path in part_files.items():
        netlist = modules.get(part)
        if netlist is None or netlist.path != path:
            errors.append(f"part {part} is not the module of {path}")
            continue
        if part not in boxes:
            errors.append(f"part {part} is no black box of the top")
            continue
        if netlist.ports != boxes[part]:
            for port in sorted(set(netlist.ports) | set(boxes[part])):
                if netlist.ports.get(port) != boxes[part].get(port):
                    errors.append(f"part {part} port {port}: black box {boxes[part].get(port)}, "
                                  f"netlist {netlist.ports.get(port)}")
    for box in sorted(set(boxes) - set(part_files) - set(lib_cells)):
        errors.append(f"black box {box} has no part")

    # Links of every instance
    for module in modules.values():
        for where in module.parameters:
            errors.append(f"{where}: instance with parameters, which OpenSTA does not read")
        for child in module.instances:
            if child in modules:
                for port in sorted(module.used_ports[child] - set(modules[child].ports)):
                    errors.append(f"module {module.name} connects {child} port {port}, "
                                  "which the module does not have")
            elif child not in lib_cells:
                errors.append(f"module {module.name} instantiates {child}, "
                              "which no netlist or liberty file defines")

    if errors:
        for error in errors:
            print(f"parts_check: {error}", file=sys.stderr)
        return 1

    counts = leaf_counts(modules, lib_cells, args.top, errors)
    top_instances = collections.Counter()

    def walk(name, number):
        for child, count in modules[name].instances.items():
            if child in part_files:
                top_instances[child] += number * count
            elif child in modules:
                walk(child, number * count)

    walk(args.top, 1)
    own = counts[args.top] - sum(top_instances[part] * counts[part] for part in part_files)
    lines = [f"part {args.top} instances 1 cells {own}"]
    for part in part_files:
        lines.append(f"part {part} instances {top_instances[part]} cells {counts[part]}")
    lines.append(f"total cells {counts[args.top]}")
    with open(args.out, "w", encoding="utf-8") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    for part in part_files:
        if top_instances[part] == 0:
            print(f"parts_check: part {part} is never instantiated", file=sys.stderr)
            return 1
    return 0


def params(args):
    """Print the top parameters that the module declares, as name value pairs."""
    pairs = args.params.split()
    declared = set()
    header_re = re.compile(r"^\s*module\s+" + re.escape(args.module) + r"\b(.*?)\)\s*;",
                           re.MULTILINE | re.DOTALL)
    for path in args.files:
        with open(path, encoding="utf-8", errors="replace") as source:
            match = header_re.search(source.read())
        if match:
            header = re.sub(r"//[^\n]*", "", match.group(1))
            declared = set(re.findall(r"\bparameter\b[^=;]*?\b(\w+)\s*=", header))
            break
    else:
        print(f"parts_check: module {args.module} is in no file", file=sys.stderr)
        return 1
    print(" ".join(f"{name} {value}" for name, value in zip(pairs[::2], pairs[1::2])
                   if name in declared))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("params")
    command.add_argument("--module", required=True)
    command.add_argument("--params", default="")
    command.add_argument("files", nargs="+")
    command.set_defaults(run=params)
    command = commands.add_parser("check")
    command.add_argument("--top", required=True)
    command.add_argument("--top-netlist", required=True)
    command.add_argument("--top-rtlil", required=True)
    command.add_argument("--part", action="append", default=[], help="module=netlist")
    command.add_argument("--liberty", nargs="+", required=True)
    command.add_argument("--out", required=True)
    command.set_defaults(run=check)
    args = parser.parse_args()
    return args.run(args)


if __name__ == "__main__":
    sys.exit(main())
