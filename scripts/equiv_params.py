#!/usr/bin/env python3
"""Equivalence of modules between two RTL trees at their default parameters, one build at a time."""

import argparse
import io
import json
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import tarfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

INCDIRS = ["rtl/common", "rtl"]
MACROS = "syn/regfile_macros.v"
BUILDS = {"small": ("rtl/bpf_small.f", 0), "large": ("rtl/bpf_large.f", 1)}
FF_TYPES = {
    "$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe", "$sdffce",
    "$dffsr", "$dffsre", "$ff",
}
REGISTER_SELECTION = " ".join(f"t:{kind}" for kind in sorted(FF_TYPES))
MODULE_RE = re.compile(r"^(\s*)module\s+(\w+)", re.M)
# The build parameter, BUILD, was once a flag LARGE with the same values for the two builds
BUILD_RE = re.compile(r"\bparameter\s+(?:bit|logic|int(?:\s+unsigned)?)?\s*(BUILD|LARGE)\b")

# Each side is read with every module but the one under test as a black box, then every
# black-box instance is turned into ports of the top. An instance's outputs become inputs
# shared by both sides and its inputs become outputs that are compared.
SIDE_SCRIPT = """\
{macros}
read_slang -D SYNTHESIS {incdirs} --top {module} {override} -f {filelist}
proc
opt_clean
memory_collect
memory_map
opt_clean
write_json {json}
select -set boxes {module}/c:* {module}/t:$* %d
expose -evert @boxes
async2sync
opt_clean
delete =A:blackbox
rename {module} {side}
write_rtlil {rtlil}
"""

# Parameters of black-box instances as the gate side's modules give them by default
PROBE_SCRIPT = """\
{macros}
read_slang -D SYNTHESIS {incdirs} --top bpf_equiv_probe -f {filelist} bpf_equiv_probe.sv
write_json {json}
"""

# equiv_make pairs wires of equal name, so register state is first matched by name. opt_merge
# then shares every cell whose type and inputs agree on both sides, which matches the rest of the
# state by structure where its inputs allow, and leaves short cones for equiv_simple.
NAMED_SCRIPT = """\
read_rtlil {gold}
read_rtlil {gate}
equiv_make gold gate equiv
hierarchy -top equiv
tee -q -o {registers_before} select -count {registers}
opt_merge
tee -q -o {registers_after} select -count {registers}
equiv_simple -undef
tee -o {status} equiv_status
"""

# Registers whose names differ and that feed themselves are not shared by opt_merge. equiv_struct
# pairs them from the outputs backwards, and equiv_induct proves what is left. A wrong guess only
# leaves an equivalence unproven.
STRUCTURE_SCRIPT = """\
read_rtlil {gold}
read_rtlil {gate}
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells
opt_merge
equiv_simple -undef
equiv_induct -undef -seq 4
tee -o {status} equiv_status
"""


class Tree:
    """One side of the comparison: a directory, a revision of this repository or clone@rev."""

    def __init__(self, spec, place):
        self.spec = spec
        self.place = place
        if place.exists():
            shutil.rmtree(place)
        place.mkdir(parents=True)
        if "@" in spec:
            clone, revision = spec.rsplit("@", 1)
            self._archive(Path(clone), revision)
        elif Path(spec).is_dir() and (Path(spec) / "rtl").is_dir():
            self.label = f"directory {Path(spec).resolve()}"
            shutil.copytree(Path(spec) / "rtl", place / "rtl")
            if (Path(spec) / MACROS).exists():
                (place / "syn").mkdir()
                shutil.copy(Path(spec) / MACROS, place / MACROS)
        else:
            self._archive(ROOT, spec)

    def _archive(self, clone, revision):
        commit = subprocess.run(["git", "-C", str(clone), "rev-parse", "--verify",
                                 f"{revision}^{{commit}}"], capture_output=True, text=True)
        if commit.returncode != 0:
            raise SystemExit(f"equiv_params: no commit {revision} in {clone}")
        self.commit = commit.stdout.strip()
        self.label = f"{clone.resolve()} {self.commit[:10]}"
        archive = subprocess.run(["git", "-C", str(clone), "archive", self.commit, "rtl", MACROS],
                                 capture_output=True, check=True)
        with tarfile.open(fileobj=io.BytesIO(archive.stdout)) as tar:
            tar.extractall(self.place, filter="data")

    def sources(self):
        return {path.relative_to(self.place).as_posix(): path.read_bytes()
                for path in sorted((self.place / "rtl").rglob("*")) if path.is_file()}

    def modules(self):
        """Module name to the file that holds it."""
        found = {}
        for path in sorted((self.place / "rtl").rglob("*.sv")):
            for match in MODULE_RE.finditer(path.read_text()):
                found[match.group(2)] = path
        return found


