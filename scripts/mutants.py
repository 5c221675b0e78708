#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line and patch RTL mutants
# =============================================================================
"""Usage:
  mutants.py draw UNIT COUNT TEST [--seed NAME] [--since REV]
                                                  append COUNT rows for UNIT,
                                                  from lines changed since REV
  mutants.py run [--jobs N] [ID ...]              run the rows of enabled units
  mutants.py relocate                             follow rows whose line moved
The table dv/mutants/mutants.tsv holds deliberate test bugs. Each is applied to
a copy of the repository under build/mutants/, never to the product. A row
whose file is a patch under dv/mutants/ is applied with git apply, for a bug
that needs more than one line. A row that its test does not kill passes only
if dv/mutants/proofs/rowID.eqy proves the copy equivalent to the product with
eqy, or if the row is waived.
"""

import concurrent.futures
import csv
import fnmatch
import os
import re
import shutil
import subprocess
import sys

import run_tests

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
ENABLED = os.path.join(ROOT, "dv", "mutants", "enabled_units")
PROOFS = os.path.join(ROOT, "dv", "mutants", "proofs")
WORK = os.path.join(ROOT, "build", "mutants")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# Fixed operator list, tried in this order from a per-row starting point
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    ("'0", "'1"),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|\?|valid|ready|state|enable|busy|"
                     r"empty|full|done|grant|advance|pending|due")
# Declarations and reset branches carry no behaviour worth a mutant
SKIP = re.compile(r"^\s*(//|localparam|parameter|typedef|input|output|import|"
                  r"module|endmodule|`|end\b|begin\b|\)|assign\s+\w+\s*=\s*'0;|"
                  r"if\s*\(\s*!\s*rst_n\s*\))")


# Units that share a directory with another are told apart by file name
UNIT_FILES = {
    "damper": ("regulator", "cht_damper"),
    "regulator": ("regulator", "cht_regulator"),
}


def changed_lines(path, revision):
    # New-side line numbers of the hunks of git diff against the revision
    result = subprocess.run(["git", "diff", "-U0", revision, "--", path], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(first, first + count))
    return numbers


def candidate_lines(unit, since=None):
    folder, prefix = UNIT_FILES.get(unit, (unit, "cht_"))
    directory = os.path.join(ROOT, "rtl", folder)
    lines = []
    for name in sorted(os.listdir(directory)):
        if not name.endswith(".sv") or not name.startswith(prefix):
            continue
        path = os.path.join("rtl", folder, name)
        changed = changed_lines(path, since) if since else None
        skipping = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                if text.startswith("`ifndef SYNTHESIS"):
                    skipping = True
                if skipping:
                    if text.startswith("`endif"):
                        skipping = False
                    continue
                code = text.split("//", 1)[0]
                if SKIP.match(code) or not code.strip():
                    continue
                if changed is not None and number not in changed:
                    continue
                if any(old in mutable(code, old) for old, _ in OPERATORS):
                    lines.append((path, number, text.rstrip("\n")))
    return lines


def mutable(code, old):
    # Keep "!" away from "!=" and nonblocking "<=" away from compares
    if old == "!":
        return re.sub(r"!=", "  ", code)
    return code


