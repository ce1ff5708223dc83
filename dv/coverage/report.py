#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator coverage file."""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

# Comments of the points that are one arm of a decision
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def parse_points(path):
    points = []
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ValueError(f"{path}:{number}: cannot parse: {line[:80]}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            raise ValueError(f"{path}:{number}: needs a file, a line range or /pattern/ and a reason")
        file, where, reason = fields
        if where.startswith("/") and where.endswith("/") and len(where) > 2:
            test = (lambda pattern: lambda number, text: pattern.search(text))(re.compile(where[1:-1]))
        elif re.fullmatch(r"\d+(-\d+)?", where):
            low, _, high = where.partition("-")
            test = (lambda low, high: lambda number, text: low <= number <= high)(int(low), int(high or low))
        else:
            raise ValueError(f"{path}:{number}: cannot parse the line range or pattern {where}")
        exclusions.append({"file": file, "where": where, "reason": reason, "test": test,
                           "lines": 0, "branches": 0})
    return exclusions


def ranges(numbers):
    numbers, spans = sorted(numbers), []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--sources", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("names", nargs="+")
    args = parser.parse_args()
    problems = []

    print("Coverage of rtl/*.sv over the FP32 and FP16 builds, measured by make coverage")
    print()
    print("Runs")
    for name in args.names:
        result = Path(args.runs, name + ".result")
        verdict, seconds = result.read_text().split() if result.exists() else ("NOT-RUN", "-")
        print(f"  {verdict:8} {name} ({seconds} s)")
        if verdict != "PASS":
            problems.append(f"run {name}: {verdict}")

    if not Path(args.data).is_file():
        print(f"\nno merged coverage data ({args.data})")
        return finish(problems + ["no coverage data"])
    points = parse_points(args.data)
    exclusions = read_exclusions(args.exclusions)
    sources = [s for s in Path(args.sources).read_text().split() if s.endswith(".sv")]
    text = {s: Path(s).read_text().splitlines() for s in sources}

    # Fold instances and runs into one count per source point
    counts = defaultdict(int)
    spans = {}
    for point in points:
        file = point.get("f", "")
        if file not in text or point.get("t") not in ("line", "branch"):
            continue
        key = (file, int(point["l"]), int(point.get("n", 0)), point.get("o", ""))
        counts[key] += point["count"]
        spans[key] = line_set(point.get("S", ""))

    def excluded_by(file, number):
        for exclusion in exclusions:
            if exclusion["file"] == file and number <= len(text[file]) \
                    and exclusion["test"](number, text[file][number - 1]):
                return exclusion
        return None

    # A point is excluded when every line it counts is, or, for an empty arm, its own line
    def point_exclusion(file, first, lines):
        found = [excluded_by(file, number) for number in sorted(lines or {first})]
        return found[0] if all(found) else None

    files = {s: {"lines": {}, "branches": {}, "excluded_lines": 0, "excluded_branches": 0} for s in sources}
    line_hits = defaultdict(lambda: defaultdict(list))
    for key, count in counts.items():
        file, first, _, comment = key
        exclusion = point_exclusion(file, first, spans[key])
        if comment in BRANCH_ARMS:
            if exclusion:
                exclusion["branches"] += 1
                files[file]["excluded_branches"] += 1
            else:
                files[file]["branches"][key] = count
        for number in spans[key]:
            line_hits[file][number].append(count)
    for file, lines in line_hits.items():
        for number, hits in lines.items():
            exclusion = excluded_by(file, number)
            if exclusion:
                exclusion["lines"] += 1
                files[file]["excluded_lines"] += 1
            else:
                files[file]["lines"][number] = max(hits)

    print()
    print(f"{'File':28} {'Lines':>16} {'Branches':>16} {'Excluded':>10}")
    totals = [0, 0, 0, 0]
    for file in sources:
        data = files[file]
        lines, branches = data["lines"], data["branches"]
        if not lines and not branches:
            if re.search(r"^\s*module\b", "\n".join(text[file]), re.M) and not data["excluded_lines"]:
                problems.append(f"{file}: a module with no coverage points")
            print(f"{file:28} {'no points':>16}")
            continue
        line_hit = sum(1 for c in lines.values() if c)
        branch_hit = sum(1 for c in branches.values() if c)
        totals = [a + b for a, b in zip(totals, (line_hit, len(lines), branch_hit, len(branches)))]
        print(f"{file:28} {line_hit:5}/{len(lines):<5} {percent(line_hit, len(lines)):5.1f}% "
              f"{branch_hit:5}/{len(branches):<5} {percent(branch_hit, len(branches)):5.1f}% "
              f"{data['excluded_lines']:4}/{data['excluded_branches']:<4}")
    line_total, branch_total = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    print(f"{'Total':28} {totals[0]:5}/{totals[1]:<5} {line_total:5.1f}% "
          f"{totals[2]:5}/{totals[3]:<5} {branch_total:5.1f}%")
    print("Excluded gives lines/branches. A branch is one arm of an if, case or ?:.")
    if totals[1] == 0 or totals[3] == 0:
        problems.append("no RTL lines or branches in the data")
    if line_total < args.minimum:
        problems.append(f"line coverage {line_total:.1f}% is below {args.minimum:g}%")
    if branch_total < args.minimum:
        problems.append(f"branch coverage {branch_total:.1f}% is below {args.minimum:g}%")

    print()
    print("Exclusions (lines/branches removed)")
    for exclusion in exclusions:
        print(f"  {exclusion['file']} {exclusion['where']} ({exclusion['lines']}/{exclusion['branches']}): "
              f"{exclusion['reason']}")
        if exclusion["file"] not in text:
            problems.append(f"exclusion names {exclusion['file']}, which is not an RTL source")
        elif exclusion["lines"] + exclusion["branches"] == 0:
            problems.append(f"exclusion {exclusion['file']} {exclusion['where']} matches nothing")
    if not exclusions:
        print("  none")

    print()
    print("Not covered (line numbers, then branches as line:arm)")
    for file in sources:
        lines = [n for n, c in files[file]["lines"].items() if not c]
        arms = sorted(f"{k[1]}:{k[3]}" for k, c in files[file]["branches"].items() if not c)
        arms.sort(key=lambda arm: int(arm.split(":")[0]))
        if lines or arms:
            print(f"  {file}: lines {ranges(lines) or '-'}")
            print(f"      branches {' '.join(arms) or '-'}")

    print()
    print("Cover points, hits summed over every run")
    covers = defaultdict(int)
    for point in points:
        if point.get("t") == "user":
            covers[point.get("o", "?")] += point["count"]
    for name in sorted(covers):
        print(f"  {name:28} {covers[name]:10}" + ("  not hit" if covers[name] == 0 else ""))
        if covers[name] == 0:
            problems.append(f"cover point {name} not hit")
    if not covers:
        problems.append("no cover points in the data")
    return finish(problems)


def finish(problems):
    print()
    for problem in problems:
        print(f"FAIL: {problem}")
    print("coverage: " + ("FAIL" if problems else "PASS"))
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"coverage: FAIL, the report could not be produced: {error}")
        sys.exit(1)
