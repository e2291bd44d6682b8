#!/usr/bin/env python3
"""Build and run the Verilator tests listed in tests.txt files (see the Makefile)."""

import argparse
import concurrent.futures
import fnmatch
import heapq
import itertools
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

from objcache import compile_cached

ROOT = Path(__file__).resolve().parent.parent

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "--timescale", "1ns/1ps",
    "--x-assign", "unique", "--x-initial", "unique",
]
# Compile jobs of a build that does not give its own -j on its build line
BUILD_JOBS = 2
# Coverage kinds of a build under --coverage: full (line, branch and user points), user (the
# user cover points alone) or plain (none)
COVERAGE_FLAGS = {
    "full": ["--coverage-line", "--coverage-user"],
    "user": ["--coverage-user"],
    "plain": [],
}
INCDIRS = ["rtl/common", "rtl"]
C_SUFFIXES = (".c", ".cc", ".cpp")


class ConfigError(Exception):
    pass


def parse_folder(folder):
    """Read one tests.txt into its builds and tests."""
    builds = {}
    tests = []
    path = folder / "tests.txt"
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{path.relative_to(ROOT)}:{number}"
        if words[0] == "build" and len(words) >= 4:
            name, top, args = words[1], words[2], words[3:]
            if name in builds:
                raise ConfigError(f"{where}: build {name} defined twice")
            builds[name] = {"folder": folder, "top": top, "args": args}
        elif words[0] == "test" and len(words) >= 3:
            name, build, plusargs = words[1], words[2], words[3:]
            if build not in builds:
                raise ConfigError(f"{where}: test {name} uses unknown build {build}")
            tests.append({"name": name, "build": (folder, build), "plusargs": plusargs})
        else:
            raise ConfigError(f"{where}: cannot parse '{line.strip()}'")
    return builds, tests


def selected(name, filter_text):
    patterns = [pattern.strip() for pattern in filter_text.split(",") if pattern.strip()]
    wanted = [pattern for pattern in patterns if not pattern.startswith("!")] or ["*"]
    unwanted = [pattern[1:] for pattern in patterns if pattern.startswith("!")]
    return (any(fnmatch.fnmatch(name, pattern) for pattern in wanted)
            and not any(fnmatch.fnmatch(name, pattern) for pattern in unwanted))


def read_known_failures(path):
    if not path.exists():
        return set()
    names = set()
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        names.update(words[:1])
    return names


class Cores:
    """Counts the cores in use, so that a build with several compile jobs takes several. Waiters
    are served in the order of their rank, lowest first, and in arrival order within a rank."""

    def __init__(self, count):
        self.free = count
        self.count = count
        self.lock = threading.Condition()
        self.waiting = []
        self.arrivals = itertools.count()

    def take(self, want, rank=()):
        want = min(want, self.count)
        with self.lock:
            ticket = (rank, next(self.arrivals))
            heapq.heappush(self.waiting, ticket)
            self.lock.wait_for(lambda: self.waiting[0] == ticket and self.free >= want)
            heapq.heappop(self.waiting)
            self.free -= want
            self.lock.notify_all()
        return want

    def give(self, taken):
        with self.lock:
            self.free += taken
            self.lock.notify_all()


class Timeline:
    """Start and length of every build and run, for timeline.txt."""

    def __init__(self):
        self.start = time.time()
        self.rows = []
        self.lock = threading.Lock()

    def add(self, kind, name, cores, start, wall):
        with self.lock:
            self.rows.append((start - self.start, wall, kind, name, cores))

    def write(self, path):
        with open(path, "w") as out:
            for start, wall, kind, name, cores in sorted(self.rows):
                out.write(f"{start:7.1f} {start + wall:7.1f} {cores} {kind} {name}\n")


def build_jobs(build):
    """Compile jobs of a build, from a -j on its build line."""
    args = build["args"]
    jobs = BUILD_JOBS
    for i, arg in enumerate(args[:-1]):
        if arg == "-j" and args[i + 1].isdigit():
            jobs = int(args[i + 1])
    return max(jobs, 1)


