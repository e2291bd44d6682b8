#!/usr/bin/env python3
"""Merge and check the coverage data of a scripts/run_tests.py --coverage run."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
CODE_TYPES = ("line", "branch")
COVER_TAG = "cp_"
KINDS = ("full", "user", "plain")
# Folder of the top-level testbench, whose cp_ points are the test plan's cover points
COVER_FOLDER = "dv/tb"


class Failures:
    def __init__(self):
        self.messages = []

    def add(self, message):
        self.messages.append(message)
        print(f"FAIL {message}", flush=True)


def parse_key(key):
    """Split a Verilator coverage key into its fields (\\001 name \\002 value ...)."""
    fields = {}
    for item in key.split("\001")[1:]:
        name, separator, value = item.partition("\002")
        if not separator:
            return None
        fields[name] = value
    return fields


def parse_lines(text):
    """Line numbers of an S field such as 20-21,23."""
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def source_path(name):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return name
    return str(path)


def read_data(path, failures):
    """Points of one coverage file as (fields, count), or an empty list when it cannot be used.
    The top-level files are large, so the points are kept only for the file being read."""
    try:
        text = path.read_text(errors="replace")
    except OSError as error:
        failures.add(f"{path}: cannot read ({error.strerror})")
        return []
    rows = text.splitlines()
    if not rows or rows[0] != HEADER:
        failures.add(f"{path}: no '{HEADER}' header")
        return []
    points = []
    for number, row in enumerate(rows[1:], 2):
        match = POINT.match(row)
        fields = parse_key(match.group(1)) if match else None
        if fields is None or "f" not in fields or "t" not in fields:
            failures.add(f"{path}:{number}: cannot parse '{row[:80]}'")
            return []
        fields["f"] = source_path(fields["f"])
        points.append((fields, int(match.group(2))))
    if not points:
        failures.add(f"{path}: holds no coverage points")
    return points


def read_manifest(path, failures):
    runs = []
    try:
        rows = path.read_text().splitlines()
    except OSError as error:
        failures.add(f"{path}: cannot read ({error.strerror}), did the test run finish?")
        return runs
    for number, row in enumerate(rows, 1):
        words = row.split()
        if (len(words) != 5 or words[2] not in ("pass", "fail", "known") or words[3] not in KINDS
                or (words[3] == "plain") != (words[4] == "-")):
            failures.add(f"{path}:{number}: cannot parse '{row}'")
            continue
        runs.append(dict(zip(("test", "build", "result", "kind", "data"), words)))
    if not runs and not failures.messages:
        failures.add(f"{path}: lists no test runs")
    return runs


def read_exclusions(folder, failures):
    """Exclusions of dv/coverage/*.txt: a code range (rtl/file.sv:120 or :120-124) or a cover
    point name (a glob), then the reason."""
    exclusions = []
    for path in sorted(folder.glob("*.txt")):
        for number, row in enumerate(path.read_text().splitlines(), 1):
            text = row.strip()
            if not text or text.startswith("#"):
                continue
            target, _, reason = text.partition(" ")
            where = f"{path.relative_to(ROOT)}:{number}"
            if not reason.strip():
                failures.add(f"{where}: exclusion of {target} gives no reason")
                continue
            exclusion = {"where": where, "target": target, "reason": reason.strip(), "used": 0}
            code = re.fullmatch(r"(rtl/\S+\.svh?):(\d+)(?:-(\d+))?", target)
            if code:
                first, last = int(code.group(2)), int(code.group(3) or code.group(2))
                if not (ROOT / code.group(1)).is_file() or last < first:
                    failures.add(f"{where}: {target} names no file or line range")
                    continue
                exclusion.update(file=code.group(1), lines=set(range(first, last + 1)))
            elif ":" in target or "/" in target:
                failures.add(f"{where}: cannot parse '{target}' as rtl/<file>:<line>[-<line>]")
                continue
            exclusions.append(exclusion)
    return exclusions


def add_code_points(points, points_of_run):
    """Sum the line and branch points of rtl/ over instances, builds and runs. A point is its
    file, line, column, type, kind (block, if, else, case) and statement lines."""
    for fields, count in points_of_run:
        if not fields["f"].startswith("rtl/") or fields["t"] not in CODE_TYPES:
            continue
        key = (fields["f"], int(fields.get("l", 0)), fields.get("n", ""), fields["t"],
               fields.get("o", ""), fields.get("S", ""))
        points[key] += count


def excluded_by(exclusions, file, lines):
    for exclusion in exclusions:
        if exclusion.get("file") == file and exclusion["lines"] & lines:
            return exclusion
    return None


def measure(points, exclusions):
    """Line and branch figures per file. Branches are the arms of every if, ?: and case
    (Verilator files case arms as line points). A source line counts once, and is hit when every
    point whose statements include it is hit. Implicit else arms have no statements, so they
    count as branches only. Exclusions apply to missed points and lines alone."""
    files = defaultdict(lambda: {"lines": {}, "branches": [0, 0, 0], "missed": []})
    for (file, line, _, kind, comment, statements), count in sorted(points.items()):
        entry = files[file]
        is_branch = kind == "branch" or comment == "case"
        lines = parse_lines(statements) if statements else {line}
        if is_branch:
            if count:
                entry["branches"][0] += 1
            else:
                exclusion = excluded_by(exclusions, file, lines)
                if exclusion:
                    exclusion["used"] += 1
                    entry["branches"][2] += 1
                else:
                    entry["missed"].append((line, f"{comment or kind} arm"))
            entry["branches"][1] += 1
        if statements:
            for number in lines:
                entry["lines"][number] = entry["lines"].get(number, True) and count > 0

    table = {}
    for file, entry in files.items():
        hit = sum(entry["lines"].values())
        missed = sorted(number for number, ok in entry["lines"].items() if not ok)
        excluded = []
        for number in missed:
            exclusion = excluded_by(exclusions, file, {number})
            if exclusion:
                exclusion["used"] += 1
                excluded.append(number)
        missed = [number for number in missed if number not in excluded]
        branch_hit, branch_total, branch_excluded = entry["branches"]
        table[file] = {
            "line_hit": hit, "line_total": len(entry["lines"]) - len(excluded),
            "line_excluded": len(excluded), "branch_hit": branch_hit,
            "branch_total": branch_total - branch_excluded, "branch_excluded": branch_excluded,
            "missed_lines": missed, "missed_branches": entry["missed"],
        }
    return table


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def holes(file, missed_lines, missed_branches):
    """Missed lines and branch arms of a file as ranges, joining neighbours up to 3 lines apart."""
    numbers = sorted(set(missed_lines) | {line for line, _ in missed_branches})
    ranges = []
    for number in numbers:
        if ranges and number - ranges[-1][1] <= 3:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    result = []
    for first, last in ranges:
        lines = sum(1 for number in missed_lines if first <= number <= last)
        arms = sum(1 for line, _ in missed_branches if first <= line <= last)
        result.append((lines + arms, file, first, last, lines, arms))
    return result


def is_user_point(fields):
    return fields["t"] in ("user", "covergroup") or "bin" in fields


def add_cover_points(hits, build, points_of_run):
    """Hits of every user point of the top-level testbench whose name contains cp_, per build."""
    if not build.startswith(COVER_FOLDER + "/"):
        return
    for fields, count in points_of_run:
        name = fields.get("h", "")
        if is_user_point(fields) and COVER_TAG in name:
            hits[name][build] += count


def cover_points(hits, exclusions):
    rows = []
    for name in sorted(hits):
        total = sum(hits[name].values())
        exclusion = None
        if not total:
            exclusion = next((exclusion for exclusion in exclusions if "file" not in exclusion
                              and fnmatch.fnmatchcase(name, exclusion["target"])), None)
            if exclusion:
                exclusion["used"] += 1
        rows.append((name, dict(hits[name]), total, exclusion))
    return rows


def declared_cover_labels():
    """Labels starting with cp_ in the top-level testbench sources, comments left out."""
    labels = set()
    for path in sorted((ROOT / COVER_FOLDER).glob("*.sv*")):
        text = re.sub(r"//.*", "", path.read_text())
        text = re.sub(r"/\*.*?\*/", "", text, flags=re.DOTALL)
        labels.update(re.findall(r"\b(cp_\w+)\s*:(?!:)", text))
        labels.update(re.findall(r"\bcovergroup\s+(cp_\w+)", text))
    return labels