def changed_modules(gold, gate):
    old, new = gold.sources(), gate.sources()
    files = sorted(name for name in set(old) | set(new) if old.get(name) != new.get(name))
    modules = []
    for tree in (gold, gate):
        for module, path in tree.modules().items():
            if path.relative_to(tree.place).as_posix() in files and module not in modules:
                modules.append(module)
    return files, modules


def boxed_copy(tree, module, place):
    """Copy of the tree's RTL with every module but one marked as a black box."""
    if place.exists():
        shutil.rmtree(place)
    shutil.copytree(tree.place, place)
    for path in (place / "rtl").rglob("*.sv"):
        text = path.read_text()
        boxed = MODULE_RE.sub(
            lambda match: match.group(0) if match.group(2) == module else
            f"{match.group(1)}(* blackbox *)\n{match.group(0).lstrip(chr(10))}", text)
        path.write_text(boxed)


def run_limited(command, cwd, log, memory_gb, deadline):
    """Run a command under an address-space limit. Returns (exit code or None on time-out,
    seconds, peak resident MB)."""
    limit = int(memory_gb * 1024 ** 3)

    def limit_memory():
        os.setsid()
        resource.setrlimit(resource.RLIMIT_AS, (limit, limit))

    start = time.monotonic()
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, preexec_fn=limit_memory)
        code = None
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                break
            time.sleep(0.2)
    process.returncode = code
    return code, time.monotonic() - start, usage.ru_maxrss / 1024


def build_parameter(tree, module):
    """Name of the module's build parameter, or an empty string."""
    path = tree.modules().get(module)
    if path is None:
        return ""
    text = path.read_text()
    header = text[text.find(f"module {module}"):]
    found = BUILD_RE.search(header[:header.find(");")])
    return found.group(1) if found else ""


def parameter_value(value):
    """Yosys writes integer parameters as strings of bits."""
    text = str(value)
    return str(int(text, 2)) if re.fullmatch(r"[01]+", text) else text


def read_side(side_json, module):
    """Ports, black-box instances and register bits of one side before the instances are cut."""
    design = json.loads(Path(side_json).read_text())
    top = design["modules"][module]
    names = {}
    for name, net in top["netnames"].items():
        if net.get("hide_name"):
            continue
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int):
                names.setdefault(bit, []).append(f"{name}[{index}]" if len(net["bits"]) > 1
                                                 else name)
    boxes = {}
    registers = set()
    unnamed = 0
    for cell_name, cell in top["cells"].items():
        if not cell["type"].startswith("$"):
            widths = {port: len(bits) for port, bits in cell["connections"].items()}
            parameters = {("BUILD" if key == "LARGE" else key): str(value)
                          for key, value in cell.get("parameters", {}).items()}
            boxes[cell_name] = (cell["type"], parameters, widths)
        elif cell["type"] in FF_TYPES:
            for bit in cell["connections"]["Q"]:
                if isinstance(bit, int) and bit in names:
                    registers.add(min(names[bit]))
                else:
                    unnamed += 1
    ports = {name: (port["direction"], len(port["bits"])) for name, port in top["ports"].items()}
    return ports, boxes, registers, unnamed


def declared_parameters(tree, module):
    """Parameters of a module's header that an instance may set, localparams left out."""
    path = tree.modules().get(module)
    if path is None:
        return set()
    text = path.read_text()
    header = text[text.find(f"module {module}"):]
    header = header[:header.find(");")]
    return set(re.findall(r"\bparameter\b[^=;]*?(\w+)\s*=", header))


