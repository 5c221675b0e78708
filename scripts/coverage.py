#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge test coverage, check RTL and cover point targets
# =============================================================================
"""Usage: coverage.py [--data DIR] [--exclusions FILE] [--plan FILE] [--waivers GLOB]"""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TARGET = 90.0
TYPES = ("line", "branch")

RECORD = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s*(\w+)\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)$")
EXCLUSION = re.compile(r"^(rtl/\S+\.sv)\s+((?:\w+\+)?\d+(?:-\d+)?|synthesis-off)\s+"
                       r"(line|branch|both)(?::(\w+))?\s+(\S.*)$")
PLAN_ROW = re.compile(r"^(c_\w+)\s+\S")
WAIVER = re.compile(r"^(\S+)\s+(\S.*)$")
COVER_LABEL = re.compile(r"\b(c_\w+)\s*:\s*cover\b")
FUNCTIONAL = ("user", "covergroup")


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed coverage record")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            # Covergroup bins carry their name in h and have no comment
            required = ("f", "l", "t", "h", "bin") if fields.get("t") == "covergroup" \
                else ("f", "l", "t", "o")
            for key in required:
                if key not in fields:
                    raise ValueError(f"{path}:{number}: record without field {key}")
            fields["count"] = int(match.group(2))
            fields["record"] = text
            points.append(fields)
    return points


def tool_summary(path):
    result = subprocess.run(["verilator_coverage", "--report", "summary", path],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"verilator_coverage --report failed: {result.stderr.strip()}")
    totals = {}
    for text in result.stdout.splitlines():
        match = SUMMARY.match(text)
        if match:
            totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return totals


def read_exclusions(path):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = EXCLUSION.match(text)
            if not match:
                raise ValueError(f"{path}:{number}: expected FILE [FUNCTION+]LINES|synthesis-off "
                                 "line|branch|both[:ARM] REASON")
            span = match.group(2)
            region = span == "synthesis-off"
            first = last = 0
            if not region:
                # NAME+A-B counts lines from the header of function NAME, so
                # the row follows the function when lines above it move
                anchor, _, offsets = span.rpartition("+")
                first, _, last = offsets.partition("-")
                first, last = int(first), int(last or first)
                if anchor:
                    base = function_line(match.group(1), anchor, f"{path}:{number}")
                    first, last = base + first, base + last
            rows.append(dict(file=match.group(1), span=span, region=region,
                             first=first, last=last,
                             kinds=TYPES if match.group(3) == "both" else (match.group(3),),
                             arm=match.group(4), reason=match.group(5), matched=0,
                             where=f"{os.path.basename(path)}:{number}"))
    return rows


def function_line(path, name, where):
    header = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*\(")
    found = []
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, 1):
            if header.match(text):
                found.append(number)
    if len(found) != 1:
        raise ValueError(f"{where}: function {name} found {len(found)} times in {path}")
    return found[0]


def synthesis_off_lines(path):
    # Lines between `ifndef SYNTHESIS and its `endif hold assertions and
    # their shadow models only
    lines = set()
    depth = 0
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, 1):
            if depth == 0:
                if text.startswith("`ifndef SYNTHESIS"):
                    depth = 1
                continue
            if re.match(r"\s*`if(n)?def\b", text):
                depth += 1
            elif re.match(r"\s*`endif\b", text):
                depth -= 1
            if depth > 0:
                lines.add(number)
    return lines


def excludes(row, path, line, kind, arm, regions):
    if kind not in row["kinds"] or not fnmatch.fnmatch(path, row["file"]):
        return False
    if row["arm"] and arm != row["arm"]:
        return False
    if row["region"]:
        if path not in regions:
            regions[path] = synthesis_off_lines(path)
        return line in regions[path]
    return row["first"] <= line <= row["last"]


def read_plan(path):
    # Cover point names are the first column of the test plan's cover table
    names = []
    with open(path) as handle:
        for text in handle:
            match = PLAN_ROW.match(text)
            if match:
                names.append(match.group(1))
    return names