def run(command, log, cwd, timeout, env=None, usage=None):
    """Run a command into a log file. Returns (ok, reason). CPU seconds of the command and its
    children go into usage when given."""
    with open(log, "w") as out:
        out.write(" ".join(str(word) for word in command) + "\n\n")
        out.flush()
        try:
            process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, env=env,
                                       start_new_session=True)
        except OSError as error:
            out.write(f"\n{error}\n")
            return False, f"cannot start: {error}"
        deadline = time.time() + timeout
        while True:
            pid, status, rusage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.time() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                out.write(f"\nkilled after {timeout} s\n")
                return False, f"timeout after {timeout} s"
            time.sleep(0.2)
        process.returncode = code = os.waitstatus_to_exitcode(status)
        if usage is not None:
            usage.append(rusage.ru_utime + rusage.ru_stime)
    return code == 0, f"exit code {code}"


def build_label(key):
    folder, name = key
    return f"{folder.relative_to(ROOT)}/{name}"


def build_one(key, build, out_dir, timeout, cores, kind, rank, timeline):
    folder, name = key
    build_dir = out_dir / folder.relative_to(ROOT) / name
    build_dir.mkdir(parents=True, exist_ok=True)
    # A build line's own -j never asks for more cores than the run has
    jobs = min(build_jobs(build), cores.count)
    command = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs), "--Mdir", str(build_dir / "obj"),
               "--top-module", build["top"], "-o", "sim"]
    command += COVERAGE_FLAGS[kind]
    command += [f"+incdir+{ROOT / path}" for path in INCDIRS + [folder.relative_to(ROOT)]]
    command += sorted(str(path) for path in (ROOT / "lint").glob("*.vlt"))
    args = build["args"]
    for index, arg in enumerate(args):
        if arg == "-j" or (index > 0 and args[index - 1] == "-j"):
            continue
        if arg.endswith(".f"):
            command += ["-f", arg]
        elif arg.endswith(".mk"):
            command += ["-MAKEFLAGS", f"-f{ROOT / arg}"]
        elif arg.endswith(C_SUFFIXES):
            command.append(str(ROOT / arg))
        else:
            command.append(arg)
    # A caller's own OBJCACHE (scripts/mutants.py) already shares every object
    env = dict(os.environ)
    if not env.get("OBJCACHE"):
        env["OBJCACHE"] = " ".join(shlex.quote(word) for word in (
            sys.executable, str(Path(__file__).resolve()), "compile", str(out_dir / "objects")))
    taken = cores.take(jobs, rank)
    start = time.time()
    usage = []
    try:
        ok, reason = run(command, build_dir / "build.log", ROOT, timeout, env, usage=usage)
    finally:
        cores.give(taken)
    wall = time.time() - start
    cpu = usage[0] if usage else 0.0
    timeline.add("build", build_label(key), taken, start, wall)
    print(f"build {name}: {wall:.0f} s, CPU {cpu:.0f} s (user+sys), {jobs} compile jobs"
          + ("" if kind == "plain" else f", {kind} coverage"), flush=True)
    binary = build_dir / "obj" / "sim"
    if ok and not binary.exists():
        ok, reason = False, "no simulation binary"
    # Verilator only warns on an elaboration-time $error or $fatal of a generate block, which is
    # how the design checks its parameters, so such a warning fails the build here
    if ok and re.search(r"^%Warning-USER(ERROR|FATAL)", (build_dir / "build.log").read_text(
            errors="replace"), re.M):
        ok, reason = False, "an elaboration check of the design failed"
    return ok, reason, binary, build_dir / "build.log", wall, cpu


def check_output(log):
    """A run passes only if it printed PASS and no FAIL or simulator error."""
    text = log.read_text(errors="replace")
    if re.search(r"^(FAIL\b|.*%(Error|Fatal))", text, re.MULTILINE):
        return False, "failure reported"
    if not re.search(r"^PASS\b", text, re.MULTILINE):
        return False, "no PASS line"
    return True, ""


def coverage_points(path):
    """Number of points in a Verilator coverage file, 0 when it is missing or holds none."""
    if not path.exists():
        return 0
    with open(path, errors="replace") as data:
        return sum(1 for line in data if line.startswith("C '"))


