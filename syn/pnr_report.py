#!/usr/bin/env python3
"""Summarize the make pnr runs as a Markdown table, one row per unit."""

import argparse
import json
import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
NICKNAME = "ath_rsu"
CORNERS = ("WC", "BC")
# OpenSTA gives a slack of about 1e30 where no path is constrained
NO_PATH = 1e9
# The FP16 build's table has markers of its own
MARKS = {False: ("<!-- pnr table start -->", "<!-- pnr table end -->"),
         True: ("<!-- pnr fp16 table start -->", "<!-- pnr fp16 table end -->")}
HEADER = ("Unit", "Cells", "Macros", "Area (um^2)", "Utilization", "DRC",
          "GR overflow", "Setup WNS WC", "Setup WNS BC", "Setup TNS",
          "Hold WNS WC", "Hold WNS BC", "Result")
NOTE = ("Each unit laid out on its own by `make pnr` (OpenROAD flow, ASAP7, 2,604 ps"
        " clock, corners WC and BC). Slack in ps.")
NOTE_FP16 = ("The FP16 build's units whose RTL depends on the build, each laid out on its own by"
             " `make pnr PAYLOAD_FP16=1` (OpenROAD flow, ASAP7, 2,604 ps clock, corners WC and"
             " BC). Slack in ps.")


