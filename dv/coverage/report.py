#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from a merged Verilator coverage file."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict

TARGET = 90.0
KINDS = {"line", "branch", "user"}


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# Read the points, summing every instance and build of one source point. A user point keeps its
# build, which the page names, so that each build option shows its own count.
def read_points(path):
    points = defaultdict(int)
    spans = {}
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                fail(f"{path}:{number}: cannot parse '{text[:80]}'")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            if fields.get("t") not in KINDS or not {"f", "l", "n", "o"} <= fields.keys():
                fail(f"{path}:{number}: unexpected point {fields}")
            key = (fields["f"], int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
            if fields["t"] == "user":
                key += (fields.get("page", ""),)
            points[key] += int(match.group(2))
            spans[key] = parse_lines(fields["S"]) if fields.get("S") else {int(fields["l"])}
    if not points:
        fail(f"{path} holds no coverage points")
    return points, spans


# Read the exclusions, each a file pattern, a line range, a kind and a reason
def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S+)\s+(.*)", text)
            if not match or len(match.group(5).split()) < 4:
                fail(f"{path}:{number}: expected 'file[:line[-line]] kind reason', with a reason")
            pattern, first, last, kind, reason = match.groups()
            first = int(first) if first else None
            rules.append({"pattern": pattern, "first": first, "last": int(last or first or 0),
                          "kind": kind, "reason": reason, "where": f"{path}:{number}", "used": 0})
    return rules


def excluded(rules, key):
    file, line, _, kind, comment = key[:5]
    for rule in rules:
        if not fnmatch.fnmatch(file, rule["pattern"]):
            continue
        if rule["first"] is not None and not rule["first"] <= line <= rule["last"]:
            continue
        if rule["kind"] in ("all", kind, comment):
            rule["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--user", required=True)
    args = parser.parse_args()

    points, spans = read_points(args.data)
    rules = read_exclusions(args.exclusions)

    # Keep the RTL points that no rule excludes
    kept = {key: count for key, count in points.items()
            if key[0].startswith("rtl/") and not excluded(rules, key)}
    for rule in rules:
        if not rule["used"]:
            fail(f"{rule['where']}: exclusion '{rule['pattern']}' matches no point, update it")

    # A source line is covered when every line point on it was reached
    line_state = {}
    branches = defaultdict(lambda: [0, 0])
    missed = defaultdict(set)
    for key, count in kept.items():
        file, line, _, kind = key[:4]
        if kind == "line":
            for number in spans[key]:
                line_state[(file, number)] = line_state.get((file, number), True) and count > 0
        elif kind == "branch":
            branches[file][1] += 1
            branches[file][0] += count > 0
        if kind != "user" and count == 0:
            missed[file].update(spans[key] if kind == "line" else {line})
    lines = defaultdict(lambda: [0, 0])
    for (file, _), state in line_state.items():
        lines[file][1] += 1
        lines[file][0] += state

    # Print the table
    print(f"{'file':32} {'lines':>15} {'':>7} {'branches':>15} {'':>7}")
    totals = [0, 0, 0, 0]
    for file in sorted(set(lines) | set(branches)):
        line_hit, line_total = lines[file]
        branch_hit, branch_total = branches[file]
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        print(f"{file:32} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):6.1f}% "
              f"{branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}%")
    line_cover = percent(totals[0], totals[1])
    branch_cover = percent(totals[2], totals[3])
    print(f"{'total':32} {totals[0]:>6}/{totals[1]:<6} {line_cover:6.1f}% "
          f"{totals[2]:>6}/{totals[3]:<6} {branch_cover:6.1f}%")
    print(f"coverage: lines {line_cover:.1f}% (target {TARGET:.0f}%), "
          f"branches {branch_cover:.1f}% (target {TARGET:.0f}%), "
          f"{sum(rule['used'] for rule in rules)} points excluded by {len(rules)} rules")

    # Group the missed lines of each file into runs, largest first
    groups = []
    for file, numbers in missed.items():
        run = []
        for number in sorted(numbers):
            if run and number > run[-1] + 1:
                groups.append((file, run))
                run = []
            run.append(number)
        groups.append((file, run))
    groups.sort(key=lambda group: (-len(group[1]), group[0], group[1][0]))
    with open(args.uncovered, "w", encoding="utf-8") as report:
        for file, run in groups:
            with open(file, encoding="utf-8") as source:
                text = source.read().splitlines()
            report.write(f"{file}:{run[0]}-{run[-1]} ({len(run)} lines)\n")
            for number in range(run[0], run[-1] + 1):
                report.write(f"  {number:5} {text[number - 1]}\n")
    print(f"coverage: {len(groups)} groups of missed lines written to {args.uncovered}")

    # List the user cover points of the RTL and the testbench
    with open(args.user, "w", encoding="utf-8") as report:
        for key, count in sorted(points.items()):
            if key[3] == "user":
                report.write(f"{count:>10} {key[0]}:{key[1]} {key[5]} {key[4]}\n")

    if line_cover < TARGET or branch_cover < TARGET:
        fail("below target")
    print("coverage: target met")


if __name__ == "__main__":
    main()
