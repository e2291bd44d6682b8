#!/usr/bin/env python3
"""Gate-level check of a bpf_top netlist (see the gate block of the Makefile)."""

import argparse
import fcntl
import itertools
import os
import random
import re
import resource
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import yosys_netlist  # noqa: E402

BENCH = ROOT / "dv/gate/bpf_gate_tb.sv"
BENCH_TOP = "bpf_gate_tb"
CELL_GLOB = "asap7sc7p5t_*_RVT_*.v"
REGFILE_DIR = ROOT / "dv/unit/common/regfile"
REGFILE_MODELS = ["bpf_regfile_model_pkg.sv", "bpf_regfile_model.sv", "fakeregfile_32x46.sv",
                  "fakeregfile_64x64.sv", "fakeregfile_128x64.sv"]
SIMULATORS = ("icarus", "verilator")
OUT_LINKS = 3
OBJECTS_LINK = 2
CORE_FIELDS = 12

# Verilator ignores the specify blocks of the cell models, and the lint and style warnings are
# about the netlist's coding. Every other warning stops the build, among them a module defined
# twice, which Verilator would otherwise resolve by taking one of the two. A netlist gives tens of
# megabytes of C++ per compile job unless it is split into many groups.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-SPECIFYIGN", "-Wno-lint", "-Wno-style", "-Wno-UNOPTFLAT",
    "--output-split", "20000", "--output-split-cfuncs", "2000", "--output-groups", "32",
]

PRIMITIVE_LINE = re.compile(r"^\s*primitive\s+([A-Za-z_][\w$]*)")


class GateError(Exception):
    pass


def test_plusargs(name):
    """Plusargs of a test of dv/tb/tests.txt, so the replay runs exactly that test."""
    for line in (ROOT / "dv/tb/tests.txt").read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) >= 3 and words[0] == "test" and words[1] == name:
            if words[2] != "tb_small":
                raise GateError(f"test {name} runs on {words[2]}, the gate bench takes the small build")
            return words[3:]
    raise GateError(f"test {name} is not in dv/tb/tests.txt")


def group_memory(group):
    """Resident memory in bytes of every process in a process group."""
    total = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as stat:
                fields = stat.read().rsplit(")", 1)[1].split()
        except (OSError, IndexError):
            continue
        if int(fields[2]) == group:
            total += int(fields[21]) * os.sysconf("SC_PAGE_SIZE")
    return total


def run(command, log_path, timeout, memory_gb=None, address_limit=False):
    """Run a command in a process group of its own, its output time-stamped into a log. The group
    is killed at the time-out, or when its resident memory passes memory_gb. Returns the exit
    code ("timeout" or "memory" after a kill), the wall time in seconds and the peak resident
    memory of the group in GB."""
    def limit():
        if memory_gb and address_limit:
            size = int(memory_gb * 2**30)
            resource.setrlimit(resource.RLIMIT_AS, (size, size))

    start = time.time()
    with open(log_path, "w") as log:
        log.write("$ " + shlex.join(str(part) for part in command) + "\n")
        log.flush()
        process = subprocess.Popen([str(part) for part in command], cwd=ROOT,
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, text=True, errors="replace",
                                   preexec_fn=limit, start_new_session=True)

        def copy():
            for text in process.stdout:
                log.write(f"[{time.time() - start:8.1f}] {text}")
                log.flush()

        reader = threading.Thread(target=copy)
        reader.start()

        # Watch time and memory while the output is copied
        peak = 0
        killed = None
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            peak = max(peak, group_memory(process.pid))
            if not killed and timeout and time.time() - start > timeout:
                killed = "timeout"
            elif not killed and memory_gb and peak > memory_gb * 2**30:
                killed = "memory"
            if killed:
                os.killpg(process.pid, signal.SIGKILL)
            time.sleep(1)
        process.returncode = os.waitstatus_to_exitcode(status)
        reader.join()
        wall = time.time() - start
        peak = max(peak, usage.ru_maxrss * 1024)
        if killed:
            log.write(f"[{wall:8.1f}] killed: {killed}, {peak / 2**30:.2f} GB resident\n")
    return killed or process.returncode, wall, peak / 2**30


