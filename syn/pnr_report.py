#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout results table from the flow's reports
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

STEPS = [
    ("1_synth", "synth"),
    ("2_1_floorplan", "floorplan"),
    ("3_3_place_gp", "global place"),
    ("3_5_place_dp", "detail place"),
    ("4_1_cts", "cts"),
    ("5_1_grt", "global route"),
    ("5_2_route", "detail route"),
    ("5_3_fillcell", "route"),
    ("5_4_route_sta", "route timing"),
]

COLUMNS = [
    ("design", "Design"),
    ("stage", "Stage"),
    ("cells", "Cells"),
    ("macros", "Macros"),
    ("core_area", "Core (um^2)"),
    ("utilization", "Util"),
    ("setup_wns", "Setup WNS WC"),
    ("setup_tns", "Setup TNS WC"),
    ("hold_wns", "Hold WNS BC"),
    ("hold_tns", "Hold TNS BC"),
    ("unrouted", "Unrouted"),
    ("drc", "DRC"),
    ("wall", "Wall (min)"),
    ("memory", "Peak (GiB)"),
]


class MissingSection(Exception):
    pass


def need(match, what, path):
    if match is None or match is False:
        raise MissingSection(f"{path}: no {what}")
    return match


def step_done(log):
    return log.exists() and "Elapsed time:" in log.read_text(errors="replace")


# A hard macro's run ends with the flow's final steps and its abstract
ABSTRACT_STEPS = [
    ("6_1_fill", "fill"),
    ("6_report", "final report"),
    ("generate_abstract", "abstract"),
]


def stage_reached(logs, reports, steps):
    reached = "none"
    stopped = None
    for step, name in steps:
        log = logs / f"{step}.log"
        # The timing step runs outside the flow's timer and leaves its summary
        if step == "5_4_route_sta":
            done = (reports / "route_timing.txt").exists()
        else:
            done = step_done(log)
        if done:
            reached = name
        else:
            tmp = logs / f"{step}.tmp.log"
            if log.exists() or tmp.exists():
                stopped = name
            break
    return reached, stopped


def synth_cells(reports):
    path = reports / "synth_stat.txt"
    text = need(path.exists() and path.read_text(errors="replace"), "synth_stat.txt", path)
    # A kept hierarchy ends with its totals, a flat netlist has one module
    section = text.split("=== design hierarchy ===")[-1]
    counts = re.findall(r"^\s+(\d+)\s+\S+\s+cells$", section, re.M)
    need(counts or None, "cell count", path)
    return int(counts[-1])


def metric(logs, step, key):
    path = logs / f"{step}.json"
    data = json.loads(need(path.exists() and path.read_text(), f"{step}.json", path))
    return need(data.get(key), key, path)


def route_timing(reports):
    path = reports / "route_timing.txt"
    text = need(path.exists() and path.read_text(), "route_timing.txt", path)
    values = {}
    for check, corner, kind in [
        ("setup", "WC", "wns"),
        ("setup", "WC", "tns"),
        ("hold", "BC", "wns"),
        ("hold", "BC", "tns"),
        ("setup", "BC", "wns"),
        ("hold", "WC", "wns"),
    ]:
        found = need(
            re.search(rf"^{check}\s+{corner}\s+{kind}\s+(-?[\d.]+)$", text, re.M),
            f"{check} {corner} {kind}",
            path,
        )
        values[f"{check}_{corner}_{kind}"] = float(found.group(1))
    unrouted = need(re.search(r"^unrouted_nets\s+(\d+)$", text, re.M), "unrouted_nets", path)
    values["unrouted"] = int(unrouted.group(1))
    return values


def run_time(logs):
    for name in ("pnr_time.txt", "pnr.log"):
        path = logs / name
        if not path.exists():
            continue
        text = path.read_text(errors="replace")
        wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
        memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
        if wall and memory:
            seconds = 0.0
            for part in wall.group(1).split(":"):
                seconds = seconds * 60 + float(part)
            return seconds / 60, int(memory.group(1)) / 1024 / 1024
    raise MissingSection(f"{logs}: no wall time or peak memory")


