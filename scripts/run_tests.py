#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the Verilator test list
# =============================================================================
"""Usage: run_tests.py [--list FILE] [--jobs N] [--timeout S] [PATTERN ...]"""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "tests")

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-CFLAGS", "-O1",
]

PASS_LINE = re.compile(r"^TEST PASSED checks=(\d+)", re.MULTILINE)
ERROR_LINE = re.compile(r"%Error|Assertion failed|TEST FAILED|%Fatal", re.MULTILINE)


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


def build_dir(test):
    key = f"{test['filelist']}|{test['top']}|{test['build']}"
    digest = hashlib.sha1(key.encode()).hexdigest()[:8]
    return os.path.join(BUILD, f"{test['top']}_{test['build']}_{digest}")


def build(test, jobs):
    directory = build_dir(test)
    os.makedirs(directory, exist_ok=True)
    log = os.path.join(directory, "build.log")
    command = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs),
               f"+define+CHT_BUILD_{test['build'].upper()}",
               "-f", test["filelist"], "--top-module", test["top"],
               "-Mdir", directory, "-o", "sim"]
    with open(log, "w") as out:
        result = subprocess.run(command, cwd=ROOT, stdout=out,
                                stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def run(test, timeout):
    directory = build_dir(test)
    log = os.path.join(directory, f"{test['name']}.log")
    command = [os.path.join(directory, "sim"), "+verilator+rand+reset+2",
               *test["plusargs"]]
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
    return passed, log, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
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

    # Builds
    builds = {}
    for test in tests:
        builds.setdefault(build_dir(test), test)
    build_ok = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, options.jobs // 2)) as pool:
        futures = {pool.submit(build, test, 2): directory
                   for directory, test in builds.items()}
        for future in concurrent.futures.as_completed(futures):
            ok, log = future.result()
            build_ok[futures[future]] = ok
            if not ok:
                print(f"BUILD FAILED {os.path.relpath(log, ROOT)}")

    # Runs
    results = {}
    runnable = [test for test in tests if build_ok[build_dir(test)]]
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = {pool.submit(run, test, options.timeout): test["name"]
                   for test in runnable}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()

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
