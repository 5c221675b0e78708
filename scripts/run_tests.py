#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the test list in Verilator or Icarus
# =============================================================================
"""Usage: run_tests.py [--list FILE] [--regress] [--jobs N] [--timeout S] [--coverage]
                    [--first-failure] [PATTERN ...]"""

import argparse
import concurrent.futures
import contextlib
import fnmatch
import glob
import hashlib
import os
import re
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "tests")
COVERAGE = os.path.join(ROOT, "build", "coverage")
LIST = os.path.join(ROOT, "dv", "tests.list")
REGRESS = os.path.join(ROOT, "dv", "regress.list")
TIMES = os.path.join(BUILD, "times.tsv")
TIMES_SEED = os.path.join(ROOT, "scripts", "test_times.tsv")

# One object per generated file, whatever the job count, so that the compiler
# cache keys stay the same and a mutant build recompiles only the files that
# its fault changes
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--output-groups", "0",
]

# C++ optimisation of the fast path and the DPI model, by filelist. The slow
# path (construction and coverage registration) runs once and is compiled at
# -O0, the runtime library at -O1. The top-level tests run about a sixth
# faster at -O1 or -O2 than at -Og. Their testbenches are compiled at -O2,
# because one generated file (the register file's sequential block at large
# sizes) takes gcc under a minute at -O2 but many minutes at -O1. gcc spends
# over ten minutes at -O1 on the calendar's per-slot rank registers in the
# calendar testbench at large sizes, and on the initial block that holds the
# whole test sequence of the tx_select feature testbench. The feature tests
# take under a minute each without optimisation, so their testbench is not
# optimised at all. The statistics, tx_select, transmission queue and stream
# filter testbenches are not optimised either, because their tests run for
# seconds and gcc takes longer over them at -O1 than the tests lose without
# it. The queue manager and register testbenches gain nothing this way.
# Seconds on one core, the last four rows with coverage:
#
#   testbench                  build -O1  test -O1  build -O0  test -O0
#   statistics, small                175         4         80        32
#   tx_select, small                 104         2         84        12
#   transmission queue, small        145         1         75         5
#   transmission queue, large         39         3         33        25
#   stream filter, small              51       0.2         32       0.7
#   stream filter, large              49       0.4         28       1.2
OPTIMISATION = {
    "dv/tb/tb.f": "-O2",
    "dv/tb/three_hop.f": "-O2",
    "dv/unit/calendar/calendar_tb.f": "-Og",
    "dv/unit/stats/stats_tb.f": "-O0",
    "dv/unit/stream_filter/stream_filter_tb.f": "-O0",
    "dv/unit/tx_select/tx_select_tb.f": "-O0",
    "dv/unit/tx_select/tx_select_features_tb.f": "-O0",
    "dv/unit/txq/txq.f": "-O0",
}
DEFAULT_OPTIMISATION = "-O1"

# Line coverage also counts the arms of if, case and ?: as branch points.
# Splitting the generated functions keeps the one that registers every
# point from taking minutes to compile. The cover points are bound into the
# RTL modules, and a bind to a module that a build lacks is ignored.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "500"]

# The large top-level and three-hop builds count cover points only. Their line
# and branch counters added no hit to the merged data of the other builds and
# cost the large top-level tests about a twentieth more run time.
COVER_POINTS_ONLY = {("dv/tb/tb.f", "large"), ("dv/tb/three_hop.f", "small")}
COVERAGE_FILES = ["dv/coverage/coverage.vlt"] + sorted(
    os.path.relpath(path, ROOT)
    for path in glob.glob(os.path.join(ROOT, "dv", "coverage", "cht_cover*.sv")))

# Four-state tests of a netlist. Yosys reads the SystemVerilog files of the
# list into a generic netlist of the named module, and Icarus Verilog runs it
# with the list's Verilog bench (.v). An index out of range then reads as X,
# which Verilator's two-state model turns into a plausible value.
NETLIST_TOPS = {
    "dv/unit/qm/qm_admit_netlist.f": "cht_qm_admit_shell",
}

# A run listed with this plusarg starts from a reset seed drawn here, which its
# log and the summary give so that a failure can be run again
RANDOM_SEED = "+verilator+seed+random"

PASS_LINE = re.compile(r"^TEST PASSED checks=(\d+)", re.MULTILINE)
ERROR_LINE = re.compile(r"%Error|Assertion failed|TEST FAILED|%Fatal", re.MULTILINE)