class Missing(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise Missing(f"{path.name} is missing")
    try:
        return json.loads(path.read_text())
    except ValueError as error:
        raise Missing(f"{path.name} cannot be parsed: {error}")


def read_text(path):
    if not path.is_file():
        raise Missing(f"{path.name} is missing")
    return path.read_text(errors="replace")


def metric(metrics, key, source):
    value = metrics.get(key)
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise Missing(f"{key} is missing from {source}")
    if not math.isfinite(value):
        raise Missing(f"{key} is {value} in {source}")
    return value


def report_section(text, title):
    # Sections of the report_metrics output are framed by lines of '=' and '-'
    match = re.search(rf"^finish {re.escape(title)}\n-+\n(.*?)(?=^=+$|\Z)", text, re.M | re.S)
    if not match:
        raise Missing(f"section '{title}' is missing from 6_finish.rpt")
    return match.group(1)


def violation_counts(text):
    """Violating endpoints over both corners, from the report that the flow writes last."""
    counts = {}
    for check in ("setup", "hold"):
        section = report_section(text, f"{check}_violation_count")
        match = re.fullmatch(rf"{check} violation count (\d+)\s*", section)
        if not match:
            raise Missing(f"{check} violation count in 6_finish.rpt cannot be parsed")
        counts[check] = int(match.group(1))

    # The power of each corner closes the report, so a report cut short loses a corner
    power = report_section(text, "report_power")
    corners = re.findall(r"^Corner: (\S+)$", power, re.M)
    totals = re.findall(r"^Total(?:\s+\S+){4}\s+100\.0%$", power, re.M)
    if corners != list(CORNERS) or len(totals) != len(CORNERS):
        raise Missing(f"6_finish.rpt ends without the power of corners {' '.join(CORNERS)}")
    return counts


def corner_slacks(finish, kind):
    slacks = {}
    for corner in CORNERS:
        key = f"finish__timing__{kind}__ws__corner:{corner}"
        slack = metric(finish, key, "6_report.json")
        if abs(slack) >= NO_PATH:
            raise Missing(f"{key} is {slack}, no {kind} path is constrained at {corner}")
        slacks[corner] = slack
    return slacks


def flow_finished(work, unit):
    # make pnr-unit-NAME keeps the flow's output. A finished flow ends it with its table of
    # stage times, and a failed one with make's error line.
    text = read_text(work / f"{unit}.log")
    stopped = re.search(r"^make(?:\[\d+\])?: \*\*\* .*", text, re.M)
    if stopped:
        raise Missing(f"the flow stopped: {stopped.group(0)}")
    summary = text.rpartition("Elapsed/s")[2]
    if not (re.search(r"^6_report\s", summary, re.M)
            and re.search(r"^Total\s+\d+\s+\d+\s*\Z", summary, re.M)):
        raise Missing(f"{unit}.log does not end with the finished flow's stage times")


def route_overflow(logs):
    grt = read_text(logs / "5_1_grt.log")
    totals = re.findall(r"^Total\s+\d+\s+\d+\s+[\d.]+%\s+(\d+)\s*/\s*(\d+)\s*/\s*(\d+)", grt, re.M)
    if not totals:
        raise Missing("global route congestion total is missing from 5_1_grt.log")
    if "[ERROR GRT" in grt:
        raise Missing("5_1_grt.log reports a global route error")
    # The detailed route step stops the flow on any unrouted net
    if "Design has unrouted nets" in read_text(logs / "5_2_route.log"):
        raise Missing("5_2_route.log reports unrouted nets")
    return int(totals[-1][2])


def unit_row(work, unit):
    logs = work / "logs" / PLATFORM / NICKNAME / unit
    reports = work / "reports" / PLATFORM / NICKNAME / unit
    flow_finished(work, unit)
    finish = read_json(logs / "6_report.json")
    route = read_json(logs / "5_2_route.json")
    text = read_text(reports / "6_finish.rpt")
    units = read_json(logs / "2_1_floorplan.json").get("run__flow__platform__time_units")
    if units != "1ps":
        raise Missing(f"2_1_floorplan.json gives time units {units}, not 1ps")

    drc = metric(route, "detailedroute__route__drc_errors", "5_2_route.json")
    # The route step checks antennas last, and the last value of a repeated key is kept
    antennas = sum(metric(route, f"detailedroute__antenna__violating__{kind}", "5_2_route.json")
                   for kind in ("nets", "pins"))
    overflow = route_overflow(logs)
    setup = corner_slacks(finish, "setup")
    hold = corner_slacks(finish, "hold")
    violations = violation_counts(text)
    tns = metric(finish, "finish__timing__setup__tns", "6_report.json")

    failures = [name for name, bad in (
        ("global route overflow", overflow != 0), ("DRC violations", drc != 0),
        ("antenna violations", antennas != 0),
        ("negative setup slack", min(setup.values()) < 0 or violations["setup"] != 0),
        ("negative hold slack", min(hold.values()) < 0 or violations["hold"] != 0)) if bad]
    if failures:
        print(f"pnr_report: {unit}: {', '.join(failures)}", file=sys.stderr)
    passed = not failures
    slacks = [f"{setup['WC']:.1f}", f"{setup['BC']:.1f}", f"{tns:.1f}",
              f"{hold['WC']:.1f}", f"{hold['BC']:.1f}"]
    row = [unit,
           f"{metric(finish, 'finish__design__instance__count__stdcell', '6_report.json'):,}",
           f"{metric(finish, 'finish__design__instance__count__macros', '6_report.json'):,}",
           f"{metric(finish, 'finish__design__instance__area', '6_report.json'):,.0f}",
           f"{100 * metric(finish, 'finish__design__instance__utilization', '6_report.json'):.1f}%",
           str(drc), str(overflow)] + slacks + ["pass" if passed else "FAIL"]
    return row, passed


def top_units(path):
    """Units that the top instantiates, each with whether it takes PAYLOAD_FP16."""
    instance = re.compile(r"^[ \t]*(ath_\w+)\s*(?:#\s*\(((?:[^()]|\([^()]*\))*)\)\s*)?\w+\s*\(", re.M)
    return {match.group(1): "PAYLOAD_FP16" in (match.group(2) or "")
            for match in instance.finditer(path.read_text())}


def other_units(args):
    """Units of the top left out of the table. The FP16 block takes the FP32 layout of each
    unit without PAYLOAD_FP16, which must pass too."""
    units = top_units(args.top)
    if not units:
        sys.exit(f"pnr_report: no unit instances in {args.top}")
    failed = []
    for unit in sorted(set(units) - set(args.units)):
        if units[unit] or not args.payload_fp16 or not args.borrowed:
            print(f"pnr_report: {unit}: in the top but not among the units reported", file=sys.stderr)
            failed.append(unit)
            continue
        try:
            passed = unit_row(args.borrowed, unit)[1]
        except Missing as problem:
            print(f"pnr_report: {unit}: {problem}", file=sys.stderr)
            passed = False
        if not passed:
            print(f"pnr_report: {unit}: its FP32 layout fails", file=sys.stderr)
            failed.append(unit)
    return failed


def table(rows):
    lines = ["| " + " | ".join(HEADER) + " |", "|" + "---|" * len(HEADER)]
    lines += ["| " + " | ".join(row) + " |" for row in rows]
    return "\n".join(lines)


def update_readme(path, text, fp16):
    mark_start, mark_end = MARKS[fp16]
    readme = path.read_text()
    start = readme.find(mark_start)
    end = readme.find(mark_end)
    if start < 0 or end < start:
        sys.exit(f"pnr_report: {path} has no '{mark_start}' ... '{mark_end}' pair")
    start += len(mark_start)
    path.write_text(readme[:start] + "\n" + text + "\n" + readme[end:])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="WORK_HOME of the layout runs")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--readme", type=Path, help="write the table between the markers")
    parser.add_argument("--payload-fp16", action="store_true",
                        help="the FP16 build's layouts, written between their own markers")
    parser.add_argument("--top", type=Path, required=True,
                        help="the top's RTL, all of whose units must pass")
    parser.add_argument("--borrowed", type=Path,
                        help="WORK_HOME of the FP32 layouts that the FP16 block takes")
    args = parser.parse_args()

    rows = []
    failed = []
    failed += other_units(args)
    for unit in args.units:
        try:
            row, passed = unit_row(args.work, unit)
        except Missing as problem:
            print(f"pnr_report: {unit}: {problem}", file=sys.stderr)
            row, passed = [unit] + ["n/a"] * (len(HEADER) - 2) + ["ERROR"], False
        rows.append(row)
        if not passed:
            failed.append(unit)

    text = table(rows)
    note = NOTE_FP16 if args.payload_fp16 else NOTE
    print(text + "\n\n" + note)
    if args.readme:
        update_readme(args.readme, note + "\n\n" + text, args.payload_fp16)
    if failed:
        print(f"pnr_report: failed: {' '.join(failed)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