def probe_defaults(tree, build, gold_boxes, gate_boxes, out, result, memory_gb, deadline):
    """Parameters each gate instance takes when given only the values of its gold instance.
    A parameter new on the gate side must have this value, or the parent sets it on purpose."""
    wanted = [name for name in sorted(gate_boxes) if name in gold_boxes
              and set(gate_boxes[name][1]) - set(gold_boxes[name][1])]
    if not wanted:
        return {}, ""
    lines = ["module bpf_equiv_probe;"]
    for index, name in enumerate(wanted):
        kind = gate_boxes[name][0]
        settable = declared_parameters(tree, kind)
        given = [f".{key}({len(value)}'b{value})" for key, value in
                 sorted(gold_boxes[name][1].items())
                 if key in settable and re.fullmatch(r"[01]+", value)]
        lines.append(f"  {kind} #({', '.join(given)}) u_probe_{index} ();")
    lines.append("endmodule")
    place = out / "gate_tree"
    (place / "bpf_equiv_probe.sv").write_text("\n".join(lines) + "\n")
    script = PROBE_SCRIPT.format(
        macros=f"read_verilog -lib {MACROS}" if (place / MACROS).exists() else "",
        incdirs=" ".join(f"-I {folder}" for folder in INCDIRS), filelist=BUILDS[build][0],
        json=(out / "probe.json").resolve())
    failed = yosys(script, "probe", out, result, memory_gb, deadline, cwd=place)
    if failed:
        return {}, failed
    cells = json.loads((out / "probe.json").read_text())["modules"]["bpf_equiv_probe"]["cells"]
    return {name: {key: str(value) for key, value in cells[f"u_probe_{index}"].get(
        "parameters", {}).items()} for index, name in enumerate(wanted)}, ""


def compare_interfaces(gold, gate, defaults):
    """Ports and black-box instances must agree, because the proof does not see inside an
    instance and its parameters."""
    problems = []
    gold_ports, gold_boxes = gold[0], gold[1]
    gate_ports, gate_boxes = gate[0], gate[1]
    for name in sorted(set(gold_ports) | set(gate_ports)):
        if gold_ports.get(name) != gate_ports.get(name):
            problems.append(
                f"port {name}: gold {gold_ports.get(name)}, gate {gate_ports.get(name)}")
    for name in sorted(set(gold_boxes) | set(gate_boxes)):
        old, new = gold_boxes.get(name), gate_boxes.get(name)
        if old is None or new is None:
            problems.append(f"instance {name}: only in {'gate' if old is None else 'gold'}")
            continue
        if old[0] != new[0]:
            problems.append(f"instance {name}: module {old[0]} against {new[0]}")
        for key in sorted(set(old[1]) | set(new[1])):
            if key not in old[1] and new[1][key] == defaults.get(name, {}).get(key):
                continue
            if parameter_value(old[1].get(key)) != parameter_value(new[1].get(key)):
                problems.append(f"instance {name}: parameter {key} gold "
                                f"{parameter_value(old[1].get(key))}, gate "
                                f"{parameter_value(new[1].get(key))}" + (
                                    f" (default {parameter_value(defaults[name][key])})"
                                    if key in defaults.get(name, {}) else ""))
        for port in sorted(set(old[2]) | set(new[2])):
            if old[2].get(port) != new[2].get(port):
                problems.append(f"instance {name}: port {port} width gold {old[2].get(port)}, "
                                f"gate {new[2].get(port)}")
    return problems


def read_status(path):
    """Counts of an equiv_status report and the names of its unproven bits."""
    if not Path(path).exists():
        return None
    text = Path(path).read_text()
    found = re.search(r"Found (\d+) \$equiv cells", text)
    if not found:
        return None
    proven = re.search(r"Of those cells (\d+) are proven and (\d+) are unproven", text)
    cells = int(found.group(1))
    unproven = int(proven.group(2)) if proven else 0
    names = re.findall(r"Unproven \$equiv \S+: \\?(\S+?)_gold(?: \[(\d+)\])?", text)
    return {"cells": cells, "unproven": unproven, "names": names}


def read_count(path):
    found = re.search(r"(\d+) objects", Path(path).read_text()) if Path(path).exists() else None
    return int(found.group(1)) if found else None


def grouped_names(names):
    """Unproven bits gathered by signal, with the widest bit seen."""
    grouped = {}
    for name, _ in names:
        grouped[name] = grouped.get(name, 0) + 1
    return grouped