# Tests with +tag_capture write their MAC frames to the build folder, and
# the scapy tag check of those frames is part of the test's result
TAG_CAPTURE = "+tag_capture"
TAG_CHECK = os.path.join(ROOT, "dv", "tb", "check_tags.py")
VENV_PYTHON = os.path.join(ROOT, "build", "venv", "bin", "python3")


class Cores:
    """Cores handed to the costliest waiting request that fits in those free."""

    def __init__(self, total):
        self.free = total
        self.waiting = []
        self.condition = threading.Condition()

    def next_request(self):
        fitting = [request for request in self.waiting if request[1] <= self.free]
        return max(fitting, key=lambda request: request[2]) if fitting else None

    def request(self, count, cost):
        request = (object(), count, cost)
        with self.condition:
            self.waiting.append(request)
        return request

    @contextlib.contextmanager
    def held(self, count, cost, request=None):
        if request is None:
            request = self.request(count, cost)
        with self.condition:
            self.condition.wait_for(lambda: self.next_request() is request)
            self.waiting.remove(request)
            self.free -= count
            self.condition.notify_all()
        try:
            yield
        finally:
            with self.condition:
                self.free += count
                self.condition.notify_all()


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) != 6:
                sys.exit(f"{path}:{number}: expected 6 fields, got {len(fields)}")
            name, build, filelist, top, plusargs, expect = fields
            if build not in ("large", "small") or expect not in ("pass", "known"):
                sys.exit(f"{path}:{number}: bad build or expect field")
            args = [] if plusargs == "-" else plusargs.split(",")
            tests.append(dict(name=name, build=build, filelist=filelist,
                              top=top, plusargs=args, expect=expect))
    return tests


def read_times():
    times = {}
    for path in (TIMES_SEED, TIMES):
        if os.path.exists(path):
            with open(path) as handle:
                for line in handle:
                    if line.startswith("#") or "\t" not in line:
                        continue
                    name, seconds = line.split("\t")
                    times[name] = float(seconds)
    return times


def write_times(times):
    os.makedirs(BUILD, exist_ok=True)
    with open(TIMES + ".new", "w") as handle:
        for name in sorted(times):
            handle.write(f"{name}\t{times[name]:.1f}\n")
    os.replace(TIMES + ".new", TIMES)


def build_dir(test, coverage):
    key = f"{test['filelist']}|{test['top']}|{test['build']}"
    if coverage:
        key += "|coverage"
    digest = hashlib.sha1(key.encode()).hexdigest()[:8]
    return os.path.join(BUILD, f"{test['top']}_{test['build']}_{digest}")


def read_filelist(path):
    files = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line.startswith("-f "):
                files += read_filelist(line[3:].strip())
            elif line:
                files.append(line)
    return files


def build_netlist(test, directory, log):
    top = NETLIST_TOPS[test["filelist"]]
    define = f"CHT_BUILD_{test['build'].upper()}"
    files = read_filelist(test["filelist"])
    sources = [path for path in files if path.endswith(".sv")]
    benches = [path for path in files if path.endswith(".v")]
    netlist = os.path.join(directory, "netlist.v")
    script = (f"read_slang -D SYNTHESIS -D {define} --top {top} {' '.join(sources)}; "
              f"hierarchy -check -top {top}; proc; flatten; opt_clean; "
              f"write_verilog -noattr {netlist}")
    commands = [["yosys", "-q", "-p", script],
                ["iverilog", "-g2012", f"-D{define}", "-s", test["top"],
                 "-o", os.path.join(directory, "sim.vvp"), netlist, *benches]]
    start = time.time()
    with open(log, "w") as out:
        for command in commands:
            out.write(" ".join(command) + "\n")
            out.flush()
            try:
                result = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
            except FileNotFoundError:
                out.write(f"{command[0]} not found\n")
                return False, log, time.time() - start
            if result.returncode != 0:
                return False, log, time.time() - start
    return True, log, time.time() - start