def mutate(text, start):
    code, _, comment = text.partition("//")
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(start + step) % len(OPERATORS)]
        masked = mutable(code, old)
        position = masked.find(old)
        if position >= 0:
            changed = code[:position] + new + code[position + len(old):]
            return changed + (("//" + comment) if comment else "")
    return None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")),
            delimiter="\t")]


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs. Each row is applied to a copy of the\n")
        handle.write("# repository and run against its test, never to the product.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuffled(items, seed):
    source = os.path.join(WORK, "random_source")
    os.makedirs(WORK, exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * (1 + 4096 // max(1, len(seed)))).encode() * 64)
    text = "\n".join(str(index) for index in range(len(items)))
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                            capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def draw(unit, count, test, seed, since):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    lines = [line for line in candidate_lines(unit, since)
             if (line[0], str(line[1])) not in taken]
    control = shuffled([line for line in lines if CONTROL.search(line[2])], seed)
    other = shuffled([line for line in lines if not CONTROL.search(line[2])], seed)
    wanted_control = (count + 1) // 2
    picks = control[:wanted_control] + other[:count - wanted_control]
    if len(picks) < count:
        picks += control[wanted_control:wanted_control + count - len(picks)]
    if len(picks) < count:
        spare = count - wanted_control
        picks += other[spare:spare + count - len(picks)]
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for path, number, text in picks:
        new = mutate(text, next_id)
        rows.append(dict(id=str(next_id), unit=unit, file=path, line=str(number),
                         kind="control" if CONTROL.search(text) else "data",
                         old=text.strip(), new=new.strip(), test=test, waiver=""))
        next_id += 1
    write_table(rows)
    print(f"drew {len(picks)} rows for {unit}")


def apply_patch(row, folder, check=False):
    # The ceiling keeps git from finding the repository around build/, whose
    # top it would take the patch's paths from
    command = ["git", "apply"] + (["--check"] if check else [])
    environment = dict(os.environ, GIT_CEILING_DIRECTORIES=os.path.dirname(folder))
    result = subprocess.run(command + [os.path.join(ROOT, row["file"])], cwd=folder,
                            env=environment, capture_output=True, text=True)
    return result.returncode == 0


def run_one(row):
    copy = os.path.join(WORK, f"m{row['id']}")
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for part in ("rtl", "dv", "scripts", "sw"):
        if os.path.isdir(os.path.join(ROOT, part)):
            shutil.copytree(os.path.join(ROOT, part), os.path.join(copy, part))
    if row["file"].endswith(".patch"):
        if not apply_patch(row, copy):
            return row, "patch does not apply"
    else:
        path = os.path.join(copy, row["file"])
        with open(path) as handle:
            lines = handle.read().split("\n")
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            return row, "line gone"
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        with open(path, "w") as handle:
            handle.write("\n".join(lines))

    # A test listed as a known issue fails anyway, so it cannot kill
    names = [test["name"] for test in run_tests.read_list(run_tests.LIST)
             if fnmatch.fnmatch(test["name"], row["test"]) and test["expect"] == "pass"]
    if not names:
        return row, "no test"
    if os.path.exists(run_tests.TIMES):
        os.makedirs(os.path.join(copy, "build", "tests"))
        shutil.copy(run_tests.TIMES, os.path.join(copy, "build", "tests"))
    result = subprocess.run([sys.executable, "scripts/run_tests.py", "--jobs", "1",
                             "--timeout", "300", "--first-failure", *names], cwd=copy,
                            capture_output=True, text=True)
    output = result.stdout
    if "BUILD FAILED" in output:
        return row, "does not build"
    if "wall-clock time-out" in open_logs(copy):
        return row, "time-out (no kill)"
    if result.returncode != 0:
        return row, "killed"
    return row, prove(row, copy)


def prove(row, copy):
    config = os.path.join(PROOFS, f"row{row['id']}.eqy")
    if not os.path.exists(config):
        return "survived"
    if not shutil.which("eqy"):
        return "survived, eqy missing"

    # The proof reads the product under gold/ and the copy under gate/
    folder = os.path.join(copy, "proof")
    os.makedirs(folder)
    os.symlink(os.path.join(ROOT, "rtl"), os.path.join(folder, "gold"))
    os.symlink(os.path.join(copy, "rtl"), os.path.join(folder, "gate"))
    try:
        result = subprocess.run(["eqy", "-j", "1", "-d", "work", config], cwd=folder,
                                capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return "survived, proof timed out"
    if result.returncode == 0 and os.path.exists(os.path.join(folder, "work", "PASS")):
        return "proved equivalent"
    return "survived, proof failed"


def open_logs(copy):
    text = ""
    for base, _, names in os.walk(os.path.join(copy, "build", "tests")):
        for name in names:
            if name.endswith(".log"):
                with open(os.path.join(base, name), errors="replace") as handle:
                    text += handle.read()
    return text


def run(ids, jobs):
    rows = read_table()
    enabled = set()
    if os.path.exists(ENABLED):
        with open(ENABLED) as handle:
            enabled = {line.split("#")[0].strip() for line in handle} - {""}
    selected = [row for row in rows if row["unit"] in enabled
                and (not ids or row["id"] in ids)]
    if not selected:
        print("no mutant selected")
        print("0 passed, 1 failed")
        return 1
    killed = failed = 0
    # Most of a row is verilation and one test, each on one core, because its
    # build takes the unchanged objects from the compiler cache
    with concurrent.futures.ThreadPoolExecutor(max(1, jobs)) as pool:
        for row, outcome in pool.map(run_one, selected):
            waived = outcome == "survived" and bool(row["waiver"])
            ok = outcome in ("killed", "proved equivalent") or waived
            killed += ok
            failed += not ok
            note = f"waived: {row['waiver']}" if waived else outcome
            print(f"mutant {row['id']:>3} {row['unit']:14s} {row['file']}:{row['line']}"
                  f"  {note}")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def relocate():
    rows = read_table()
    for row in rows:
        if row["file"].endswith(".patch"):
            if not apply_patch(row, ROOT, check=True):
                print(f"mutant {row['id']}: patch no longer applies")
            continue
        with open(os.path.join(ROOT, row["file"])) as handle:
            lines = [line.strip() for line in handle.read().split("\n")]
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index] == row["old"]:
            continue
        # Only a line whose text appears exactly once can be followed
        matches = [number for number, text in enumerate(lines, 1) if text == row["old"]]
        if len(matches) == 1:
            print(f"mutant {row['id']}: line {row['line']} moved to {matches[0]}")
            row["line"] = str(matches[0])
        elif matches:
            print(f"mutant {row['id']}: text found on {len(matches)} lines, row left at "
                  f"line {row['line']} to be set by hand")
        else:
            print(f"mutant {row['id']}: line gone")
    write_table(rows)
    return 0


def main():
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        seed = sys.argv[sys.argv.index("--seed") + 1] if "--seed" in sys.argv else "chamois"
        since = sys.argv[sys.argv.index("--since") + 1] if "--since" in sys.argv else None
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4], seed, since)
        return 0
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        ids = sys.argv[2:]
        jobs = os.cpu_count() or 2
        if "--jobs" in ids:
            position = ids.index("--jobs")
            jobs = int(ids[position + 1])
            del ids[position:position + 2]
        return run(ids, jobs)
    if len(sys.argv) == 2 and sys.argv[1] == "relocate":
        return relocate()
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
