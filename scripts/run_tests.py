#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the Verilator test list
# =============================================================================
"""Usage: run_tests.py [--list FILE] [--jobs N] [--timeout S] [--coverage] [PATTERN ...]"""

import argparse
import concurrent.futures
import contextlib
import fnmatch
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

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-CFLAGS", "-O1",
]
# Line coverage also counts the arms of if, case and ?: as branch points.
# Splitting the generated functions keeps the one that registers every
# point from taking minutes to compile. The cover points are bound into the
# RTL modules, and a bind to a module that a build lacks is ignored.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "500"]
COVERAGE_FILES = ["dv/coverage/coverage.vlt", "dv/coverage/cht_cover.sv"]

PASS_LINE = re.compile(r"^TEST PASSED checks=(\d+)", re.MULTILINE)
ERROR_LINE = re.compile(r"%Error|Assertion failed|TEST FAILED|%Fatal", re.MULTILINE)


class Cores:
    """Cores handed to the oldest request that fits in those free."""

    def __init__(self, total):
        self.free = total
        self.waiting = []
        self.condition = threading.Condition()

    def first_fit(self):
        for ticket, count in self.waiting:
            if count <= self.free:
                return ticket
        return None

    @contextlib.contextmanager
    def held(self, count):
        ticket = object()
        with self.condition:
            self.waiting.append((ticket, count))
            self.condition.wait_for(lambda: self.first_fit() is ticket)
            self.waiting.remove((ticket, count))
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


def build_dir(test, coverage):
    key = f"{test['filelist']}|{test['top']}|{test['build']}"
    if coverage:
        key += "|coverage"
    digest = hashlib.sha1(key.encode()).hexdigest()[:8]
    return os.path.join(BUILD, f"{test['top']}_{test['build']}_{digest}")


def build(test, jobs, coverage):
    directory = build_dir(test, coverage)
    os.makedirs(directory, exist_ok=True)
    log = os.path.join(directory, "build.log")
    command = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs),
               f"+define+CHT_BUILD_{test['build'].upper()}",
               "-f", test["filelist"], "--top-module", test["top"],
               "-Mdir", directory, "-o", "sim"]
    if coverage:
        command += COVERAGE_FLAGS + COVERAGE_FILES
    with open(log, "w") as out:
        result = subprocess.run(command, cwd=ROOT, stdout=out,
                                stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def run(test, timeout, coverage):
    directory = build_dir(test, coverage)
    log = os.path.join(directory, f"{test['name']}.log")
    command = [os.path.join(directory, "sim"), "+verilator+rand+reset+2",
               *test["plusargs"]]
    data = os.path.join(COVERAGE, f"{test['name']}.dat")
    failed_data = os.path.join(COVERAGE, "failed", f"{test['name']}.dat")
    if coverage:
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
    with open(log, "w") as out:
        out.write(text)
    match = PASS_LINE.search(text)
    passed = (code == 0 and match is not None and int(match.group(1)) > 0
              and ERROR_LINE.search(text) is None)

    # Only passing tests count towards coverage
    if coverage and not passed and os.path.exists(data):
        os.makedirs(os.path.dirname(failed_data), exist_ok=True)
        os.replace(data, failed_data)
    return passed, log, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--coverage", action="store_true",
                        default=os.environ.get("COVERAGE", "") not in ("", "0"))
    parser.add_argument("patterns", nargs="*")
    options = parser.parse_args()

    tests = read_list(options.list)
    if options.patterns:
        tests = [test for test in tests
                 if any(fnmatch.fnmatch(test["name"], pattern)
                        for pattern in options.patterns)]
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    coverage = options.coverage
    if coverage:
        os.makedirs(COVERAGE, exist_ok=True)
    builds = {}
    for test in tests:
        builds.setdefault(build_dir(test, coverage), []).append(test)

    # A build takes two cores and a run one. Each build's tests start as soon
    # as it is done, so runs fill the cores that later builds leave idle.
    # Every build uses make -j 2 whatever the job count, because the number
    # of generated files follows it and the compiler cache keys on them.
    cores = Cores(options.jobs)
    build_cores = min(2, options.jobs)
    results = {}

    def build_then_run(directory):
        with cores.held(build_cores):
            ok, log = build(builds[directory][0], 2, coverage)
        if not ok:
            print(f"BUILD FAILED {os.path.relpath(log, ROOT)}", flush=True)
            return []
        return [runs.submit(run_on_core, test) for test in builds[directory]]

    def run_on_core(test):
        with cores.held(1):
            results[test["name"]] = run(test, options.timeout, coverage)

    # Top-level builds are the slowest, so they go first
    order = sorted(builds, key=lambda directory: (builds[directory][0]["top"] != "tb_cht_tm",
                                                  builds[directory][0]["build"] != "large"))
    with concurrent.futures.ThreadPoolExecutor(len(builds)) as builders, \
            concurrent.futures.ThreadPoolExecutor(options.jobs) as runs:
        started = [builders.submit(build_then_run, directory) for directory in order]
        for future in started:
            for run_future in future.result():
                run_future.result()

    passed = failed = known = 0
    for test in tests:
        name = test["name"]
        if name in results:
            ok, log, seconds = results[name]
            where = os.path.relpath(log, ROOT)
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