def result_of(log_path, check):
    """PASS only with a PASS line for the check and no FAIL or simulator error. The macro models
    report an unknown enable or address as an error."""
    text = Path(log_path).read_text(errors="replace")
    failures = re.findall(r"^\[[ \d.]+\] ((?:FAIL|ERROR:|%Error|%Fatal|killed:).*)$", text,
                          re.MULTILINE)
    passed = re.search(rf"^\[[ \d.]+\] PASS {check}$", text, re.MULTILINE)
    summary = re.findall(r"^\[[ \d.]+\] ((?:reset check|replay): .*)$", text, re.MULTILINE)
    return passed is not None and not failures, failures, summary


def expected_words(core):
    """Clocks of core.txt and the valid words it expects on each output link, counted as the bench
    counts its compared words (data checked and the model's valid high). The output fields hold
    the highest link first. A line without every output link stops the run, so that a dump of an
    older format is not replayed with a link left out."""
    clocks = 0
    words = [0] * OUT_LINKS
    for number, line in enumerate(core.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#"):
            continue
        fields = line.split()
        shape = (len(fields) == CORE_FIELDS and len(fields[8]) == (3 * OUT_LINKS + 3) // 4
                 and len(fields[9]) == OUT_LINKS and len(fields[10]) == OUT_LINKS
                 and len(fields[11]) == 16 * OUT_LINKS)
        if not shape:
            raise GateError(f"{core} line {number} does not hold {OUT_LINKS} output links")
        checks = int(fields[8], 16)
        clocks += 1
        for link in range(OUT_LINKS):
            if fields[9][OUT_LINKS - 1 - link] == "1" and checks >> (3 * link + 2) & 1:
                words[link] += 1
    return clocks, words


def compared_words(summary):
    """Output words and objects link words from the bench's replay line, None without one."""
    for line in summary:
        found = re.match(r"replay: \d+ clocks, \d+ APB edges, (\d+) output words "
                         r"\((\d+) on the objects link\)", line)
        if found:
            return int(found.group(1)), int(found.group(2))
    return None


def result_of_verilator(log_path, test):
    text = Path(log_path).read_text(errors="replace")
    failed = re.search(r"^\[[ \d.]+\] (FAIL\b|.*%(Error|Fatal))", text, re.MULTILINE)
    passed = re.search(rf"^\[[ \d.]+\] PASS {test}$", text, re.MULTILINE)
    return passed is not None and failed is None, [], []


def scan_netlist(netlist, reserved):
    """Modules, cells and lines with an X constant of the netlist. A module that the cell models,
    the macro models or the bench define as well fails, because a simulator would take one of the
    two, and so does an instance of a module that nothing defines."""
    modules = set()
    submodules = set()
    cells = 0
    unknown_constants = 0
    for item in yosys_netlist.read(netlist):
        if isinstance(item, yosys_netlist.Module):
            modules.add(item.name)
        elif isinstance(item, yosys_netlist.Instance):
            if item.cell in reserved:
                cells += 1
            else:
                submodules.add(item.cell)
        unknown_constants += sum(yosys_netlist.has_unknown(line) for line in item.lines)
    if "bpf_top" not in modules:
        raise GateError(f"{netlist} defines no module bpf_top")
    clashes = sorted(modules & reserved)
    if clashes:
        raise GateError(f"the netlist defines {', '.join(clashes[:10])}, which the models or the "
                        "bench define as well")
    missing = sorted(submodules - modules)
    if missing:
        raise GateError(f"the netlist instantiates {', '.join(missing[:10])}, which nothing defines")
    return len(modules), cells, unknown_constants


def cells_of(models):
    return [path for path in models if path.match(CELL_GLOB)]


def defined_names(paths):
    names = set()
    for path in paths:
        for line in path.read_text(errors="replace").splitlines():
            found = yosys_netlist.MODULE.match(line) or PRIMITIVE_LINE.match(line)
            if found:
                names.add(found.group(1))
    return names


def cell_models(cells):
    """Gates of every cell model, from the function part of its Verilog. A combinational cell gets
    an expression per output composed of its and, or, not and buf gates, so that X passes through
    exactly as through the gates. Any other cell keeps its list of gates and primitives, with the
    pins delayed for the timing checks read as the pins themselves."""
    models = {}
    primitives = set(sequential_primitives(cells))
    for path in cells:
        text = path.read_text(errors="replace")
        for found in re.finditer(r"^module\s+(\w+)\s*\(.*?\);(.*?)^endmodule", text, re.S | re.M):
            name, body = found.group(1), found.group(2)
            if "// Function" not in body:
                continue
            head, function = body.split("// Function", 1)
            function = function.split("// Timing", 1)[0]
            pins = {kind: [pin.strip() for group in re.findall(rf"^\s*{kind}\s+([^;]+);", head, re.M)
                           for pin in group.split(",")] for kind in ("input", "output")}
            gates = []
            for line in function.splitlines():
                line = line.strip()
                if not line or line.startswith("wire "):
                    continue
                gate = re.fullmatch(r"(\w+)\s*\((.*)\);", line)
                if not gate:
                    raise GateError(f"{path}: cannot read {line} in {name}")
                terminals = [re.sub(r"^delayed_", "", term.strip())
                             for term in gate.group(2).split(",")]
                gates.append((gate.group(1), terminals))
            if not gates:
                continue
            if all(kind in ("and", "or", "not", "buf") for kind, _ in gates) \
                    and "notifier" not in head:
                driver = {terminals[0]: (kind, terminals[1:]) for kind, terminals in gates}

                def expression(net):
                    if net in pins["input"]:
                        return "{" + net + "}"
                    if net in ("1'b0", "1'b1"):
                        return net
                    kind, terms = driver[net]
                    parts = [expression(term) for term in terms]
                    if kind == "not":
                        return f"~{parts[0]}"
                    if kind == "buf":
                        return parts[0]
                    return "(" + (" & " if kind == "and" else " | ").join(parts) + ")"

                models[name] = {"outputs": {pin: expression(pin) for pin in pins["output"]},
                                "tables": {pin: truth_table(driver, pins["input"], pin)
                                           for pin in pins["output"]}}
            else:
                stateful = {kind for kind, _ in gates if kind in primitives}
                models[name] = {"gates": gates, "pins": pins["input"] + pins["output"],
                                "output_pins": pins["output"], "stateful": stateful}
    return models


def truth_table(driver, inputs, output):
    """Inputs that an output depends on and its value for every 0, 1 and X on them, from the
    cell's and, or, not and buf gates, so that the table passes X exactly as the gates do."""
    def support(net):
        if net in inputs:
            return {net}
        if net in ("1'b0", "1'b1"):
            return set()
        return set().union(*(support(term) for term in driver[net][1]))

    def value(net, levels):
        if net in levels:
            return levels[net]
        if net in ("1'b0", "1'b1"):
            return net[-1]
        kind, terms = driver[net]
        parts = [value(term, levels) for term in terms]
        if kind == "not":
            return {"0": "1", "1": "0"}.get(parts[0], "x")
        if kind == "buf":
            return parts[0]
        dominant = "0" if kind == "and" else "1"
        if dominant in parts:
            return dominant
        return "x" if "x" in parts else {"0": "1", "1": "0"}[dominant]

    used = [pin for pin in inputs if pin in support(output)]
    rows = [(levels, value(output, dict(zip(used, levels))))
            for levels in itertools.product("01x", repeat=len(used))]
    return used, rows


def table_primitives(models):
    """A user-defined primitive per output of every combinational cell, named after both."""
    text = []
    for cell, model in sorted(models.items()):
        for output, (used, rows) in sorted(model.get("tables", {}).items()):
            if not used:
                continue
            ports = ", ".join(["y", *used])
            text.append(f"primitive {cell}__{output} ({ports});\n  output y;\n")
            text.append(f"  input {', '.join(used)};\n  table\n")
            text += [f"    {' '.join(levels)} : {level} ;\n" for levels, level in rows]
            text.append("  endtable\nendprimitive\n\n")
    return "".join(text)


def sequential_primitives(cells):
    """Text of every user-defined primitive of the cell models that holds state, by name."""
    found = {}
    for path in cells:
        text = path.read_text(errors="replace")
        for primitive in re.finditer(r"^primitive\s+(\w+)\s*\(.*?^endprimitive", text,
                                     re.S | re.M):
            if re.search(r"^\s*reg\s+\w+\s*;", primitive.group(0), re.M):
                found.setdefault(primitive.group(1), primitive.group(0))
    return found


def start_primitives(cells):
    """Copies of the stateful primitives that start at 0 (name_start0) or 1 (name_start1), with
    the tables of the models."""
    copies = []
    for name, text in sequential_primitives(cells).items():
        output = re.search(r"^\s*reg\s+(\w+)\s*;", text, re.M).group(1)
        for value in (0, 1):
            copy = re.sub(rf"^primitive\s+{name}\b", f"primitive {name}_start{value}", text,
                          flags=re.M)
            copy = re.sub(r"^(\s*)table\b", rf"\1initial {output} = 1'b{value};\n\1table",
                          copy, count=1, flags=re.M)
            copies.append(copy)
    return "\n\n".join(copies) + "\n"


def expand_netlist(netlist, models, target, start=None, tables=False):
    """Write the netlist again with every cell as the gates of its model: a combinational cell
    as one continuous assignment per output, or with tables as one table primitive per output
    (see table_primitives), any other cell as its gates and primitives. A buffer from a
    primitive's output to an output pin is left out. Icarus
    gives every module instance a scope of its own, which takes more memory than the gates. The
    never-driven notifier of the timing checks becomes a constant X, and the attribute lines go.
    With a random generator as start, every stateful primitive becomes a copy that starts at 0
    or 1 (see start_primitives)."""
    cells = 0
    with open(target, "w") as text:
        for item in yosys_netlist.read(netlist):
            if isinstance(item, yosys_netlist.Attribute):
                continue
            if not isinstance(item, yosys_netlist.Instance) or item.cell not in models:
                text.writelines(item.lines)
                continue

            # An escaped name ends at white space, so every operand gets one before its bracket
            model, pins, name = models[item.cell], item.pins, item.name
            cells += 1
            cell_kind = item.cell
            if "outputs" in model:
                for output, value in model["outputs"].items():
                    if not pins.get(output):
                        continue
                    if not all(pins.get(pin) for pin in re.findall(r"\{(\w+)\}", value)):
                        raise GateError(f"{netlist}:{item.number}: {name} has an open input")
                    if tables and model["tables"][output][0]:
                        used = model["tables"][output][0]
                        terms = ", ".join(f"{pins[pin]} " for pin in [output, *used])
                        text.write(f"  {cell_kind}__{output} ({terms});\n")
                        continue
                    value = re.sub(r"\{(\w+)\}", lambda pin: f"({pins[pin.group(1)]} )", value)
                    text.write(f"  assign {pins[output]} = {value};\n")
                continue
            local = "\\" + name + "/"
            internal = set()

            # A buffer from an internal wire to an output pin goes, and the wire becomes the pin
            alias = {}
            skipped = set()
            for index, (kind, terms) in enumerate(model["gates"]):
                if (kind == "buf" and terms[0] in model["output_pins"] and pins.get(terms[0])
                        and terms[1] not in model["pins"] and not terms[1].startswith("1'b")
                        and terms[1] not in alias):
                    alias[terms[1]] = terms[0]
                    skipped.add(index)

            def net(term):
                if term == "notifier":
                    return "1'bx"
                term = alias.get(term, term)
                if term in model["pins"] and pins.get(term):
                    return pins[term] + " "
                if term.startswith("1'b"):
                    return term
                internal.add(local + term + " ")
                return local + term + " "

            lines = []
            for index, (kind, terms) in enumerate(model["gates"]):
                if index in skipped:
                    continue
                if start is not None and kind in model["stateful"]:
                    kind = f"{kind}_start{start.getrandbits(1)}"
                lines.append(f"  {kind} ({', '.join(net(term) for term in terms)});\n")
            if internal:
                text.write(f"  wire {', '.join(sorted(internal))};\n")
            text.writelines(lines)
    return cells


def split_lines(netlist, target):
    """Write the netlist again with every long line broken after its commas. Verilator reads at
    most 40,000 tokens on a line, and a wide port's concatenation can hold more."""
    count = 0
    with open(netlist, errors="replace") as source, open(target, "w") as text:
        for line in source:
            if len(line) > 10000:
                line = line.replace(", ", ",\n")
                count += 1
            text.write(line)
    return count


def derive(netlist, target, models, step, report, write):
    """Make a copy of the netlist with write(), unless the one there is newer than the netlist,
    the models and the scripts that write it and was made from the same netlist."""
    stamp = target.with_suffix(".source")
    inputs = [*models, netlist, Path(__file__).resolve(), Path(yosys_netlist.__file__).resolve()]
    if (target.is_file() and stamp.is_file() and stamp.read_text() == str(netlist)
            and target.stat().st_mtime > max(path.stat().st_mtime for path in inputs)):
        report.append(f"{step}: reused {target}")
        return
    stamp.unlink(missing_ok=True)
    start = time.time()
    done = write()
    stamp.write_text(str(netlist))
    report.append(f"{step}: {done}, {time.time() - start:.0f} s")


def wave_module(scopes, first_clock):
    """Module that dumps the given scopes of the netlist into the file of the +wave plusarg, from
    core clock first_clock on. A scope is a path below the netlist top with / between instances
    and an optional depth in front (2:u_vertex_finder), 0 (every level) by default."""
    lines = ["module bpf_gate_wave;", "  reg [8*512-1:0] file;", "  initial begin",
             '    if ($value$plusargs("wave=%s", file)) begin', "      $dumpfile(file);"]
    for scope in scopes:
        depth, _, path = scope.rpartition(":")
        if depth and not depth.isdigit():
            raise GateError(f"cannot read the wave scope {scope}")
        parts = []
        for name in path.split("/"):
            if not name:
                raise GateError(f"cannot read the wave scope {scope}")
            parts.append(yosys_netlist.escape(name))
        lines.append(f"      $dumpvars({depth or 0}, bpf_gate_tb.u_dut.{'.'.join(parts)});")
    lines += ["      if (bpf_gate_tb.core_edges < FIRST) begin", "        $dumpoff;",
              "        wait (bpf_gate_tb.core_edges >= FIRST);", "        $dumpon;", "      end",
              "    end", "  end", "endmodule", ""]
    return "\n".join(lines).replace("FIRST", str(first_clock))


def compile_bench(bench, sources, stamp_text, out, options, report):
    """Compile the bench with the netlist, unless the compiled bench is newer than every source
    and was made from the same netlist and options. Returns the command that runs it."""
    if bench == "verilator":
        target = out / "verilator" / "gate_sim"
    else:
        target = out / f"{bench}.vvp"
    stamp = target.with_suffix(".netlist")
    fresh = (target.is_file() and stamp.is_file() and stamp.read_text() == stamp_text
             and target.stat().st_mtime > max(path.stat().st_mtime for path in sources))
    if fresh:
        report.append(f"compile {bench}: reused {target}")
    else:
        target.unlink(missing_ok=True)
        stamp.unlink(missing_ok=True)
        if bench == "verilator":
            command = ["verilator", *VERILATOR_FLAGS, "-j", options.jobs, "--Mdir",
                       target.parent, "-o", target.name, "--top-module", BENCH_TOP, *sources]
        else:
            tops = ["-s", BENCH_TOP]
            if options.wave:
                tops += ["-s", "bpf_gate_wave"]
            command = ["iverilog", "-g2012", *tops, "-o", target, *sources]
        log = out / f"compile_{bench}.log"

        # Other large jobs on the machine can hold the lock, so waiting for it is timed
        with open(options.lock or os.devnull, "a") as lock:
            waited = time.time()
            if options.lock:
                fcntl.flock(lock, fcntl.LOCK_EX)
                report.append(f"compile {bench}: waited {time.time() - waited:.0f} s for "
                              f"{options.lock}")
            code, wall, memory = run(command, log, options.timeout, options.memory_gb,
                                     address_limit=bench != "verilator")
        report.append(f"compile {bench}: exit {code}, {wall:.0f} s, {memory:.2f} GB")
        if code != 0 or not target.is_file():
            print("\n".join(report))
            raise GateError(f"{bench} compile failed, see {log}")
        stamp.write_text(stamp_text)
    if bench == "verilator":
        return [target, "+verilator+rand+reset+2", f"+verilator+seed+{options.seed}"]
    return ["vvp", "-n", target]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", ""))
    parser.add_argument("--checks", default="reset,replay")
    parser.add_argument("--simulator", default="icarus", choices=SIMULATORS,
                        help="simulator of the replay, the reset check always runs in Icarus")
    parser.add_argument("--jobs", default="4", help="C++ compile jobs of the Verilator build")
    parser.add_argument("--seed", type=int, default=1, help="seed of a random start")
    parser.add_argument("--start", default="x", choices=("x", "random"),
                        help="start of the flops in the Icarus replay")
    parser.add_argument("--test", default="tb_ties")
    parser.add_argument("--sim", type=Path, help="Verilator binary of the small top-level build")
    parser.add_argument("--dump-from", type=Path,
                        help="replay the core.txt and apb.txt of this folder instead of dumping "
                        "them from the test")
    parser.add_argument("--horizon", type=int, default=1024)
    parser.add_argument("--clocks", type=int, default=-1)
    parser.add_argument("--timeout", type=int, default=2700)
    parser.add_argument("--memory-gb", type=float, default=12.0)
    parser.add_argument("--ram-zero", action="store_true",
                        help="start the macro words of the replay at zero instead of X")
    parser.add_argument("--expand", nargs="?", const="assign", choices=("assign", "table"),
                        help="give Icarus every cell as the gates of its model, a combinational "
                        "cell as an assignment or as a table primitive")
    parser.add_argument("--wave", default="",
                        help="scopes below the netlist top that Icarus dumps, space separated")
    parser.add_argument("--wave-from", type=int, default=0,
                        help="core clock from which the scopes are dumped")
    parser.add_argument("--lock", help="file locked with flock while a bench compiles")
    options = parser.parse_args()
    options.wave = options.wave.split()

    out = options.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    checks = [check for check in options.checks.split(",") if check]
    report = []
    ok = True

    # Inputs that must be present
    netlist = options.netlist.resolve()
    if not netlist.is_file():
        raise GateError(f"no netlist at {options.netlist}")
    if not options.flow_home:
        raise GateError("FLOW_HOME is not set, the ASAP7 cell models are not found")
    cell_dir = Path(options.flow_home) / "platforms/asap7/verilog/stdcell"
    cells = sorted(cell_dir.glob(CELL_GLOB))
    if len(cells) < 5 or not (cell_dir / "empty.v").is_file():
        raise GateError(f"ASAP7 RVT cell models or empty.v missing in {cell_dir}")
    for check in checks:
        if check not in ("reset", "replay"):
            raise GateError(f"unknown check {check}")
    if not checks:
        raise GateError("no check selected")

    # The reset check needs X, which only Icarus has. The Icarus replay starts from X as well,
    # or with GATE_START=random from random flops, and the Verilator replay from random values.
    bench_of = {}
    for check in checks:
        if check == "replay" and options.simulator == "verilator":
            bench_of[check] = "verilator"
        elif check == "replay" and options.start == "random":
            bench_of[check] = "icarus_start"
        else:
            bench_of[check] = "icarus"
    if "icarus_start" in bench_of.values() and not options.expand:
        raise GateError("a random start in Icarus needs the expanded netlist (GATE_EXPAND=1)")

    models = [BENCH, *(REGFILE_DIR / name for name in REGFILE_MODELS), *cells,
              cell_dir / "empty.v"]
    if options.wave:
        if options.simulator == "verilator" and checks == ["replay"]:
            raise GateError("GATE_WAVE dumps from Icarus, and this run has no Icarus bench")
        wave = out / "wave.v"
        text = wave_module(options.wave, options.wave_from)
        if not wave.is_file() or wave.read_text() != text:
            wave.write_text(text)
    start = time.time()
    modules, instances, unknown_constants = scan_netlist(netlist, defined_names(models))
    report.append(f"netlist: {netlist}, {modules} modules, {instances} cells and macros, "
                  f"{unknown_constants} lines with an X constant, scanned in "
                  f"{time.time() - start:.0f} s")

    # Replay files from the Verilator run of the test, expected values from the model
    dump = out / "dump"
    expected = None
    if "replay" in checks and options.dump_from:
        dump = options.dump_from.resolve()
        report.append(f"dump: replaying {dump}")
    elif "replay" in checks:
        if options.sim is None or not options.sim.is_file():
            raise GateError(f"no Verilator binary at {options.sim}")
        dump.mkdir(exist_ok=True)
        for name in ("core.txt", "apb.txt"):
            (dump / name).unlink(missing_ok=True)
        command = [options.sim.resolve(), "+verilator+rand+reset+2", *test_plusargs(options.test)]
        if not any(arg.startswith("+verilator+seed+") for arg in command[2:]):
            command.append("+verilator+seed+1")
        command.append(f"+gate_dump={dump}")
        code, wall, _ = run(command, out / "dump.log", 600)
        passed, failures, _ = result_of_verilator(out / "dump.log", options.test)
        report.append(f"dump {options.test}: exit {code}, {wall:.0f} s, "
                      f"{'PASS' if passed else 'FAIL'}")
        if code != 0 or not passed:
            raise GateError(f"Verilator run of {options.test} failed, see {out / 'dump.log'}")
    if "replay" in checks:
        for name in ("core.txt", "apb.txt"):
            if not (dump / name).is_file() or (dump / name).stat().st_size == 0:
                raise GateError(f"no {name} in {dump}")
        clocks, words = expected_words(dump / "core.txt")
        expected = (sum(words), words[OBJECTS_LINK])
        report.append(f"core.txt: {clocks} clocks, valid words expected on links 0 to "
                      f"{OUT_LINKS - 1}: {', '.join(map(str, words))}, link {OBJECTS_LINK} "
                      "being the objects link")

    # Netlist copies, written again when the netlist changes. Icarus can take the cells as their
    # gates, and Verilator takes the wide port connections over many lines. Verilator keeps the
    # cell instances, because a unit netlist with its flops written as primitives read back wrong
    # data in Verilator.
    gates = cell_models(cells_of(models)) if options.expand else {}
    tables = options.expand == "table"
    kind = "tables" if tables else "expanded"
    helpers = []
    if tables:
        helpers = [out / "table_primitives.v"]
        text = table_primitives(gates)
        if not helpers[0].is_file() or helpers[0].read_text() != text:
            helpers[0].write_text(text)
    runners = {}
    for bench in sorted(set(bench_of.values())):
        if bench == "verilator":
            copy = out / "netlist_lines.v"
            derive(netlist, copy, models, "split", report,
                   lambda: f"{split_lines(netlist, copy)} long lines split")
            sources = [*models, copy]
        elif not options.expand:
            sources = [*models, netlist]
        elif bench == "icarus":
            copy = out / f"netlist_{kind}.v"
            derive(netlist, copy, models, "expand", report,
                   lambda: f"{expand_netlist(netlist, gates, copy, tables=tables)} cells as gates")
            sources = [*models, *helpers, copy]
        else:
            copy = out / f"netlist_{kind}_start{options.seed}.v"
            derive(netlist, copy, models, "expand with random flops", report,
                   lambda: f"{expand_netlist(netlist, gates, copy, random.Random(options.seed), tables)} "
                   f"cells as gates, seed {options.seed}")
            starts = out / "start_primitives.v"
            text = start_primitives(cells_of(models))
            if not starts.is_file() or starts.read_text() != text:
                starts.write_text(text)
            sources = [*models, *helpers, starts, copy]
        if options.wave and bench != "verilator":
            sources.append(wave)
        stamp_text = f"{netlist} {bench} expand={options.expand} wave={' '.join(options.wave)}"
        if bench == "icarus_start":
            stamp_text += f" seed={options.seed}"
        runners[bench] = compile_bench(bench, sources, stamp_text, out, options, report)

    # Checks
    for check in checks:
        bench = bench_of[check]
        command = [*runners[bench], f"+check={check}", f"+horizon={options.horizon}",
                   "+progress=256"]
        if options.wave and bench != "verilator":
            command[len(runners[bench]):0] = ["-fst", f"+wave={out / f'wave_{check}.fst'}"]
        if check == "replay":
            command += [f"+dump={dump}", f"+clocks={options.clocks}"]
        # The macro model draws random words when given neither plusarg
        if check == "replay" and options.ram_zero:
            command.append("+regfile_zero")
        elif bench != "icarus_start":
            command.append("+regfile_x")
        log = out / f"{check}.log"
        code, wall, memory = run(command, log, options.timeout, options.memory_gb,
                                 address_limit=bench != "verilator")
        passed, failures, summary = result_of(log, check)

        # A whole replay must have compared every valid word of core.txt
        if check == "replay" and options.clocks < 0:
            compared = compared_words(summary)
            if compared != expected:
                failures.append(f"FAIL replay compared {compared} output and objects link words, "
                                f"core.txt expects {expected}")
                passed = False
        passed = passed and code == 0
        ok = ok and passed
        report.append(f"{check} ({bench}): {'PASS' if passed else 'FAIL'}, exit {code}, "
                      f"{wall:.0f} s, {memory:.2f} GB")
        report += [f"  {line}" for line in summary + failures[:10]]

    (out / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 0 if ok else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (GateError, yosys_netlist.NetlistError) as error:
        print(f"gate: {error}")
        sys.exit(1)