def run_one(test, binary, out_dir, seed, timeout, cores, coverage, rank, timeline):
    run_dir = out_dir / "run" / test["name"]
    run_dir.mkdir(parents=True, exist_ok=True)
    plusargs = list(test["plusargs"])
    if not any(arg.startswith("+verilator+seed+") for arg in plusargs):
        plusargs.append(f"+verilator+seed+{seed}")
    command = [str(binary), "+verilator+rand+reset+2", *plusargs, f"+run_dir={run_dir}"]

    # Every run writes its own file, because the default name is shared by every simulation
    # started from the repository root
    data = run_dir / "coverage.dat"
    data.unlink(missing_ok=True)
    if coverage:
        command.append(f"+verilator+coverage+file+{data}")

    env = dict(os.environ, BPF_RUN_DIR=str(run_dir))
    log = run_dir / "sim.log"
    taken = cores.take(1, rank)
    start = time.time()
    usage = []
    try:
        ok, reason = run(command, log, ROOT, timeout, env, usage=usage)
    finally:
        cores.give(taken)
    wall = time.time() - start
    cpu = usage[0] if usage else 0.0
    timeline.add("test", test["name"], taken, start, wall)
    if ok:
        ok, reason = check_output(log)
    if ok and coverage and not coverage_points(data):
        ok, reason = False, f"no coverage data in {os.path.relpath(data, ROOT)}"
    return ok, reason, log, wall, cpu


def write_manifest(path, tests, results, kinds, known):
    """One line per selected test for scripts/coverage.py: test, build, result, coverage kind
    and data file, or - for a plain build."""
    with open(path, "w") as manifest:
        for test in sorted(tests, key=lambda test: test["name"]):
            key = test["build"]
            ok = test["name"] in results and results[test["name"]][0]
            result = "pass" if ok else "known" if test["name"] in known else "fail"
            data = "-"
            if kinds[key] != "plain":
                data = os.path.relpath(path.parent / "run" / test["name"] / "coverage.dat", ROOT)
            manifest.write(f"{test['name']} {build_label(key)} {result} {kinds[key]} {data}\n")


def coverage_kind(label, options, problems):
    if not options.coverage:
        return "plain"
    plain = any(fnmatch.fnmatch(label, pattern) for pattern in options.plain)
    user = any(fnmatch.fnmatch(label, pattern) for pattern in options.user_only)
    if plain and user:
        problems.append(f"build {label} is given both --plain and --user-only")
    return "plain" if plain else "user" if user else "full"