def read_waivers(paths):
    rows = {}
    for path in paths:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.strip()
                if not text or text.startswith("#"):
                    continue
                where = f"{os.path.basename(path)}:{number}"
                match = WAIVER.match(text)
                if not match:
                    raise ValueError(f"{where}: expected NAME REASON")
                name = match.group(1)
                if name in rows:
                    raise ValueError(f"{where}: {name} is already waived at {rows[name]['where']}")
                rows[name] = dict(reason=match.group(2), where=where)
    return rows


def source_labels():
    # Cover point labels of the bound cover files, which every coverage
    # build compiles
    labels = {}
    pattern = os.path.join(ROOT, "dv", "coverage", "cht_cover*.sv")
    for path in sorted(glob.glob(pattern)):
        with open(path) as handle:
            for name in COVER_LABEL.findall(handle.read()):
                labels[name] = os.path.relpath(path, ROOT)
    return labels


def functional_name(point):
    return point["h"] if point["t"] == "covergroup" else point["o"]


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "rtl"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--exclusions",
                        default=os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    parser.add_argument("--plan", default=os.path.join(ROOT, "doc", "test_plan.rst"))
    parser.add_argument("--waivers",
                        default=os.path.join(ROOT, "dv", "coverage", "functional_waivers*.txt"))
    options = parser.parse_args()

    passed = failed = 0

    def result(ok, text):
        nonlocal passed, failed
        passed += ok
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL':5s} {text}")

    # Merge
    inputs = sorted(path for path in glob.glob(os.path.join(options.data, "*.dat"))
                    if not os.path.basename(path).startswith("merged"))
    if not inputs:
        print(f"no coverage data in {os.path.relpath(options.data, ROOT)}; "
              "run make test COVERAGE=1 first")
        print("0 passed, 1 failed")
        return 1
    merged = os.path.join(options.data, "merged.dat")
    command = ["verilator_coverage", "--write", merged, *inputs]
    merge = subprocess.run(command, capture_output=True, text=True)
    if merge.returncode != 0 or not os.path.exists(merged):
        print(f"verilator_coverage --write failed: {merge.stderr.strip()}")
        print("0 passed, 1 failed")
        return 1
    print(f"merged {len(inputs)} test data files into {os.path.relpath(merged, ROOT)}")

    try:
        points = read_points(merged)
        exclusions = read_exclusions(options.exclusions)
        plan_names = read_plan(options.plan)
        waiver_files = sorted(glob.glob(options.waivers))
        waivers = read_waivers(waiver_files)
        labels = source_labels()
    except (OSError, ValueError) as error:
        print(error)
        print("0 passed, 1 failed")
        return 1

    # RTL points, and a cross-check of the parse against the tool's own count
    rtl = [point for point in points
           if point["f"].startswith("rtl/") and point["t"] in TYPES]
    rtl_data = os.path.join(options.data, "merged_rtl.dat")
    with open(rtl_data, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for point in rtl:
            handle.write(point["record"] + "\n")
    try:
        totals = tool_summary(rtl_data)
    except RuntimeError as error:
        print(error)
        print("0 passed, 1 failed")
        return 1
    for kind in TYPES:
        mine = (sum(1 for p in rtl if p["t"] == kind and p["count"] > 0),
                sum(1 for p in rtl if p["t"] == kind))
        result(totals.get(kind) == mine,
               f"{kind} points read from merged data match verilator_coverage "
               f"({mine[0]}/{mine[1]} against {totals.get(kind)})")

    # Each build and instance carries its own copy of a point, so points are
    # joined on source position and a point is hit when any copy was hit
    joined = {}
    for point in rtl:
        key = (point["f"], int(point["l"]), point.get("n", ""), point["t"], point["o"])
        joined[key] = joined.get(key, 0) + point["count"]

    # Exclusions. A row that names lines claims that they cannot be reached,
    # so a hit on one of them fails it.
    excluded = {}
    regions = {}
    for key, count in joined.items():
        path, line, _, kind, arm = key
        for row in exclusions:
            if excludes(row, path, line, kind, arm, regions):
                row["matched"] += 1
                excluded[key] = row
                if count > 0 and not row["region"]:
                    row.setdefault("hit", []).append(f"{path}:{line} {kind}")
    for row in exclusions:
        span = f"{row['file']} {row['span']}"
        if row["matched"] == 0:
            result(False, f"exclusion {row['where']} ({span}) matches no coverage point")
        elif row.get("hit"):
            result(False, f"exclusion {row['where']} ({span}) covers points that were hit: "
                   + ", ".join(row["hit"][:4]))

    # Figures per unit and overall
    units = {}
    missed = []
    for key, count in sorted(joined.items()):
        if key in excluded:
            continue
        path, line, _, kind, comment = key
        figures = units.setdefault(unit_of(path), {k: [0, 0] for k in TYPES})
        figures[kind][1] += 1
        if count > 0:
            figures[kind][0] += 1
        else:
            missed.append(f"{path}:{line}\t{kind}\t{comment}")
    overall = {k: [sum(u[k][0] for u in units.values()),
                   sum(u[k][1] for u in units.values())] for k in TYPES}

    print()
    print(f"{'unit':16s} {'lines':>16s} {'branches':>16s}")
    for unit in sorted(units):
        cells = [f"{percent(*units[unit][k]):5.1f}% {units[unit][k][0]:4d}/{units[unit][k][1]:<4d}"
                 for k in TYPES]
        print(f"{unit:16s} {cells[0]:>16s} {cells[1]:>16s}")
    cells = [f"{percent(*overall[k]):5.1f}% {overall[k][0]:4d}/{overall[k][1]:<4d}" for k in TYPES]
    print(f"{'all':16s} {cells[0]:>16s} {cells[1]:>16s}")
    print(f"{len(excluded)} points excluded by {len(exclusions)} rows of "
          f"{os.path.relpath(options.exclusions, ROOT)}")
    print()

    measured = {key[0] for key in joined}
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True)):
        name = os.path.relpath(path, ROOT)
        if name not in measured:
            print(f"note  {name} has no coverage point in any test build")

    missed_path = os.path.join(options.data, "missed.txt")
    with open(missed_path, "w") as handle:
        handle.write("\n".join(missed) + ("\n" if missed else ""))
    print(f"{len(missed)} points never hit, listed in {os.path.relpath(missed_path, ROOT)}")

    for kind in TYPES:
        value = percent(*overall[kind])
        result(overall[kind][1] > 0 and value >= TARGET,
               f"RTL {kind} coverage {value:.1f}% against {TARGET:.0f}%")

    # Functional cover points and covergroup bins. Copies of a point in other
    # instances, builds and tests are summed by name.
    covers = {}
    for point in points:
        if point["t"] in FUNCTIONAL:
            name = functional_name(point)
            covers[name] = covers.get(name, 0) + point["count"]

    print()
    if not waiver_files:
        result(False, f"no waiver file matches {os.path.relpath(options.waivers, ROOT)}")
    for name in sorted(set(labels) - set(covers)):
        result(False, f"cover point {name} of {labels[name]} is not in the coverage data")
    for name, row in sorted(waivers.items()):
        if name not in covers:
            result(False, f"waiver {row['where']} names {name}, which is no cover point "
                   "in the coverage data")
        elif covers[name] > 0:
            result(False, f"waiver {row['where']} names {name}, which was hit "
                   f"{covers[name]} times")
    absent = sorted(set(labels) - set(covers))
    missed_covers = sorted(name for name, count in covers.items()
                           if count == 0 and name not in waivers)
    for name in missed_covers:
        result(False, f"cover point {name} never hit and not waived")
    hit = sum(1 for count in covers.values() if count > 0)
    waived = sum(1 for name in covers if name in waivers and covers[name] == 0)
    total = len(covers) + len(absent)
    print(f"{total} functional cover points and bins, {hit} hit, {waived} waived, "
          f"{len(missed_covers)} missed, {len(absent)} not in the data")
    for name in sorted(covers):
        if name in waivers and covers[name] == 0:
            print(f"waived {name}: {waivers[name]['reason']}")
    result(bool(covers) and not missed_covers and not absent,
           f"every functional cover point hit or waived ({hit} hit, {waived} waived "
           f"of {total})")

    # Cover point tables of the test plan
    if not plan_names:
        result(False, f"no cover point table in {os.path.relpath(options.plan, ROOT)}")
    for name in plan_names:
        if name not in covers and name not in labels:
            result(False, f"cover point {name} of the test plan is not in the coverage data")
    for name in sorted(set(covers) - set(plan_names)):
        if name.startswith("c_"):
            print(f"note  cover point {name} is not listed in the test plan")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
