#!/usr/bin/env python3
"""Draw, run and prune the deliberate test bugs of dv/mutants/mutants.tsv (see the Makefile)."""

import argparse
import csv
import hashlib
import heapq
import itertools
import os
import random
import re
import resource
import shlex
import shutil
import subprocess
import sys
import tempfile
import threading
import time
from pathlib import Path

from objcache import compile_cached

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
RETIRED = ROOT / "dv/mutants/retired.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.txt"
PROOFS = ROOT / "dv/mutants/proofs"
TEST_MAP = ROOT / "dv/mutants/tests.map"
KNOWN_FAILURES = ROOT / "dv/known_failures.txt"
FIELDS = ["id", "file", "line", "class", "operator", "old", "new", "test"]
TABLE_SIZE = 52
MAX_WAIVERS = 2
UNITS = ["backend", "control", "engine", "ingress", "objects", "regionizer", "vertex"]
HEADER = ("# Deliberate test bugs. Each row is one fault applied to a copy of the tree by\n"
          "# scripts/mutants.py run, never to the product. Drawn by scripts/mutants.py draw.\n")
RETIRED_HEADER = ("# Rows that left dv/mutants/mutants.tsv because their line is gone or the fault\n"
                  "# does not build. Kept so that their ids are never used again.\n")

# Fixed operator list, tried in this order of preference for a drawn line
OPERATORS = [
    ("eq-to-ne", r" == ", " != "),
    ("ne-to-eq", r" != ", " == "),
    ("lt-to-le", r" < ", " <= "),
    ("gt-to-ge", r" > ", " >= "),
    ("ge-to-gt", r" >= ", " > "),
    ("and-to-or", r" && ", " || "),
    ("or-to-and", r" \|\| ", " && "),
    ("bitand-to-bitor", r" & ", " | "),
    ("bitor-to-bitand", r" \| ", " & "),
    ("add-to-sub", r" \+ ", " - "),
    ("sub-to-add", r" - ", " + "),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("drop-not", r"\(!", "("),
]

# Taken only when no line of the drawn modules holds an operator of the fixed list, which is
# the case for the pure XOR trees of the SECDED encoder and the CRC. Earlier draws never reach
# here, so they repeat unchanged.
EXTRA_OPERATORS = [
    ("bitxor-to-bitor", r" \^ ", " | "),
]

CONTROL_WORDS = re.compile(
    r"valid|pulse|state|_en\b|en_|count|req|ack|start|done|we\b|re\b|_we|_re|strobe|seq|"
    r"parity|lock|verdict|error|err|skip|resync|epoch|missing|pending|flip|guard|last|live|"
    r"settle|notice|ready|sel|mask|active|window|remaining|complete|commit|push|pop|case|if \(")
# Reset branches, constant loads and loop headers give faults that only break reset or
# index out of range, so they are left out of the draw. So are the conditions of generate blocks
# that hold only an elaboration check or assertions (g_bad_*, g_*_check), which synthesis drops.
SKIP_LINE = re.compile(
    r"^\s*(//|`|localparam|parameter|typedef|input|output|import|module|endmodule|"
    r"function|endfunction|for\s*\(|assign\s+\w+\s*=\s*'0)|rst_ni|presetn|"
    r"<=\s*(1'b[01]|'0|'1);|\|->|\|=>|\$past|BPF_(ASSERT|COVER)|\$(error|fatal|display)|"
    r"begin\s*:\s*g_(bad_|\w*_check\b)")

# Outcomes. Only killed rows, survivors proved equivalent and waived survivors pass the run.
KILLED = "killed"
EQUIVALENT = "equivalent"
SURVIVED = "survived"
NO_BUILD = "no-build"
LINE_GONE = "line-gone"
ERROR = "error"


def unit_files(unit):
    """A folder under rtl/ gives its files, a module name (bpf_...) its own file."""
    if unit.startswith("bpf_"):
        paths = sorted((ROOT / "rtl").glob(f"*/{unit}.sv"))
        if len(paths) != 1:
            raise SystemExit(f"draw: {len(paths)} files hold module {unit}")
        return paths
    paths = sorted((ROOT / "rtl" / unit).glob("*.sv"))
    if not paths:
        raise SystemExit(f"draw: no files in rtl/{unit}")
    return paths


