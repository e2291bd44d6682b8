#!/usr/bin/env python3
"""Parameters and netlist checks of a synthesis in parts (make synth-parts)."""

import argparse
import collections
import gzip
import re
import sys

IDENT = r"(?:\\\S+|[A-Za-z_][\w$]*)"
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "always",
            "initial", "parameter", "localparam", "supply0", "supply1"}

MODULE_RE = re.compile(r"^\s*module\s+(" + IDENT + r")\s*\(")
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:(?:wire|reg)\s+)?(?:\[(-?\d+):(-?\d+)\]\s+)?("
                     + IDENT + r")\s*;")
INSTANCE_RE = re.compile(r"^\s*(" + IDENT + r")\s+(" + IDENT + r")\s*\($")
PARAMETERS_RE = re.compile(r"^\s*(" + IDENT + r")\s+#\(\s*$")
CONNECTION_RE = re.compile(r"^\s*\.(" + IDENT + r")\s*\(")
LIB_CELL_RE = re.compile(r"^\s*cell\s*\(\s*\"?([^\s\")]+)\"?\s*\)")


def bare(name):
    """Identifier without the escape of Verilog or RTLIL."""
    return name[1:].rstrip() if name.startswith("\\") else name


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
    instance_type = None
    pending_type = None
    with open(path, encoding="utf-8", errors="replace") as netlist:
        for number, line in enumerate(netlist, 1):
            if module is None:
                match = MODULE_RE.match(line)
                if match:
                    name = bare(match.group(1))
                    if name in modules:
                        errors.append(f"module {name} defined in {modules[name].path} and {path}")
                    module = Module(name, path)
                    modules[name] = module
                continue
            stripped = line.strip()
            if stripped.startswith("endmodule"):
                module = None
                instance_type = None
                continue
            if instance_type is not None:
                match = CONNECTION_RE.match(line)
                if match:
                    module.used_ports[instance_type].add(bare(match.group(1)))
                elif stripped.startswith(");"):
                    instance_type = None
                continue
            if pending_type is not None:
                match = re.match(r"^\s*\)\s+(" + IDENT + r")\s*\($", line)
                if match:
                    instance_type = pending_type
                    module.instances[instance_type] += 1
                    pending_type = None
                continue
            match = PORT_RE.match(line)
            if match:
                direction, high, low, name = match.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                module.ports[bare(name)] = (direction, width)
                continue
            match = PARAMETERS_RE.match(line)
            if match:
                pending_type = bare(match.group(1))
                module.parameters.append(f"{path}:{number}")
                continue
            match = INSTANCE_RE.match(line)
            if match and match.group(1) not in KEYWORDS:
                instance_type = bare(match.group(1))
                module.instances[instance_type] += 1
    if module is not None:
        errors.append(f"{path}: module {module.name} has no endmodule")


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
                    module = bare(stripped.split()[1])
                    boxes[module] = {}
                blackbox = False
            elif stripped == "end":
                module = None
            elif module is not None and stripped.startswith("wire "):
                words = stripped.split()
                width = int(words[words.index("width") + 1]) if "width" in words else 1
                for direction in ("input", "output", "inout"):
                    if direction in words:
                        boxes[module][bare(words[-1])] = (direction, width)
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