def main():
    if sys.argv[1:2] == ["compile"]:
        # Builds of one run wait for each other's objects
        return compile_cached(sys.argv[2], sys.argv[3:], lock=True, outside_only=True)
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="*", type=Path)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--filter", default="*",
                        help="comma-separated globs of test names, those after ! leave tests out")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--known-failures", type=Path, default=Path("dv/known_failures.txt"))
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and user coverage and keep each run's data")
    parser.add_argument("--plain", action="append", default=[], metavar="BUILD",
                        help="with --coverage, build these without coverage (folder/name globs)")
    parser.add_argument("--user-only", action="append", default=[], metavar="BUILD",
                        help="with --coverage, build these with user coverage alone "
                        "(folder/name globs)")
    options = parser.parse_args()
    out_dir = options.out.resolve()

    # Discovery
    builds, tests, problems = {}, [], []
    for folder in options.folders:
        folder = (ROOT / folder).resolve()
        try:
            folder_builds, folder_tests = parse_folder(folder)
        except (ConfigError, OSError) as error:
            problems.append(str(error))
            continue
        builds.update({(folder, name): build for name, build in folder_builds.items()})
        tests += folder_tests
    names = [test["name"] for test in tests]
    problems += [f"test name {name} used twice" for name in set(names) if names.count(name) > 1]
    tests = [test for test in tests if selected(test["name"], options.filter)]
    tests_by_name = {test["name"]: test for test in tests}
    if not tests:
        problems.append("no tests selected")
    for option, patterns in (("--plain", options.plain), ("--user-only", options.user_only)):
        for pattern in patterns:
            if not any(fnmatch.fnmatch(build_label(key), pattern) for key in builds):
                problems.append(f"{option} {pattern} matches no build")
    known = read_known_failures(ROOT / options.known_failures)
    manifest = out_dir / "coverage_runs.txt"
    manifest.unlink(missing_ok=True)

    # Builds and runs share the cores, and each takes them in a fixed order. The builds go first,
    # those with the most compile jobs and then those with the most tests ahead. The tests of a
    # build queue as soon as it is done, those of the builds with the most compile jobs ahead. A
    # build waiting for a second core can hold one idle for the length of a test, and in exchange
    # no stream of short tests can hold a build back.
    start = time.time()
    timeline = Timeline()
    results = {}
    cores = Cores(max(options.jobs, 1))
    counts = {}
    for test in tests:
        counts[test["build"]] = counts.get(test["build"], 0) + 1
    needed = sorted(counts, key=lambda key: (-build_jobs(builds[key]), -counts[key], str(key)))
    workers = max(1, len(needed) + len(tests))
    kinds = {key: coverage_kind(build_label(key), options, problems) for key in needed}
    timing = {}
    shutil.rmtree(out_dir / "objects", ignore_errors=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        built = {key: pool.submit(build_one, key, builds[key], out_dir, options.build_timeout,
                                  cores, kinds[key], (0, index), timeline)
                 for index, key in enumerate(needed)}
        runs = {}
        keys = {future: key for key, future in built.items()}
        for future in concurrent.futures.as_completed(keys):
            key = keys[future]
            ok, reason, binary, log, wall, cpu = future.result()
            timing[key] = [wall, cpu, 0, 0.0, 0.0]
            for index, test in enumerate(tests):
                if test["build"] != key:
                    continue
                if ok:
                    rank = (1, -build_jobs(builds[key]), index)
                    runs[test["name"]] = pool.submit(run_one, test, binary, out_dir,
                                                     options.seed, options.timeout, cores,
                                                     kinds[key] != "plain", rank, timeline)
                else:
                    results[test["name"]] = (False, f"build failed, {reason}", log)
        for name, future in runs.items():
            ok, reason, log, wall, cpu = future.result()
            results[name] = (ok, reason, log)
            build_timing = timing[tests_by_name[name]["build"]]
            build_timing[2] += 1
            build_timing[3] += wall
            build_timing[4] += cpu

    # Report
    passed = failed = known_failed = 0
    for problem in problems:
        print(f"FAIL {problem}")
        failed += 1
    unexpected = bool(problems)
    for name in sorted(results):
        ok, reason, log = results[name]
        log = os.path.relpath(log, ROOT)
        if ok:
            passed += 1
            print(f"XPASS {name} (listed in {options.known_failures})" if name in known
                  else f"PASS {name}")
        elif name in known:
            known_failed += 1
            print(f"XFAIL {name} ({reason}, {log})")
        else:
            failed += 1
            unexpected = True
            print(f"FAIL {name} ({reason}, {log})")
    for key in sorted(timing, key=build_label):
        wall, cpu, count, test_wall, test_cpu = timing[key]
        print(f"time {build_label(key)}: build {wall:.0f} s, CPU {cpu:.0f} s, "
              f"{count} tests {test_wall:.0f} s, CPU {test_cpu:.0f} s")
    print(f"elapsed {time.time() - start:.0f} s, logs in {os.path.relpath(out_dir, ROOT)}")
    log = out_dir / "objects" / "log"
    shared = log.read_text().split() if log.exists() else []
    print(f"shared objects: {shared.count('copied')} copied from an identical earlier compile, "
          f"{shared.count('compiled')} compiled")
    out_dir.mkdir(parents=True, exist_ok=True)
    timeline.write(out_dir / "timeline.txt")

    if options.coverage:
        out_dir.mkdir(parents=True, exist_ok=True)
        write_manifest(manifest, tests, results, kinds, known)
    # Known failures are reported on their own line so that the closing count is of the rest
    print(f"known failures: {known_failed} failed as listed in {options.known_failures}")
    print(f"test: {passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
