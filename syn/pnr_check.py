#!/usr/bin/env python3
"""Sign-off check of one make pnr run, from the reports of the OpenROAD flow."""

import argparse
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CHECKS = ("setup", "hold")
CORNERS = ("WC", "BC")
COUNTS = ("cells", "hold_buffers", "routed_nets", "unrouted_nets")
AREAS = ("cell_area_um2", "die_area_um2")


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text(errors="replace")


def parse_figures(text, path):
    figures = {}
    slacks = {}
    unrouted = []
    for number, line in enumerate(text.splitlines(), 1):
        words = line.split()
        if not words:
            continue
        key = words[0]
        if key in COUNTS and len(words) == 2:
            figures[key] = int(words[1])
        elif key in AREAS and len(words) == 2:
            figures[key] = float(words[1])
        elif key == "unrouted_net" and len(words) == 2:
            unrouted.append(words[1])
        elif key == "slack" and len(words) == 5 and words[2] in CHECKS and words[3] in CORNERS:
            slacks[tuple(words[1:4])] = None if words[4] == "none" else float(words[4])
        else:
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")

    for key in COUNTS + AREAS:
        if key not in figures:
            raise CheckError(f"{path}: no {key} line")
    if figures["unrouted_nets"] != len(unrouted):
        raise CheckError(f"{path}: unrouted_nets does not match the nets listed")
    return figures, slacks, unrouted


def route_violations(log_text, log_path, drc_path):
    # The router prints the count after every iteration, and the last one stands.
    counts = re.findall(r"Number of violations = (\d+)", log_text)
    if not counts:
        raise CheckError(f"{log_path}: no violation count from the detailed router")
    if "Complete detail routing" not in log_text:
        raise CheckError(f"{log_path}: detailed routing did not complete")
    violations = int(counts[-1])

    # The router leaves the DRC report empty or absent when it ends clean
    if drc_path.is_file():
        listed = len(re.findall(r"^\s*violation type:", read(drc_path), re.MULTILINE))
        violations = max(violations, listed)
    return violations


def flow_seconds(logs):
    # Sum of the step times, so a run that resumed after a stop still counts every step
    total = 0.0
    steps = 0
    for log in sorted(logs.glob("[0-9]_*.log")):
        if log.name.endswith(".tmp.log"):
            continue
        text = log.read_text(errors="replace")
        for match in re.finditer(r"Elapsed time: ([\d:.]+)\[h:\]min:sec", text):
            seconds = 0.0
            for part in match.group(1).split(":"):
                seconds = seconds * 60 + float(part)
            total += seconds
            steps += 1
    if steps == 0:
        raise CheckError(f"{logs}: no step times in the flow logs")
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--top", required=True)
    args = parser.parse_args()

    reports = args.work / "reports" / PLATFORM / args.top / VARIANT
    logs = args.work / "logs" / PLATFORM / args.top / VARIANT
    failures = []

    try:
        read(logs / "6_report.log")
        report_path = reports / "7_pnr_report.txt"
        figures, slacks, unrouted = parse_figures(read(report_path), report_path)
        log_path = logs / "5_2_route.log"
        violations = route_violations(read(log_path), log_path, reports / "5_route_drc.rpt")
        wall = flow_seconds(logs)
    except CheckError as error:
        print(f"pnr {args.top} FAIL {error}")
        return 1

    # Routing
    if figures["routed_nets"] == 0:
        failures.append("no routed signal nets")
    if unrouted:
        failures.append(f"{len(unrouted)} unrouted nets, first {unrouted[0]}")
    if violations:
        failures.append(f"{violations} router DRC violations")

    # Timing
    clocks = sorted({clock for clock, _, _ in slacks})
    if "clk_i" not in clocks:
        failures.append("no slack for clk_i")
    for clock in clocks:
        for check in CHECKS:
            for corner in CORNERS:
                slack = slacks.get((clock, check, corner))
                if slack is None:
                    failures.append(f"no {check} slack at {corner} for {clock}")
                elif slack < 0:
                    failures.append(f"{check} slack {slack} ps at {corner} on {clock}")

    def worst(check, corner):
        values = [
            slack
            for (_, slack_check, slack_corner), slack in slacks.items()
            if (slack_check, slack_corner) == (check, corner) and slack is not None
        ]
        return f"{min(values):.1f}" if values else "none"

    verdict = "FAIL " + "; ".join(failures) if failures else "PASS"
    print(
        f"pnr {args.top} cells {figures['cells']} hold_buffers {figures['hold_buffers']} "
        f"area_um2 {figures['cell_area_um2']:.1f} "
        f"setup_wc_ps {worst('setup', 'WC')} hold_bc_ps {worst('hold', 'BC')} "
        f"setup_bc_ps {worst('setup', 'BC')} hold_wc_ps {worst('hold', 'WC')} drc {violations} "
        f"unrouted {len(unrouted)} flow_s {wall:.0f} {verdict}"
    )
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
