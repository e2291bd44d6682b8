#!/usr/bin/env python3
"""X cones of the flops of one netlist module at one core edge of a make gate wave dump."""

import argparse
import functools
import itertools
import os
import re
import subprocess
import sys
from collections import Counter
from pathlib import Path

import run_gate
import yosys_netlist

CLK_HALF = 1134
MAX_LEAVES = 8


def read_module(netlist, module, models):
    """Combinational cells by output net, flops by instance name and the net aliases of one
    module. Any cell without a truth table counts as a flop, its outputs as leaves. Instances
    whose type is no plain word, such as the escaped submodules of a hierarchical run, are left
    out."""
    drivers, flops, aliases = {}, {}, {}
    inside = False
    for item in yosys_netlist.read(netlist):
        if isinstance(item, yosys_netlist.Module):
            inside = item.name == module
        elif not inside:
            continue
        elif isinstance(item, yosys_netlist.EndModule):
            break
        elif isinstance(item, yosys_netlist.Block):
            # A word-level netlist keeps registers and functions as blocks, whose cones we cannot trace
            raise run_gate.GateError(f"{netlist}: module {module} has always, initial or function "
                                     "blocks, give a cell-level netlist")
        elif isinstance(item, yosys_netlist.Assign):
            left, right = yosys_netlist.term(item.left), yosys_netlist.term(item.right)
            if left and right:
                aliases[left] = right
        elif isinstance(item, yosys_netlist.Instance) and re.fullmatch(r"\w+", item.cell):
            pins = {pin: yosys_netlist.bare(net) for pin, net in item.pins.items()}
            tables = models.get(item.cell, {}).get("tables")
            if tables:
                for output, (used, rows) in tables.items():
                    if pins.get(output):
                        table = {levels: level for levels, level in rows}
                        drivers[pins[output]] = (item.cell, item.name, used, table, pins)
            else:
                flops[item.name] = (item.cell, pins)
    if not inside:
        raise run_gate.GateError(f"{netlist} has no module {module}")
    return drivers, flops, aliases


@functools.lru_cache(maxsize=None)
def tied(net):
    """Level of a one-bit literal, a Z taken as X, or None for a net."""
    bits = yosys_netlist.constant(net)
    if bits is None or len(bits) != 1:
        return None
    return "x" if bits == "z" else bits


def read_values(wave, scope, time):
    """Value of every bit below the scope at the given time, from a VCD file or through fst2vcd
    from an FST file."""
    if wave.suffix == ".fst":
        process = subprocess.Popen(["fst2vcd", "-f", str(wave)], stdout=subprocess.PIPE,
                                   text=True, errors="replace")
        lines = process.stdout
    else:
        process = None
        lines = open(wave, errors="replace")
    path, codes, values = [], {}, {}
    now = 0
    try:
        for line in lines:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                path.append(yosys_netlist.bare(words[2]))
            elif words[0] == "$upscope":
                path.pop()
            elif words[0] == "$var" and ".".join(path) == scope:
                width, code = int(words[2]), words[3]
                name = yosys_netlist.bare(words[4])
                low = 0
                if len(words) > 6 and words[5].startswith("["):
                    low = int(words[5][1:-1].split(":")[-1])
                elif "[" in words[4] and words[4].endswith("]") and not words[4].startswith("\\"):
                    name, _, index = name.partition("[")
                    low = int(index[:-1].split(":")[-1])
                codes.setdefault(code, []).append((name, width, low))
            elif words[0].startswith("#"):
                now = int(words[0][1:])
                if now > time:
                    break
            elif words[0][0] in "01xzXZ" and len(words) == 1:
                for name, width, low in codes.get(words[0][1:], []):
                    values[name if width == 1 else f"{name}[{low}]"] = words[0][0].lower()
            elif words[0][0] in "bB" and len(words) == 2:
                bits = words[0][1:].lower()
                for name, width, low in codes.get(words[1], []):
                    pad = bits[0] if bits[0] in "xz" else "0"
                    for index, bit in enumerate(reversed(bits.rjust(width, pad))):
                        values[name if width == 1 else f"{name}[{low + index}]"] = bit
    finally:
        if process:
            process.kill()
            process.wait()
        else:
            lines.close()
    if not codes:
        raise run_gate.GateError(f"{wave} has no variable in scope {scope}")
    if now < time:
        raise run_gate.GateError(f"{wave} ends at {now} ps, before {time} ps")
    return values


