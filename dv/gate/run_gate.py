#!/usr/bin/env python3
"""Gate-level check of a bpf_top netlist in Icarus (see the gate block of the Makefile)."""

import argparse
import os
import re
import resource
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
CELL_GLOB = "asap7sc7p5t_*_RVT_*.v"
REGFILE_MODELS = ["bpf_regfile_model_pkg.sv", "bpf_regfile_model.sv", "fakeregfile_32x46.sv",
                  "fakeregfile_64x64.sv", "fakeregfile_128x64.sv"]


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


def run(command, log_path, timeout, memory_gb=None):
    """Run a command with its output time-stamped into a log. Returns exit code, wall time in
    seconds and peak memory in GB."""
    def limit():
        if memory_gb:
            size = int(memory_gb * 2**30)
            resource.setrlimit(resource.RLIMIT_AS, (size, size))

    start = time.time()
    with open(log_path, "w") as log:
        log.write("$ " + shlex.join(str(part) for part in command) + "\n")
        log.flush()
        process = subprocess.Popen([str(part) for part in command], cwd=ROOT,
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                   errors="replace", preexec_fn=limit)
        timed_out = False
        for text in process.stdout:
            elapsed = time.time() - start
            log.write(f"[{elapsed:8.1f}] {text}")
            log.flush()
            if timeout and elapsed > timeout:
                timed_out = True
                process.kill()
                break
        _, status, usage = os.wait4(process.pid, 0)
    wall = time.time() - start
    if timed_out:
        code = "timeout"
    else:
        code = os.waitstatus_to_exitcode(status)
    return code, wall, usage.ru_maxrss / 2**20


def result_of(log_path, check):
    """PASS only with a PASS line for the check and no FAIL or ERROR line. The macro models
    report an unknown enable or address as an ERROR."""
    text = Path(log_path).read_text(errors="replace")
    failures = re.findall(r"^\[[ \d.]+\] ((?:FAIL|ERROR:) .*)$", text, re.MULTILINE)
    passed = re.search(rf"^\[[ \d.]+\] PASS {check}$", text, re.MULTILINE)
    summary = re.findall(r"^\[[ \d.]+\] ((?:reset check|replay): .*)$", text, re.MULTILINE)
    return passed is not None and not failures, failures, summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", ""))
    parser.add_argument("--checks", default="reset,replay")
    parser.add_argument("--test", default="tb_ties")
    parser.add_argument("--sim", type=Path, help="Verilator binary of the small top-level build")
    parser.add_argument("--horizon", type=int, default=1024)
    parser.add_argument("--clocks", type=int, default=-1)
    parser.add_argument("--timeout", type=int, default=2700)
    parser.add_argument("--memory-gb", type=float, default=12.0)
    parser.add_argument("--ram-zero", action="store_true",
                        help="start the macro words of the replay at zero instead of X")
    options = parser.parse_args()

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

    # Replay files from the Verilator run of the test, expected values from the model
    dump = out / "dump"
    if "replay" in checks:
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
        for name in ("core.txt", "apb.txt"):
            if not (dump / name).is_file() or (dump / name).stat().st_size == 0:
                raise GateError(f"the Verilator run wrote no {name}")

    # Compile, unless the compiled bench is newer than every source and of the same netlist
    vvp = out / "gate.vvp"
    sources = [ROOT / "dv/gate/bpf_gate_tb.sv",
               *(ROOT / "dv/unit/common/regfile" / name for name in REGFILE_MODELS),
               *cells, cell_dir / "empty.v", netlist]
    stamp = out / "gate.netlist"
    fresh = (vvp.is_file() and stamp.is_file() and stamp.read_text() == str(netlist)
             and vvp.stat().st_mtime > max(path.stat().st_mtime for path in sources))
    if fresh:
        report.append(f"compile: reused {vvp}")
    else:
        vvp.unlink(missing_ok=True)
        stamp.unlink(missing_ok=True)
        command = ["iverilog", "-g2012", "-s", "bpf_gate_tb", "-o", vvp, *sources]
        code, wall, memory = run(command, out / "compile.log", options.timeout,
                                 options.memory_gb)
        report.append(f"compile: exit {code}, {wall:.0f} s, {memory:.2f} GB")
        if code != 0 or not vvp.is_file():
            print("\n".join(report))
            raise GateError(f"iverilog failed, see {out / 'compile.log'}")
        stamp.write_text(str(netlist))

    # Checks
    for check in checks:
        command = ["vvp", "-n", vvp, f"+check={check}", f"+horizon={options.horizon}",
                   "+progress=256"]
        if check == "replay":
            command += [f"+dump={dump}", f"+clocks={options.clocks}"]
        command.append("+regfile_zero" if check == "replay" and options.ram_zero else "+regfile_x")
        log = out / f"{check}.log"
        code, wall, memory = run(command, log, options.timeout, options.memory_gb)
        passed, failures, summary = result_of(log, check)
        passed = passed and code == 0
        ok = ok and passed
        report.append(f"{check}: {'PASS' if passed else 'FAIL'}, exit {code}, {wall:.0f} s, "
                      f"{memory:.2f} GB")
        report += [f"  {line}" for line in summary + failures[:10]]

    (out / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 0 if ok else 1


def result_of_verilator(log_path, test):
    text = Path(log_path).read_text(errors="replace")
    failed = re.search(r"^\[[ \d.]+\] (FAIL\b|.*%(Error|Fatal))", text, re.MULTILINE)
    passed = re.search(rf"^\[[ \d.]+\] PASS {test}$", text, re.MULTILINE)
    return passed is not None and failed is None, [], []


if __name__ == "__main__":
    try:
        sys.exit(main())
    except GateError as error:
        print(f"gate: {error}")
        sys.exit(1)