def yosys(script, name, out, result, memory_gb, deadline, cwd=None):
    """Run one Yosys script of a proof, adding its time and memory to the result. Returns an
    error text or an empty string."""
    (out / f"{name}.ys").write_text(script)
    code, seconds, peak = run_limited(["yosys", "-q", "-l", str((out / f"{name}.log").resolve()),
                                       "-s", str((out / f"{name}.ys").resolve())],
                                      cwd or out, out / f"{name}.out", memory_gb, deadline)
    result["seconds"] += seconds
    result["peak_mb"] = max(result["peak_mb"], peak)
    if code is None:
        return f"{name} stopped at the time limit"
    if code != 0:
        return f"{name} failed with exit code {code} (see {name}.log)"
    return ""


def prove(gold, gate, module, build, out, memory_gb, timeout):
    out.mkdir(parents=True, exist_ok=True)
    filelist, large = BUILDS[build]
    deadline = time.monotonic() + timeout
    result = {"module": module, "build": build, "seconds": 0.0, "peak_mb": 0.0}

    # Both sides, children as black boxes
    overrides = {}
    for side, tree in (("gold", gold), ("gate", gate)):
        if module not in tree.modules():
            result.update(verdict="different", detail=f"no module {module} in {side}")
            return result
        place = out / f"{side}_tree"
        boxed_copy(tree, module, place)
        name = build_parameter(tree, module)
        overrides[side] = f"-G {name}={large}" if name else ""
        script = SIDE_SCRIPT.format(
            macros=f"read_verilog -lib {MACROS}" if (place / MACROS).exists() else "",
            incdirs=" ".join(f"-I {folder}" for folder in INCDIRS), module=module,
            override=overrides[side], filelist=filelist, json=(out / f"{side}.json").resolve(),
            side=side, rtlil=(out / f"{side}.il").resolve())
        failed = yosys(script, side, out, result, memory_gb, deadline, cwd=place)
        if failed:
            result.update(verdict="error", detail=failed)
            return result
    if bool(overrides["gold"]) != bool(overrides["gate"]):
        result.update(verdict="different", detail="the build is a parameter on one side only")
        return result
    result["large_parameter"] = bool(overrides["gold"])

    # Ports, instances and register names
    gold_view = read_side(out / "gold.json", module)
    gate_view = read_side(out / "gate.json", module)
    gold_registers, gate_registers = gold_view[2], gate_view[2]
    result["registers"] = {
        "gold_bits": len(gold_registers) + gold_view[3],
        "gate_bits": len(gate_registers) + gate_view[3],
        "by_name": len(gold_registers & gate_registers),
        "gold_only": sorted(gold_registers - gate_registers),
        "gate_only": sorted(gate_registers - gold_registers),
        "unnamed": gold_view[3] + gate_view[3],
    }
    result["instances"] = len(gold_view[1])
    defaults, failed = probe_defaults(gate, build, gold_view[1], gate_view[1], out, result,
                                      memory_gb, deadline)
    if failed:
        result.update(verdict="error", detail=failed)
        return result
    result["new_parameters"] = {name: sorted(set(gate_view[1][name][1]) - set(
        gold_view[1][name][1])) for name in defaults}
    problems = compare_interfaces(gold_view, gate_view, defaults)
    if problems:
        (out / "interface.txt").write_text("\n".join(problems) + "\n")
        result.update(verdict="different", detail="; ".join(problems[:5]) + (
            f"; {len(problems) - 5} more in interface.txt" if len(problems) > 5 else ""))
        return result

    # Proof with state matched by name
    files = {name: (out / f"{name}.txt").resolve() for name in (
        "status_named", "status_structure", "registers_before", "registers_after")}
    for path in files.values():
        path.unlink(missing_ok=True)
    paths = {"gold": (out / "gold.il").resolve(), "gate": (out / "gate.il").resolve()}
    script = NAMED_SCRIPT.format(registers=REGISTER_SELECTION, status=files["status_named"],
                                 registers_before=files["registers_before"],
                                 registers_after=files["registers_after"], **paths)
    failed = yosys(script, "named", out, result, memory_gb, deadline)
    named = read_status(files["status_named"])
    if failed or named is None:
        result.update(verdict="error", detail=failed or "no equiv_status report (see named.log)")
        return result
    before, after = read_count(files["registers_before"]), read_count(files["registers_after"])
    result["register_cells"] = {"before_merge": before, "after_merge": after}
    result["equivalences"] = named["cells"]
    if named["cells"] == 0:
        result.update(verdict="error", detail="no signal was paired, nothing was compared")
        return result
    registers = result["registers"]
    unpaired = len(registers["gold_only"]) + len(registers["gate_only"]) + registers["unnamed"]
    if named["unproven"] == 0:
        state = "the rest by structure (opt_merge)" if unpaired else "all of it"
        result.update(verdict="equivalent", detail=f"{named['cells']} equivalences proven, "
                      f"state paired by name, {state}")
        return result

    # Names that differ leave state unpaired, which the structural proof may still pair
    if unpaired:
        script = STRUCTURE_SCRIPT.format(status=files["status_structure"], **paths)
        failed = yosys(script, "structure", out, result, memory_gb, deadline)
        structure = read_status(files["status_structure"])
        if not failed and structure and structure["cells"] and structure["unproven"] == 0:
            result.update(verdict="equivalent", detail=f"{structure['cells']} equivalences "
                          "proven, state paired by name and by structure (equiv_struct, "
                          "equiv_induct)")
            return result

    grouped = grouped_names(named["names"])
    (out / "unproven.txt").write_text(
        "".join(f"{name} {bits}\n" for name, bits in sorted(grouped.items())))
    listed = ", ".join(f"{name} ({bits} bits)" for name, bits in sorted(grouped.items())[:8])
    more = ", more in unproven.txt" if len(grouped) > 8 else ""
    result.update(verdict="different", detail=f"{named['unproven']} of {named['cells']} "
                  f"equivalences unproven: {listed}{more}")
    return result