def run_tool(command, log, failures):
    with open(log, "w") as out:
        out.write(" ".join(command) + "\n\n")
        out.flush()
        try:
            code = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT).returncode
        except OSError as error:
            failures.add(f"cannot start {command[0]}: {error.strerror}")
            return False
    if code:
        failures.add(f"{command[0]} exited with {code}, see {os.path.relpath(log, ROOT)}")
    return code == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", type=Path, required=True, action="append",
                        help="coverage_runs.txt written by scripts/run_tests.py --coverage, "
                        "once for each run to merge")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv/coverage")
    parser.add_argument("--line-min", type=float, default=90.0)
    parser.add_argument("--branch-min", type=float, default=90.0)
    parser.add_argument("--holes", type=int, default=10)
    options = parser.parse_args()
    out_dir = options.out.resolve()
    out_dir.mkdir(parents=True, exist_ok=True)
    failures = Failures()

    # Runs and their data
    runs = [run for path in options.runs for run in read_manifest(path, failures)]
    listed = [run["test"] for run in runs]
    for name in sorted({name for name in listed if listed.count(name) > 1}):
        failures.add(f"test {name} is listed by more than one run")
    exclusions = read_exclusions(options.exclusions.resolve(), failures)
    used_runs = []
    points = defaultdict(int)
    hits = defaultdict(lambda: defaultdict(int))
    for run in runs:
        if run["kind"] == "plain":
            print(f"no coverage: {run['test']} ({run['build']} built without coverage)")
            continue
        if run["result"] != "pass":
            print(f"no coverage: {run['test']} (test failed, its data is left out)")
            continue
        points_of_run = read_data(ROOT / run["data"], failures)
        if not points_of_run:
            continue
        used_runs.append(run)
        add_cover_points(hits, run["build"], points_of_run)
        if run["kind"] == "full":
            add_code_points(points, points_of_run)
        elif not any(is_user_point(fields) for fields, _ in points_of_run):
            failures.add(f"{run['data']}: {run['build']} was built for user coverage, but the "
                         f"data of {run['test']} holds no user point")

    # Every build that was to record coverage must have data from one passing run at least
    builds = sorted({run["build"] for run in used_runs})
    for build in sorted({run["build"] for run in runs if run["kind"] != "plain"} - set(builds)):
        failures.add(f"{build} was built for coverage, but none of its tests gave data")
    user_builds = sorted({run["build"] for run in used_runs if run["kind"] == "user"})
    print(f"coverage data: {len(used_runs)} runs of {len(builds)} builds"
          + (f", user points alone from {', '.join(user_builds)}" if user_builds else ""))
    if not used_runs:
        failures.add("no coverage data to merge")

    # Merged data and annotated sources
    files = [run["data"] for run in used_runs]
    merged = out_dir / "merged.dat"
    annotated = out_dir / "annotated"
    merged.unlink(missing_ok=True)
    if files and run_tool(["verilator_coverage", "--write", str(merged), *files],
                          out_dir / "merge.log", failures):
        run_tool(["verilator_coverage", "--annotate", str(annotated), "--annotate-all",
                  "--annotate-min", "1",
                  str(merged)], out_dir / "annotate.log", failures)

    # Lines and branches of rtl/
    table = measure(points, exclusions)
    report = []
    header = (f"{'file':48} {'lines':>11} {'%':>6} {'excl':>4}  {'branches':>11} {'%':>6} "
              f"{'excl':>4}")
    report.append(header)
    totals = [0] * 6
    for file in sorted(table):
        row = table[file]
        values = [row["line_hit"], row["line_total"], row["line_excluded"], row["branch_hit"],
                  row["branch_total"], row["branch_excluded"]]
        totals = [total + value for total, value in zip(totals, values)]
        report.append(f"{file:48} {values[0]:>5}/{values[1]:<5} "
                      f"{percent(values[0], values[1]):6.1f} {values[2]:>4}  "
                      f"{values[3]:>5}/{values[4]:<5} {percent(values[3], values[4]):6.1f} "
                      f"{values[5]:>4}")
    line_percent, branch_percent = percent(totals[0], totals[1]), percent(totals[3], totals[4])
    report.append(f"{'total':48} {totals[0]:>5}/{totals[1]:<5} {line_percent:6.1f} "
                  f"{totals[2]:>4}  {totals[3]:>5}/{totals[4]:<5} {branch_percent:6.1f} "
                  f"{totals[5]:>4}")
    sources = {str(path.relative_to(ROOT)) for path in (ROOT / "rtl").rglob("*.sv")}
    without = sorted(sources - set(table))
    if without:
        report.append("")
        report.append("rtl files without line or branch points (packages and files of no test "
                      "build): " + ", ".join(without))
    print("\n".join(report))

    # Largest holes
    ranked = sorted((hole for file, row in table.items()
                     for hole in holes(file, row["missed_lines"], row["missed_branches"])),
                    key=lambda hole: (-hole[0], hole[1], hole[2]))
    hole_report = [f"{file}:{first}-{last} {lines} lines, {arms} arms"
                   for _, file, first, last, lines, arms in ranked]
    (out_dir / "holes.txt").write_text("\n".join(hole_report) + "\n")
    if hole_report:
        print(f"\nlargest holes (all {len(hole_report)} in "
              f"{os.path.relpath(out_dir / 'holes.txt', ROOT)}):")
        print("\n".join(hole_report[:options.holes]))
    missed = []
    for file in sorted(table):
        missed += [f"{file}:{number} line" for number in table[file]["missed_lines"]]
        missed += [f"{file}:{line} {what}" for line, what in table[file]["missed_branches"]]
    (out_dir / "missed.txt").write_text("".join(f"{row}\n" for row in missed))

    # Cover points of the test plan
    rows = cover_points(hits, exclusions)
    names = " ".join(name for name, _, _, _ in rows)
    print("\ncover points of the top-level testbench:")
    for name, per_build, total, exclusion in rows:
        builds_text = ", ".join(f"{build.rsplit('/', 1)[1]} {count}"
                                for build, count in sorted(per_build.items()))
        note = f"  excluded, {exclusion['reason']}" if exclusion else ""
        print(f"  {name:60} {total:>8}  ({builds_text}){note}")
        if not total and not exclusion:
            failures.add(f"cover point {name} was never hit")
    if not rows:
        print("  none")
    for label in sorted(declared_cover_labels()):
        if not re.search(rf"\b{label}\b", names):
            failures.add(f"cover label {label} in {COVER_FOLDER} has no coverage point in the "
                         f"data (not built, or its build ran without coverage)")

    # Thresholds and exclusions
    for exclusion in exclusions:
        if not exclusion["used"]:
            failures.add(f"{exclusion['where']}: exclusion of {exclusion['target']} matches no "
                         f"missed point")
    if not totals[1] or not totals[4]:
        failures.add("the data holds no line or branch points of rtl/")
    if line_percent < options.line_min:
        failures.add(f"line coverage {line_percent:.1f} % is below {options.line_min:g} %")
    if branch_percent < options.branch_min:
        failures.add(f"branch coverage {branch_percent:.1f} % is below {options.branch_min:g} %")

    (out_dir / "report.txt").write_text("\n".join(report) + "\n")
    print(f"\nmerged data {os.path.relpath(merged, ROOT)}, annotated sources "
          f"{os.path.relpath(annotated, ROOT)}, missed points "
          f"{os.path.relpath(out_dir / 'missed.txt', ROOT)}")
    print(f"coverage: lines {line_percent:.1f} % (minimum {options.line_min:g} %), branches "
          f"{branch_percent:.1f} % (minimum {options.branch_min:g} %), "
          f"{len(failures.messages)} failures")
    return 1 if failures.messages else 0


if __name__ == "__main__":
    sys.exit(main())