def candidate_lines(units, operators):
    """Lines of the unit RTL where at least one operator applies."""
    pools = {"control": [], "data": []}
    for unit in units:
        for path in unit_files(unit):
            if path.name.endswith("_pkg.sv"):
                continue
            rel = path.relative_to(ROOT).as_posix()
            # Simulation-only code, such as the reference of an assertion, is not the design
            simulation_only = 0
            for number, text in enumerate(path.read_text().splitlines(), 1):
                directive = text.strip()
                if directive.startswith("`ifndef SYNTHESIS") or (
                        simulation_only and directive.startswith(("`ifdef", "`ifndef"))):
                    simulation_only += 1
                elif simulation_only and directive.startswith("`endif"):
                    simulation_only -= 1
                code = text.split("//", 1)[0]
                if simulation_only or not code.strip() or SKIP_LINE.search(text):
                    continue
                if not any(re.search(pattern, code) for _, pattern, _ in operators):
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                pools[kind].append((rel, number, text.strip()))
    return pools


def shuf(lines, count, seed):
    """Draw with shuf from a random source made from the seed, so the draw can be repeated."""
    if count <= 0 or not lines:
        return []
    with tempfile.NamedTemporaryFile() as source, tempfile.NamedTemporaryFile("w") as listing:
        block = hashlib.sha256(seed.encode()).digest()
        for _ in range(4096):
            source.write(block)
            block = hashlib.sha256(block).digest()
        source.flush()
        listing.write("\n".join(lines) + "\n")
        listing.flush()
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}",
                              listing.name], check=True, capture_output=True, text=True)
    return out.stdout.split()


def read_rows(path):
    if not path.exists():
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t"))


def write_rows(path, header, fields, rows):
    with open(path, "w", newline="") as handle:
        handle.write(header)
        writer = csv.DictWriter(handle, fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_waivers():
    """Waived survivors, one id then "# reason" a line."""
    waivers = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            ident, _, reason = line.partition("#")
            if ident.strip():
                waivers[ident.strip()] = reason.strip()
    return waivers


def read_known_failures():
    if not KNOWN_FAILURES.exists():
        return set()
    return {line.split("#", 1)[0].split()[0] for line in KNOWN_FAILURES.read_text().splitlines()
            if line.split("#", 1)[0].split()}


def test_for(rel):
    for line in TEST_MAP.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) == 2 and rel.startswith(words[0]):
            return words[1]
    raise SystemExit(f"no test mapped for {rel} in {TEST_MAP.relative_to(ROOT)}")


def next_number(rows):
    numbers = [int(row["id"][1:]) for row in rows if re.fullmatch(r"M\d+", row["id"])]
    return max(numbers, default=0) + 1


def mutate(row, tree):
    """Apply one row to the file under tree. Returns an empty string or why the line is gone."""
    target = tree / row["file"]
    if not target.exists():
        return f"{row['file']} does not exist"
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it, so it is gone only when no single line holds its text
        places = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return f"{len(places)} lines of {row['file']} hold the old text"
        index = places[0]
    if row["new"] == row["old"]:
        return "the new text is the old text"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return ""