def describe(result):
    text = f"{result['module']} {result['build']}: {result['verdict']}, {result['detail']}"
    registers = result.get("registers")
    if registers:
        text += (f"; registers {registers['gold_bits']} bits (gold), {registers['gate_bits']} "
                 f"(gate), {registers['by_name']} paired by name")
        for side in ("gold", "gate"):
            unpaired = registers[f"{side}_only"]
            if unpaired:
                text += f", {len(unpaired)} {side} bits not (" + ", ".join(unpaired[:3]) + (
                    ", ..." if len(unpaired) > 3 else "") + ")"
        if registers["unnamed"]:
            text += f", {registers['unnamed']} bits without a name"
        cells = result.get("register_cells")
        if cells and cells["before_merge"] is not None:
            text += (f", {cells['before_merge']} register cells of both sides shared down to "
                     f"{cells['after_merge']}")
    return text + f"; {result['seconds']:.1f} s, peak {result['peak_mb']:.0f} MB"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--gold", default="HEAD",
                        help="revision of this repository, clone@revision or a directory with rtl/")
    parser.add_argument("--gate", required=True, help="as --gold")
    parser.add_argument("--module", action="append",
                        help="module to prove (repeatable), by default every module whose file "
                             "differs")
    parser.add_argument("--build", action="append", choices=sorted(BUILDS),
                        help="build (repeatable), by default small then large")
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--memory-gb", type=float, default=4.0)
    parser.add_argument("--timeout", type=float, default=3600.0,
                        help="seconds for each module and build")
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    gold = Tree(args.gold, args.out / "trees" / "gold")
    gate = Tree(args.gate, args.out / "trees" / "gate")
    files, modules = changed_modules(gold, gate)
    print(f"gold: {gold.label}")
    print(f"gate: {gate.label}")
    print("changed files: " + (", ".join(files) if files else "none"))
    module_files = {path.relative_to(tree.place).as_posix()
                    for tree in (gold, gate) for path in tree.modules().values()}
    shared = [name for name in files if name not in module_files]
    if shared:
        print(f"note: {', '.join(shared)} differ and reach modules not proved here")
    left = [module for module in modules if args.module and module not in args.module]
    if left:
        print(f"note: {', '.join(left)} changed and are not proved here")
    modules = args.module or modules
    if not modules:
        print("no module to prove")
        return 0

    results = []
    for module in modules:
        for build in args.build or ["small", "large"]:
            result = prove(gold, gate, module, build, args.out / f"{module}-{build}",
                           args.memory_gb, args.timeout)
            results.append(result)
            print(describe(result), flush=True)
    (args.out / "summary.json").write_text(json.dumps(
        {"gold": gold.label, "gate": gate.label, "files": files, "results": results}, indent=2))
    return 0 if all(result["verdict"] == "equivalent" for result in results) else 1


if __name__ == "__main__":
    sys.exit(main())
