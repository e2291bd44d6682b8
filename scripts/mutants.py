#!/usr/bin/env python3
"""Draw the mutant table once, and run each mutant on a copy of the tree against its test."""

import argparse
import concurrent.futures
import csv
import hashlib
import random
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
TEST_MAP = ROOT / "dv/mutants/tests.map"
FIELDS = ["id", "file", "line", "class", "operator", "old", "new", "test"]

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

CONTROL_WORDS = re.compile(
    r"valid|pulse|state|_en\b|en_|count|req|ack|start|done|we\b|re\b|_we|_re|strobe|seq|"
    r"parity|lock|verdict|error|err|skip|resync|epoch|missing|pending|flip|guard|last|live|"
    r"settle|notice|ready|sel|mask|active|window|remaining|complete|commit|push|pop|case|if \(")
# Reset branches, constant loads and loop headers give faults that only break reset or
# index out of range, so they are left out of the draw
SKIP_LINE = re.compile(
    r"^\s*(//|`|localparam|parameter|typedef|input|output|import|module|endmodule|"
    r"function|endfunction|for\s*\(|assign\s+\w+\s*=\s*'0)|rst_ni|presetn|"
    r"<=\s*(1'b[01]|'0|'1);|\|->|\|=>|\$past|BPF_(ASSERT|COVER)|\$(error|fatal|display)")


def candidate_lines(units):
    """Lines of the unit RTL where at least one operator applies."""
    pools = {"control": [], "data": []}
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_pkg.sv"):
                continue
            rel = path.relative_to(ROOT).as_posix()
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.split("//", 1)[0]
                if not code.strip() or SKIP_LINE.search(text):
                    continue
                if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                pools[kind].append(f"{rel}:{number}")
    return pools


def shuf(lines, count, seed):
    """Draw with shuf from a random source made from the seed, so the draw can be repeated."""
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


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE, newline="") as handle:
        return [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]


def write_table(rows, header):
    with open(TABLE, "w", newline="") as handle:
        handle.write(header)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def test_for(rel):
    for line in TEST_MAP.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) == 2 and rel.startswith(words[0]):
            return words[1]
    raise SystemExit(f"no test mapped for {rel} in {TEST_MAP}")


def draw(options):
    rows = read_table()
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    pools = candidate_lines(options.units)
    picker = random.Random(options.seed)
    new_rows = []
    for kind in ("control", "data"):
        pool = [line for line in pools[kind] if line not in taken]
        for place in shuf(pool, options.count // 2, f"{options.seed}-{kind}"):
            rel, number = place.rsplit(":", 1)
            text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
            code = text.split("//", 1)[0]
            usable = [op for op in OPERATORS if re.search(op[1], code)]
            name, pattern, replacement = picker.choice(usable)
            match = re.search(pattern, code)
            new_text = text[:match.start()] + replacement + text[match.end():]
            new_rows.append({"id": "", "file": rel, "line": number, "class": kind,
                             "operator": name, "old": text.strip(), "new": new_text.strip(),
                             "test": test_for(rel)})
    first = len(rows) + 1
    for offset, row in enumerate(new_rows):
        row["id"] = f"M{first + offset:02d}"
    header = ("# Deliberate test bugs. Each row is one fault applied to a copy of the tree by\n"
              "# scripts/mutants.py run, never to the product. Drawn by scripts/mutants.py draw.\n")
    write_table(rows + new_rows, header)
    print(f"drew {len(new_rows)} mutants into {TABLE.relative_to(ROOT)}")


def run_one(row, work, jobs):
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it; it is gone only when no single line holds its text
        places = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return row["id"], "line gone", ""
        index = places[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    result = subprocess.run(
        ["make", "-C", str(copy), "test", f"TEST_FILTER={row['test']}",
         f"BUILD_DIR={copy / 'build'}", f"JOBS={jobs}"],
        capture_output=True, text=True)
    out = result.stdout + result.stderr
    log = work / f"{row['id']}.log"
    log.write_text(out)
    if "build failed" in out:
        return row["id"], "build error", log
    if re.search(r"timeout after", out):
        return row["id"], "wall-clock time-out", log
    if result.returncode != 0 and re.search(rf"^FAIL {re.escape(row['test'])}\b", out, re.M):
        return row["id"], "killed", log
    if result.returncode == 0:
        return row["id"], "survived", log
    return row["id"], "run error", log


def run(options):
    rows = [row for row in read_table()
            if not options.only or row["id"] in options.only or
            any(row["file"].startswith(f"rtl/{unit}/") for unit in options.only)]
    if not rows:
        print("mutants: no rows selected")
        return 1
    waived = {}
    waiver_file = ROOT / "dv/mutants/waivers.txt"
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines():
            words = line.split("#", 1)
            if words[0].strip():
                waived[words[0].strip()] = words[1].strip() if len(words) > 1 else ""
    work = (ROOT / options.out).resolve()
    work.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, work, 1), rows))
    killed = failed = 0
    for ident, outcome, _ in results:
        if outcome == "killed":
            killed += 1
        elif outcome == "survived" and ident in waived:
            outcome = f"survived, waived: {waived[ident]}"
        else:
            failed += 1
        print(f"{ident} {outcome}")
    print(f"mutants: {killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    drawer = sub.add_parser("draw")
    drawer.add_argument("--count", type=int, default=30)
    drawer.add_argument("--seed", default="butuan-pf")
    drawer.add_argument("units", nargs="+")
    runner = sub.add_parser("run")
    runner.add_argument("--out", default="build/mutants")
    runner.add_argument("--jobs", type=int, default=4)
    runner.add_argument("only", nargs="*")
    options = parser.parse_args()
    return draw(options) if options.command == "draw" else run(options)


if __name__ == "__main__":
    sys.exit(main())