def build(test, jobs, coverage):
    directory = build_dir(test, coverage)
    os.makedirs(directory, exist_ok=True)
    log = os.path.join(directory, "build.log")
    if test["filelist"] in NETLIST_TOPS:
        return build_netlist(test, directory, log)
    level = OPTIMISATION.get(test["filelist"], DEFAULT_OPTIMISATION)
    command = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs),
               "-MAKEFLAGS", f"OPT_FAST={level}", "-MAKEFLAGS", "OPT_SLOW=-O0",
               "-MAKEFLAGS", "OPT_GLOBAL=-O1",
               f"+define+CHT_BUILD_{test['build'].upper()}",
               "-f", test["filelist"], "--top-module", test["top"],
               "-Mdir", directory, "-o", "sim"]
    if coverage:
        flags = COVERAGE_FLAGS
        if (test["filelist"], test["build"]) in COVER_POINTS_ONLY:
            flags = [flag for flag in flags if flag != "--coverage-line"]
        command += flags + COVERAGE_FILES
    start = time.time()
    with open(log, "w") as out:
        result = subprocess.run(command, cwd=ROOT, stdout=out,
                                stderr=subprocess.STDOUT)
    return result.returncode == 0, log, time.time() - start


def run(test, timeout, coverage):
    directory = build_dir(test, coverage)
    log = os.path.join(directory, f"{test['name']}.log")
    capture = os.path.join(directory, f"{test['name']}.tags")
    plusargs = [f"{TAG_CAPTURE}={capture}" if plusarg == TAG_CAPTURE else plusarg
                for plusarg in test["plusargs"]]
    if os.path.exists(capture):
        os.remove(capture)
    seed = None
    if RANDOM_SEED in plusargs:
        seed = 1 + int.from_bytes(os.urandom(4), "little") % 0x7FFFFFFE
        plusargs[plusargs.index(RANDOM_SEED)] = f"+verilator+seed+{seed}"
    netlist = test["filelist"] in NETLIST_TOPS
    if netlist:
        command = ["vvp", "-n", os.path.join(directory, "sim.vvp"), *plusargs]
    else:
        command = [os.path.join(directory, "sim"), "+verilator+rand+reset+2", *plusargs]
    data = os.path.join(COVERAGE, f"{test['name']}.dat")
    failed_data = os.path.join(COVERAGE, "failed", f"{test['name']}.dat")
    if coverage and not netlist:
        for path in (data, failed_data):
            if os.path.exists(path):
                os.remove(path)
        command.append(f"+verilator+coverage+file+{data}")
    start = time.time()
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True,
                                text=True, timeout=timeout)
        text = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode(errors="replace")
        text += f"\nwall-clock time-out after {timeout} s\n"
        code = -1
    header = " ".join(os.path.relpath(part, ROOT) if os.path.isabs(part) else part
                      for part in command) + "\n"
    if seed is not None:
        header = f"random initial state, reset seed {seed}\n" + header
    text = header + text
    match = PASS_LINE.search(text)
    passed = (code == 0 and match is not None and int(match.group(1)) > 0
              and ERROR_LINE.search(text) is None)
    if TAG_CAPTURE in test["plusargs"]:
        python = VENV_PYTHON if os.path.exists(VENV_PYTHON) else sys.executable
        check = subprocess.run([python, TAG_CHECK, capture], cwd=ROOT,
                               capture_output=True, text=True)
        text += check.stdout + check.stderr
        passed = passed and check.returncode == 0
    with open(log, "w") as out:
        out.write(text)

    # Only passing tests count towards coverage
    if coverage and not passed and os.path.exists(data):
        os.makedirs(os.path.dirname(failed_data), exist_ok=True)
        os.replace(data, failed_data)
    return passed, log, time.time() - start, seed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=LIST)
    parser.add_argument("--regress", action="store_true",
                        help="also run the regression-only tests of dv/regress.list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    # The cycle watchdog of each testbench ends a hung test. The wall-clock
    # limit only guards against a stuck process, and the longest top-level test
    # takes several minutes on a loaded two-core machine.
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--coverage", action="store_true",
                        default=os.environ.get("COVERAGE", "") not in ("", "0"))
    parser.add_argument("--first-failure", action="store_true")
    parser.add_argument("patterns", nargs="*")
    options = parser.parse_args()

    tests = read_list(options.list)
    if options.regress:
        tests += read_list(REGRESS)
    if options.patterns:
        tests = [test for test in tests
                 if any(fnmatch.fnmatch(test["name"], pattern)
                        for pattern in options.patterns)]
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    # Data left by tests outside a whole-list run would count towards its
    # coverage, so it is removed
    coverage = options.coverage
    if coverage:
        os.makedirs(COVERAGE, exist_ok=True)
        if not options.patterns:
            names = {test["name"] for test in tests}
            for path in glob.glob(os.path.join(COVERAGE, "*.dat")):
                name = os.path.basename(path)[:-len(".dat")]
                if name not in names and not name.startswith("merged"):
                    os.remove(path)
    builds = {}
    for test in tests:
        builds.setdefault(build_dir(test, coverage), []).append(test)

    # Costs of an earlier run, in seconds
    times = read_times()
    default_seconds = 60.0

    def test_cost(test):
        return times.get(test["name"], default_seconds)

    def build_cost(directory):
        return times.get(os.path.basename(directory), default_seconds)

    results = {}
    skipped = set()

    def finish(test, outcome):
        results[test["name"]] = outcome
        times[test["name"]] = outcome[2]

    if options.first_failure:
        # Cheapest build and shortest test first, one at a time
        ordered = sorted(tests, key=lambda test: (build_cost(build_dir(test, coverage)),
                                                  test_cost(test)))
        built = set()
        for index, test in enumerate(ordered):
            directory = build_dir(test, coverage)
            if directory not in built:
                ok, log, seconds = build(test, options.jobs, coverage)
                times[os.path.basename(directory)] = seconds
                if not ok:
                    print(f"BUILD FAILED {os.path.relpath(log, ROOT)}", flush=True)
                    break
                built.add(directory)
            finish(test, run(test, options.timeout, coverage))
            if not results[test["name"]][0] and test["expect"] == "pass":
                skipped = {later["name"] for later in ordered[index + 1:]}
                break
    else:
        # A run takes one core and a build two, or four for the top-level
        # testbenches, which compile about a hundred files. A build never
        # takes more than half the cores, because a build waiting for every
        # core to be free would leave cores idle behind the longest tests on a
        # two-core machine. The costliest waiting request goes first, where a
        # build costs its own time and that of its tests, so the builds behind
        # the longest tests start at once and the longest tests run first.
        # Every run waits on a thread of its own, so that all of them are in
        # the queue.
        cores = Cores(options.jobs)
        build_limit = max(1, options.jobs // 2)

        def total_cost(directory):
            return build_cost(directory) + sum(map(test_cost, builds[directory]))

        def build_then_run(directory):
            test = builds[directory][0]
            count = min(build_limit, 4 if test["filelist"].startswith("dv/tb/") else 2)
            # The runs are queued before the build gives back its cores, or
            # another build takes them ahead of the longest tests
            requests = []
            with cores.held(count, total_cost(directory)):
                ok, log, seconds = build(test, count, coverage)
                if ok:
                    requests = [(queued, cores.request(1, test_cost(queued)))
                                for queued in builds[directory]]
            times[os.path.basename(directory)] = seconds
            if not ok:
                print(f"BUILD FAILED {os.path.relpath(log, ROOT)}", flush=True)
                return []
            return [runs.submit(run_on_core, test, request) for test, request in requests]

        def run_on_core(test, request):
            with cores.held(1, test_cost(test), request):
                finish(test, run(test, options.timeout, coverage))

        with concurrent.futures.ThreadPoolExecutor(len(builds)) as builders, \
                concurrent.futures.ThreadPoolExecutor(len(tests)) as runs:
            started = [builders.submit(build_then_run, directory)
                       for directory in sorted(builds, key=total_cost, reverse=True)]
            for future in started:
                for run_future in future.result():
                    run_future.result()
    write_times(times)

    passed = failed = known = 0
    for test in tests:
        name = test["name"]
        if name in skipped:
            print(f"{'NOT RUN (after a failure)':30s} {name}")
            continue
        if name in results:
            ok, log, seconds, seed = results[name]
            where = os.path.relpath(log, ROOT)
            if seed is not None:
                where += f"  reset seed {seed}"
        else:
            ok, where, seconds = False, "build failed", 0.0
        if ok:
            passed += 1
            status = "PASS" if test["expect"] == "pass" else "PASS (listed as known issue)"
        elif test["expect"] == "known":
            known += 1
            status = "KNOWN ISSUE (fails, listed)"
        else:
            failed += 1
            status = "FAIL"
        print(f"{status:30s} {name:40s} {seconds:7.1f} s  {where}")

    if known:
        print(f"{known} known-issue tests failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