class Cone:
    """Three-valued evaluation of nets of the module, with some leaves forced."""

    def __init__(self, drivers, aliases, values):
        self.drivers, self.aliases, self.values = drivers, aliases, values
        self.missing = set()

    def value(self, net, forced, memo):
        if net in forced:
            return forced[net]
        if net in memo:
            return memo[net]
        level = tied(net)
        if level is not None:
            result = level
        elif net in self.drivers:
            _, _, used, table, pins = self.drivers[net]
            levels = tuple(self.value(pins[pin], forced, memo) for pin in used)
            result = table[levels]
        elif net in self.aliases:
            result = self.value(self.aliases[net], forced, memo)
        else:
            result = self.values.get(net)
            if result is None:
                self.missing.add(net)
                result = "x"
            elif result == "z":
                result = "x"
        memo[net] = result
        return result

    def leaves(self, net, memo):
        """Leaves of the cone of net that are X, following X inputs only."""
        found, seen, stack = set(), set(), [net]
        while stack:
            net = stack.pop()
            if net in seen:
                continue
            seen.add(net)
            if net in self.drivers:
                _, _, used, _, pins = self.drivers[net]
                stack += [pins[pin] for pin in used if self.value(pins[pin], {}, memo) == "x"]
            elif net in self.aliases:
                stack.append(self.aliases[net])
            elif tied(net) is None:
                found.add(net)
        return found, seen


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--module", required=True, help="module name, without the backslash")
    parser.add_argument("--wave", type=Path, required=True, help="FST or VCD file of make gate")
    parser.add_argument("--scope", required=True,
                        help="scope of an instance of the module in the dump, dot separated")
    parser.add_argument("--edge", type=int,
                        help="core edge of the bench, values are taken 1 ps before it")
    parser.add_argument("--time", type=int, help="time in ps of the values, instead of --edge")
    parser.add_argument("--flops", default=".*", help="regular expression of flop names")
    parser.add_argument("--flow-home", default=None)
    options = parser.parse_args()

    flow_home = options.flow_home or os.environ.get("FLOW_HOME", "")
    cell_dir = Path(flow_home) / "platforms/asap7/verilog/stdcell"
    cells = sorted(cell_dir.glob(run_gate.CELL_GLOB))
    if not cells:
        raise run_gate.GateError(f"no ASAP7 cell models in {cell_dir}")
    models = run_gate.cell_models(cells)
    drivers, flops, aliases = read_module(options.netlist, options.module, models)
    if (options.edge is None) == (options.time is None):
        raise run_gate.GateError("give either --edge or --time")
    time = options.time if options.edge is None else (2 * options.edge - 1) * CLK_HALF - 1
    cone = Cone(drivers, aliases, read_values(options.wave, options.scope, time))
    print(f"{options.module}: {len(drivers)} cell outputs, {len(flops)} flops, values at {time} ps")

    # Flops whose next value is X, and whether every 0 and 1 on the X leaves of the cone agree
    memo = {}
    merges = Counter()
    pessimistic = real = wide = 0
    for name, (cell, pins) in sorted(flops.items()):
        if not re.fullmatch(options.flops, name) or "D" not in pins:
            continue
        if cone.value(pins["D"], {}, memo) != "x":
            continue
        leaves, seen = cone.leaves(pins["D"], memo)
        leaves = sorted(leaves)
        if len(leaves) > MAX_LEAVES:
            wide += 1
            print(f"{name}: D is X, {len(leaves)} X leaves, not resolved")
            continue
        settings = [dict(zip(leaves, levels))
                    for levels in itertools.product("01", repeat=len(leaves))]
        outcomes = {cone.value(pins["D"], forced, {}) for forced in settings}
        if len(outcomes) > 1:
            real += 1
            print(f"{name}: D is X and depends on {', '.join(leaves)}")
            continue

        # The merge cell gives one value for every setting from inputs that do not
        pessimistic += 1
        merge = None
        for net in sorted(seen):
            if net not in drivers:
                continue
            kind, instance, used, _, pins_of = drivers[net]
            if len({cone.value(net, forced, {}) for forced in settings}) != 1:
                continue
            varying = [pin for pin in used
                       if len({cone.value(pins_of[pin], forced, {}) for forced in settings}) > 1]
            if len(varying) >= 2:
                merge = f"{kind} {instance} ({', '.join(varying)} vary)"
                merges[kind] += 1
                break
        print(f"{name}: D is X in simulation and {outcomes.pop()} for every value of "
              f"{', '.join(leaves)}, merged in {merge}")

    print(f"flops with an X next value: {pessimistic} known for every value of their X leaves, "
          f"{real} that depend on them, {wide} with more than {MAX_LEAVES} leaves")
    for kind, count in merges.most_common():
        print(f"  merge cell {kind}: {count}")
    if cone.missing:
        print(f"nets not in the dump, taken as X: {', '.join(sorted(cone.missing)[:10])}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (run_gate.GateError, yosys_netlist.NetlistError) as error:
        print(f"x_cone: {error}")
        sys.exit(1)