def abstract_files(results, design):
    block = design.rsplit("_", 1)[0]
    for name in (f"{block}.lef", f"{block}_WC.lib", f"{block}_BC.lib", "6_final.gds"):
        need((results / name).exists() or None, name, results)


def design_row(build, design, abstract):
    logs = build / "logs/asap7" / design / "base"
    reports = build / "reports/asap7" / design / "base"
    row = {"design": design}
    steps = STEPS + ABSTRACT_STEPS if abstract else STEPS
    reached, stopped = stage_reached(logs, reports, steps)
    # A step that left a log is failed only once the run has returned
    rc_file = logs / "pnr_rc.txt"
    ended = rc_file.exists() and rc_file.read_text().strip() != "0"
    if stopped is None:
        row["stage"] = reached
    else:
        row["stage"] = f"{reached}, {stopped} {'failed' if ended else 'not finished'}"
    names = [name for _, name in steps]
    done = names.index(reached) + 1 if reached in names else 0
    timed = done > names.index("route timing")
    complete = done == len(names)

    if step_done(logs / "1_synth.log"):
        row["cells"] = f"{synth_cells(reports):,}"
    if step_done(logs / "2_1_floorplan.log"):
        row["macros"] = metric(logs, "2_1_floorplan", "floorplan__design__instance__count__macros")
    if step_done(logs / "5_1_grt.log"):
        row["core_area"] = f"{metric(logs, '5_1_grt', 'globalroute__design__core__area'):,.0f}"
        utilization = metric(logs, "5_1_grt", "globalroute__design__instance__utilization")
        row["utilization"] = f"{100 * utilization:.0f} %"
    if step_done(logs / "5_2_route.log"):
        row["drc"] = metric(logs, "5_2_route", "detailedroute__route__drc_errors")
        if row["drc"] is None:
            raise MissingSection(f"{logs}: no DRC count")
    if complete and abstract:
        abstract_files(build / "results/asap7" / design / "base", design)
    if timed:
        timing = route_timing(reports)
        row["setup_wns"] = f"{timing['setup_WC_wns']:.0f}"
        row["setup_tns"] = f"{timing['setup_WC_tns']:.0f}"
        row["hold_wns"] = f"{timing['hold_BC_wns']:.0f}"
        row["hold_tns"] = f"{timing['hold_BC_tns']:.0f}"
        row["unrouted"] = timing["unrouted"]
        row["passed"] = (
            complete
            and row["drc"] == 0
            and timing["unrouted"] == 0
            and min(timing[key] for key in timing if key.endswith("wns")) >= 0
        )
    else:
        row["passed"] = False
    try:
        wall, memory = run_time(logs)
        row["wall"] = f"{wall:.0f}"
        row["memory"] = f"{memory:.1f}"
    except MissingSection:
        if timed:
            raise
    return row


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", type=Path)
    parser.add_argument("designs", nargs="+")
    parser.add_argument("--abstract", action="append", default=[], help="a hard macro's run")
    args = parser.parse_args()
    rows = []
    errors = []
    for design in args.designs:
        try:
            rows.append(design_row(args.build, design, design in args.abstract))
        except MissingSection as error:
            errors.append(str(error))
            rows.append({"design": design, "stage": "report incomplete", "passed": False})

    # Fields a run did not reach are shown as a dash, never as zero
    table = [[title for _, title in COLUMNS]]
    for row in rows:
        table.append([str(row.get(key, "-")) for key, _ in COLUMNS])
    widths = [max(len(line[column]) for line in table) for column in range(len(COLUMNS))]
    for line in table:
        print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())

    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    failed = [row["design"] for row in rows if not row["passed"]]
    if failed:
        print(f"not signed off: {' '.join(failed)}", file=sys.stderr)
    sys.exit(1 if errors or failed else 0)


if __name__ == "__main__":
    main()
