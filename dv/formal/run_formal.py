#!/usr/bin/env python3
"""Run every SymbiYosys proof in dv/formal and print one line per proof.

A proof passes only when sby reports PASS. A failed, undecided, errored or timed-out proof fails
the run, unless dv/formal/known_failures.txt lists it, in which case it is reported as XFAIL.
Proofs listed in dv/formal/long_proofs.txt run only when the filter names them in full.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL_DIR = ROOT / "dv" / "formal"
DONE_LINE = re.compile(r"DONE \((\w+), rc=(\d+)\)")


def read_known_failures(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            text, _, reason = line.partition("#")
            words = text.split()
            if words:
                known[words[0]] = reason.strip()
    return known


def read_long_proofs(path):
    """Name to (time-out in seconds, reason)."""
    long_proofs = {}
    if path.exists():
        for line in path.read_text().splitlines():
            text, _, reason = line.partition("#")
            words = text.split()
            if words:
                long_proofs[words[0]] = (int(words[1]), reason.strip())
    return long_proofs


def describe(sby_file):
    """Method and depth as the .sby file sets them."""
    sections = {}
    current = None
    for line in sby_file.read_text().splitlines():
        match = re.match(r"\[(\w+)\]", line.strip())
        if match:
            current = match.group(1)
            sections[current] = []
        elif current and line.strip():
            sections[current].append(line.strip())
    options = dict(line.split(None, 1) for line in sections.get("options", []) if " " in line)
    mode = options.get("mode", "?")
    engines = " / ".join(sections.get("engines", [])) or "?"
    if mode == "prove" and engines.startswith("smtbmc"):
        depth = f"k-induction, depth {options.get('depth', '20')}"
    elif mode == "prove":
        depth = "unbounded"
    else:
        depth = f"depth {options.get('depth', '20')}"
    return f"{mode}, {engines}, {depth}"


def run_proof(sby_file, out_dir, timeout):
    name = sby_file.stem
    work = out_dir / name
    if work.exists():
        shutil.rmtree(work)
    log = out_dir / f"{name}.log"
    start = time.time()
    try:
        with open(log, "w") as out:
            # sby runs in its own process group, so a time-out also stops the solvers under it
            process = subprocess.Popen(["sby", "-f", "-d", os.path.relpath(work, FORMAL_DIR),
                                        sby_file.name], cwd=FORMAL_DIR, stdout=out,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            try:
                returncode = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGTERM)
                try:
                    process.wait(timeout=30)
                except subprocess.TimeoutExpired:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                return name, "TIMEOUT", f"no result after {timeout} s", time.time() - start, log
    except OSError as error:
        return name, "ERROR", str(error), time.time() - start, log
    statuses = DONE_LINE.findall(log.read_text(errors="replace"))
    if not statuses:
        return name, "ERROR", f"sby gave no result (rc={returncode})", time.time() - start, log
    status = statuses[-1][0]
    if status == "PASS" and returncode != 0:
        status = "ERROR"
    return name, status, f"rc={returncode}", time.time() - start, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--filter", default="*")
    options = parser.parse_args()

    if shutil.which("sby") is None:
        print("FAIL formal: sby is not on PATH")
        return 1
    long_proofs = read_long_proofs(FORMAL_DIR / "long_proofs.txt")
    matched = sorted(path for path in FORMAL_DIR.glob("*.sby") if Path(path.stem).match(options.filter))
    proofs = [path for path in matched if path.stem not in long_proofs or path.stem == options.filter]
    left_out = [path.stem for path in matched if path not in proofs]
    if not proofs:
        print(f"FAIL formal: no proof matches '{options.filter}'")
        return 1
    known = read_known_failures(FORMAL_DIR / "known_failures.txt")
    out_dir = options.out.resolve()
    out_dir.mkdir(parents=True, exist_ok=True)

    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_proof, proof, out_dir,
                               long_proofs.get(proof.stem, (options.timeout, ""))[0])
                   for proof in proofs]
        results = [future.result() for future in futures]

    passed = failed = known_failed = 0
    for (name, status, detail, seconds, log), proof in zip(results, proofs):
        method = describe(proof)
        log = os.path.relpath(log, ROOT)
        if status == "PASS":
            passed += 1
            label = "XPASS" if name in known else "PASS"
            print(f"{label} {name} ({method}, {seconds:.0f} s)")
        elif name in known:
            known_failed += 1
            print(f"XFAIL {name} ({status}, {method}, {known[name]}, {log})")
        else:
            failed += 1
            print(f"FAIL {name} ({status}, {detail}, {method}, {log})")
    for name in left_out:
        seconds, reason = long_proofs[name]
        print(f"NOT RUN {name} (long proof, {reason}, up to {seconds} s, "
              f"run with FORMAL_FILTER={name})")
    print(f"elapsed {time.time() - start:.0f} s, logs in {os.path.relpath(out_dir, ROOT)}")
    print(f"known failures: {known_failed} failed as listed in dv/formal/known_failures.txt")
    print(f"formal: {passed} passed, {failed} failed, {len(left_out)} long proofs not run")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
