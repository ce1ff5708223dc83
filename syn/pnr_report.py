#!/usr/bin/env python3
"""Summarize the make pnr runs as a Markdown table, one row per unit."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
NICKNAME = "ath_rsu"
CORNERS = ("WC", "BC")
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
BOUND = (" A slack marked >= is a lower bound, because the flow reported only the worst"
         " path over both corners.")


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
    return value


def report_section(text, title, source):
    # Sections of the report_metrics output are framed by lines of '=' and '-'
    match = re.search(rf"^finish {re.escape(title)}\n-+\n(.*?)(?=^=+$|\Z)", text, re.M | re.S)
    if not match:
        raise Missing(f"section '{title}' is missing from {source}")
    return match.group(1)


def worst_path(text, check):
    section = report_section(text, f"report_checks -path_delay {check}", "6_finish.rpt")
    corner = re.search(r"^(?:Corner|Scene): (\S+)", section, re.M)
    slack = re.search(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)", section, re.M)
    if not corner or not slack:
        raise Missing(f"worst {check} path in 6_finish.rpt cannot be parsed")
    return corner.group(1), float(slack.group(1))


def corner_slacks(finish, text, kind, check):
    """Slack per corner and where it came from."""
    keys = {corner: f"finish__timing__{kind}__ws__corner:{corner}" for corner in CORNERS}
    if all(key in finish for key in keys.values()):
        return {corner: (metric(finish, key, "6_report.json"), "") for corner, key in keys.items()}

    # The stock flow writes the worst slack over all corners only. The report's
    # worst path names its corner, and the other corner can only be bounded.
    overall = metric(finish, f"finish__timing__{kind}__ws", "6_report.json")
    corner, slack = worst_path(text, check)
    if corner not in CORNERS:
        raise Missing(f"worst {check} path in 6_finish.rpt is at unknown corner {corner}")
    if abs(slack - overall) > 0.01 + 1e-4 * abs(overall):
        raise Missing(f"worst {check} slack {slack} in 6_finish.rpt differs from "
                      f"finish__timing__{kind}__ws {overall}")
    return {other: (overall, "" if other == corner else ">= ") for other in CORNERS}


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
    finish = read_json(logs / "6_report.json")
    route = read_json(logs / "5_2_route.json")
    text = read_text(reports / "6_finish.rpt")
    units = read_json(logs / "2_1_floorplan.json").get("run__flow__platform__time_units")
    if units != "1ps":
        raise Missing(f"2_1_floorplan.json gives time units {units}, not 1ps")

    drc = metric(route, "detailedroute__route__drc_errors", "5_2_route.json")
    overflow = route_overflow(logs)
    setup = corner_slacks(finish, text, "setup", "max")
    hold = corner_slacks(finish, text, "hold", "min")
    tns = metric(finish, "finish__timing__setup__tns", "6_report.json")

    failures = [name for name, bad in (
        ("global route overflow", overflow != 0), ("DRC violations", drc != 0),
        ("negative setup slack", any(slack < 0 for slack, _ in setup.values())),
        ("negative hold slack", any(slack < 0 for slack, _ in hold.values()))) if bad]
    if failures:
        print(f"pnr_report: {unit}: {', '.join(failures)}", file=sys.stderr)
    passed = not failures
    slacks = [f"{bound}{slack:.1f}" for slack, bound in
              [setup["WC"], setup["BC"]]] + [f"{tns:.1f}"] + [
              f"{bound}{slack:.1f}" for slack, bound in [hold["WC"], hold["BC"]]]
    row = [unit,
           f"{metric(finish, 'finish__design__instance__count__stdcell', '6_report.json'):,}",
           f"{metric(finish, 'finish__design__instance__count__macros', '6_report.json'):,}",
           f"{metric(finish, 'finish__design__instance__area', '6_report.json'):,.0f}",
           f"{100 * metric(finish, 'finish__design__instance__utilization', '6_report.json'):.1f}%",
           str(drc), str(overflow)] + slacks + ["pass" if passed else "FAIL"]
    return row, passed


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
    args = parser.parse_args()

    rows = []
    failed = []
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
    note = (NOTE_FP16 if args.payload_fp16 else NOTE) + (BOUND if ">=" in text else "")
    print(text + "\n\n" + note)
    if args.readme:
        update_readme(args.readme, note + "\n\n" + text, args.payload_fp16)
    if failed:
        print(f"pnr_report: failed: {' '.join(failed)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