def draw(options):
    """Append rows until the table holds TABLE_SIZE, half of them on control lines, or with
    --rows that many rows more, half of them on control lines where the modules allow."""
    rows = read_rows(TABLE)
    retired = read_rows(RETIRED)
    taken = {(row["file"], row["old"]) for row in rows + retired}
    operators = OPERATORS
    pools = candidate_lines(options.units, operators)
    if not any(pools.values()):
        operators = OPERATORS + EXTRA_OPERATORS
        pools = candidate_lines(options.units, operators)
    first = next_number(rows + retired)
    # The first draw keeps its original seed, later top-ups take the next id into theirs
    seed = options.seed if first == 1 else f"{options.seed}-M{first:02d}"
    picker = random.Random(seed)
    free = {kind: [f"{rel}:{number}" for rel, number, text in pools[kind]
                   if (rel, text) not in taken] for kind in ("control", "data")}
    if options.rows:
        wanted = {"control": options.rows // 2, "data": options.rows - options.rows // 2}
        # A module with lines of one class only, such as the SECDED decoder, would give no row
        # at all, so the class that runs short hands its rest to the other
        for kind, other in (("control", "data"), ("data", "control")):
            short = wanted[kind] - len(free[kind])
            if short > 0:
                wanted[kind] -= short
                wanted[other] += short
    else:
        # Each class takes what it lacks of half the table, control first, and never more than
        # the table lacks in all. The one-row draws leave the classes uneven, which would
        # otherwise overfill the table.
        missing = max(0, TABLE_SIZE - len(rows))
        lacking = {kind: max(0, TABLE_SIZE // 2 - sum(1 for row in rows if row["class"] == kind))
                   for kind in ("control", "data")}
        wanted = {"control": min(lacking["control"], missing)}
        wanted["data"] = min(lacking["data"], missing - wanted["control"])
    new_rows = []
    for kind in ("control", "data"):
        for place in shuf(free[kind], wanted[kind], f"{seed}-{kind}"):
            rel, number = place.rsplit(":", 1)
            text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
            code = text.split("//", 1)[0]
            usable = [op for op in operators if re.search(op[1], code)]
            name, pattern, replacement = picker.choice(usable)
            match = re.search(pattern, code)
            new_text = text[:match.start()] + replacement + text[match.end():]
            new_rows.append({"id": "", "file": rel, "line": number, "class": kind,
                             "operator": name, "old": text.strip(), "new": new_text.strip(),
                             "test": test_for(rel)})
    for offset, row in enumerate(new_rows):
        row["id"] = f"M{first + offset:02d}"
    write_rows(TABLE, HEADER, FIELDS, rows + new_rows)
    print(f"drew {len(new_rows)} mutants into {TABLE.relative_to(ROOT)}")
    return 0


def make_test(tree, test, build_dir, timeout, objects):
    """Run one test through make on a tree. Returns (outcome line of the test, whole output)."""
    # Verilator's makefile puts OBJCACHE in front of every compile
    compiler = " ".join(shlex.quote(word) for word in (
        sys.executable, str(Path(__file__).resolve()), "compile", str(objects)))
    try:
        result = subprocess.run(
            ["make", "-C", str(tree), "--no-print-directory", "test", f"TEST_FILTER={test}",
             f"BUILD_DIR={build_dir}", "JOBS=1"],
            capture_output=True, text=True, timeout=timeout, stdin=subprocess.DEVNULL,
            env=dict(os.environ, OBJCACHE=compiler))
    except subprocess.TimeoutExpired as expired:
        out = expired.stdout or ""
        if isinstance(out, bytes):
            out = out.decode(errors="replace")
        return None, out + f"\nmutants: make test stopped after {timeout} s\n"
    out = result.stdout + result.stderr + f"\nmake exit code {result.returncode}\n"
    lines = re.findall(rf"^(PASS|FAIL|XFAIL|XPASS) {re.escape(test)}\b(.*)$", out, re.M)
    if len(lines) != 1 or not re.search(r"^test: \d+ passed, \d+ failed$", out, re.M):
        return None, out
    status, detail = lines[0]
    if (status == "PASS") != (result.returncode == 0):
        return None, out
    return (status, detail.strip()), out


def classify(verdict, tree):
    """Outcome of a mutated test from its runner line and its simulation log."""
    if verdict is None:
        return ERROR, "no single result line for the test"
    status, detail = verdict
    if status == "PASS":
        return SURVIVED, ""
    if status != "FAIL":
        return ERROR, f"{status} {detail}"
    if "build failed" in detail:
        return NO_BUILD, detail
    if "timeout after" in detail:
        return ERROR, f"wall-clock time-out {detail}"
    # The testbench must have said so itself: a FAIL line, a failed assertion or $fatal (the
    # cycle watchdogs among them), or an end without its PASS line. A simulator that dies on
    # a signal without any of these is no kill.
    log = re.search(r", (\S+\.log)\)$", detail)
    text = (tree / log.group(1)).read_text(errors="replace") if log and (
        tree / log.group(1)).exists() else ""
    if re.search(r"^(FAIL\b|.*%(Error|Fatal))", text, re.M):
        return KILLED, detail
    if "no PASS line" in detail:
        return KILLED, detail
    return ERROR, detail


def prove(row, copy, work, timeout):
    """Run the row's eqy proofs between the tree and its mutated copy. Empty when all pass."""
    proofs = sorted((PROOFS / row["id"]).glob("*.eqy"))
    if not proofs:
        return "no proof"
    place = work / "proofs" / row["id"]
    if place.exists():
        shutil.rmtree(place)
    place.mkdir(parents=True)
    (place / "gold").symlink_to(ROOT / "rtl")
    (place / "gate").symlink_to(copy / "rtl")
    # Sources of the proof itself, such as a black box of an unchanged child
    (place / "proof").symlink_to(PROOFS / row["id"])
    for proof in proofs:
        try:
            result = subprocess.run(["eqy", "-f", "-j", "2", "-d", proof.stem, str(proof)],
                                    cwd=place, capture_output=True, text=True, timeout=timeout,
                                    stdin=subprocess.DEVNULL)
        except subprocess.TimeoutExpired:
            return f"eqy {proof.name} stopped after {timeout} s"
        except OSError as error:
            return f"eqy {proof.name} cannot start: {error}"
        (work / f"{row['id']}-{proof.stem}.eqy.log").write_text(result.stdout + result.stderr)
        if result.returncode != 0 or not re.search(r"DONE \(PASS", result.stdout):
            return f"eqy {proof.name} did not pass (exit code {result.returncode})"
    return ""


def run_one(row, work, timeout, objects):
    copy = work / "trees" / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    gone = mutate(row, copy)
    if gone:
        shutil.rmtree(copy)
        return LINE_GONE, gone
    verdict, out = make_test(copy, row["test"], copy / "build", timeout, objects)
    (work / f"{row['id']}.log").write_text(out)
    outcome, detail = classify(verdict, copy)
    if outcome == SURVIVED and (PROOFS / row["id"]).is_dir():
        failed = prove(row, copy, work, timeout)
        outcome, detail = (EQUIVALENT, "proved with eqy") if not failed else (SURVIVED, failed)
    if outcome != ERROR:
        shutil.rmtree(copy)
    return outcome, detail


def baseline(test, work, timeout, objects):
    """The row's test must pass on the tree as it is, or no outcome of its rows means anything."""
    # Baselines run side by side, and two tests can share one build, so each has its own folder
    verdict, out = make_test(ROOT, test, work / "baseline" / test, timeout, objects)
    (work / f"baseline-{test}.log").write_text(out)
    if verdict is None or verdict[0] != "PASS":
        return f"test {test} does not pass without a fault (see baseline-{test}.log)"
    return ""


def schedule(jobs, tasks):
    """Run tasks on jobs threads, the heaviest first and equal weights in order. A task is
    (weight, function), and its function gets a submit(weight, function) to add more tasks."""
    queue = []
    order = itertools.count()
    ready = threading.Condition()
    busy = 0

    def submit(weight, function):
        with ready:
            heapq.heappush(queue, (-weight, next(order), function))
            ready.notify()

    def worker():
        nonlocal busy
        while True:
            with ready:
                ready.wait_for(lambda: queue or busy == 0)
                if not queue:
                    ready.notify_all()
                    return
                _, _, function = heapq.heappop(queue)
                busy += 1
            try:
                function(submit)
            except Exception as error:
                # The task's rows stay without a result and count as errors
                print(f"mutants: {error!r}", flush=True)
            finally:
                with ready:
                    busy -= 1
                    ready.notify_all()

    for weight, function in tasks:
        heapq.heappush(queue, (-weight, next(order), function))
    threads = [threading.Thread(target=worker) for _ in range(max(jobs, 1))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()


def run(options):
    rows = read_rows(TABLE)
    problems = []
    idents = [row["id"] for row in rows]
    problems += [f"id {ident} used twice" for ident in sorted(set(idents))
                 if idents.count(ident) > 1]
    problems += [f"{row['id']}: line {row['line']} is not a number" for row in rows
                 if not row["line"].isdigit()]
    waivers = read_waivers()
    if len(waivers) > MAX_WAIVERS:
        problems.append(f"{len(waivers)} waivers in {WAIVERS.relative_to(ROOT)}, "
                        f"at most {MAX_WAIVERS} are allowed")
    problems += [f"waiver {ident} has no reason" for ident, reason in waivers.items()
                 if not reason]
    problems += [f"waiver {ident} names no row of the table" for ident in waivers
                 if ident not in idents]
    if options.only:
        rows = [row for row in rows if row["id"] in options.only or
                any(row["file"].startswith(f"rtl/{unit}/") for unit in options.only)]
    if not rows:
        problems.append("no rows selected")
    for problem in problems:
        print(f"mutants: {problem}")
    if problems:
        return 1

    work = (ROOT / options.out).resolve()
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    start = time.time()
    known = read_known_failures()
    objects = work / "objects"
    results = {}
    waits = {}

    def check_baseline(test, submit):
        began = time.time()
        broken = baseline(test, work, options.timeout, objects)
        for row in rows:
            if row["test"] != test:
                continue
            if broken:
                results[row["id"]] = (ERROR, broken)
            else:
                # Longest first by the unmutated run, and a row with a proof ahead of all
                # others, because its eqy run follows the test
                weight = time.time() - began
                if (PROOFS / row["id"]).is_dir():
                    weight += options.timeout
                submit(weight, lambda _, row=row: run_row(row))

    def run_row(row):
        try:
            results[row["id"]] = run_one(row, work, options.timeout, objects)
        except OSError as error:
            results[row["id"]] = (ERROR, f"cannot run: {error}")

    # A test's rows wait for its baseline, which also leaves its objects for them to copy
    for row in rows:
        if row["test"] in known:
            results[row["id"]] = (ERROR, f"test {row['test']} is a known failure")
        else:
            waits[row["test"]] = waits.get(row["test"], 0) + 1
    tests = sorted(waits, key=lambda test: (-waits[test], test))
    schedule(options.jobs, [(float("inf"), lambda submit, test=test: check_baseline(
        test, submit)) for test in tests])
    for row in rows:
        results.setdefault(row["id"], (ERROR, "not run"))

    # Report, and keep the outcomes for prune
    counts = {}
    report = []
    for row in rows:
        outcome, detail = results[row["id"]]
        if outcome == SURVIVED and row["id"] in waivers:
            outcome, detail = "waived", waivers[row["id"]]
        if outcome in (NO_BUILD, LINE_GONE):
            detail += ", the row leaves the table with scripts/mutants.py prune"
        counts[outcome] = counts.get(outcome, 0) + 1
        report.append({"id": row["id"], "outcome": outcome, "test": row["test"],
                       "detail": detail})
        print(f"{row['id']} {outcome} {row['test']} {detail}".rstrip())
    write_rows(work / "results.tsv", "", ["id", "outcome", "test", "detail"], report)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"elapsed {time.time() - start:.0f} s, CPU {usage.ru_utime + usage.ru_stime:.0f} s "
          f"(user+sys), logs in {work.relative_to(ROOT)}")
    log = objects / "log"
    copies = log.read_text().split() if log.exists() else []
    print(f"compiles: {copies.count('copied')} copied from an identical earlier compile, "
          f"{copies.count('compiled')} compiled")
    passed = sum(counts.get(outcome, 0) for outcome in (KILLED, EQUIVALENT, "waived"))
    print("mutants: " + ", ".join(f"{counts.get(outcome, 0)} {outcome}" for outcome in (
        KILLED, EQUIVALENT, "waived", SURVIVED, NO_BUILD, LINE_GONE, ERROR)))
    print(f"mutants: {passed} passed, {len(rows) - passed} failed")
    return 0 if passed == len(rows) else 1


def prune(options):
    """Move rows whose line is gone, or whose fault did not build in the last run, out of the table."""
    rows = read_rows(TABLE)
    outcomes = {row["id"]: row for row in read_rows((ROOT / options.out) / "results.tsv")}
    keep, leave = [], []
    for row in rows:
        with tempfile.TemporaryDirectory() as scratch:
            target = Path(scratch) / row["file"]
            target.parent.mkdir(parents=True)
            if (ROOT / row["file"]).exists():
                shutil.copy(ROOT / row["file"], target)
            gone = mutate(row, Path(scratch))
        if gone:
            leave.append(dict(row, reason=f"{LINE_GONE}: {gone}"))
        elif outcomes.get(row["id"], {}).get("outcome") == NO_BUILD:
            leave.append(dict(row, reason=f"{NO_BUILD}: {outcomes[row['id']]['detail']}"))
        else:
            keep.append(row)
    if leave:
        write_rows(TABLE, HEADER, FIELDS, keep)
        write_rows(RETIRED, RETIRED_HEADER, FIELDS + ["reason"], read_rows(RETIRED) + leave)
    for row in leave:
        print(f"{row['id']} leaves the table, {row['reason']}")
    print(f"prune: {len(leave)} rows left the table, {len(keep)} remain, "
          f"draw adds {max(0, TABLE_SIZE - len(keep))}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    drawer = sub.add_parser("draw")
    drawer.add_argument("--seed", default="butuan-pf")
    drawer.add_argument("--rows", type=int, default=0)
    drawer.add_argument("units", nargs="*", default=UNITS)
    runner = sub.add_parser("run")
    runner.add_argument("--out", default="build/mutants")
    runner.add_argument("--jobs", type=int, default=3)
    runner.add_argument("--timeout", type=int, default=3600)
    runner.add_argument("only", nargs="*")
    pruner = sub.add_parser("prune")
    pruner.add_argument("--out", default="build/mutants")
    compiler = sub.add_parser("compile")
    compiler.add_argument("store")
    compiler.add_argument("words", nargs=argparse.REMAINDER)
    options = parser.parse_args()
    if options.command == "compile":
        # Every mutant builds from its own copy of the tree
        return compile_cached(options.store, options.words, pch=True, by_name=True)
    return {"draw": draw, "run": run, "prune": prune}[options.command](options)


if __name__ == "__main__":
    sys.exit(main())
