#!/usr/bin/env python3
"""Sum merged Verilator coverage per RTL file and unit, and list the cover points."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

# Verilator comments of the points that are one arm of a decision
BRANCH_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def fail(message):
    print(f"coverage: error: {message}", file=sys.stderr)
    sys.exit(1)


def parse_lines(spec):
    lines = set()
    for item in spec.split(","):
        if not item:
            continue
        first, _, last = item.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# Read the points, summing the instances of one source location
def read_points(path):
    points = defaultdict(int)
    spans = {}
    with open(path, encoding="utf-8") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text.rstrip("\n"))
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"],
                   fields.get("o", ""))
            points[key] += int(match.group(2))
            spans[key] = parse_lines(fields.get("S", ""))
    return points, spans


# Read "file:first[-last] reason" and "cover:Name reason" entries
def read_exclusions(path, files):
    ranges, waived = [], {}
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+):(\S+)\s+(\S.*)", line)
            if not match or len(match.group(3).split()) < 3:
                fail(f"{path}:{number}: expected 'file:first[-last] reason' with a reason")
            where, what, reason = match.groups()
            if where == "cover":
                waived[what] = reason
                continue
            if where not in files:
                fail(f"{path}:{number}: {where} is not in the file list")
            first, _, last = what.partition("-")
            ranges.append([where, int(first), int(last or first), reason, number, 0])
    return ranges, waived


def excluded(ranges, name, line):
    for entry in ranges:
        if entry[0] == name and entry[1] <= line <= entry[2]:
            entry[5] += 1
            return True
    return False


def compress(numbers):
    numbers, parts = sorted(numbers), []
    for n in numbers:
        if parts and parts[-1][1] == n - 1:
            parts[-1][1] = n
        else:
            parts.append([n, n])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in parts)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(hit, total):
    share = f"{percent(hit, total):6.1f}%" if total else f"{'-':>7}"
    return f"{share} {hit:>5}/{total:<5}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data")
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    args = parser.parse_args()

    with open(args.filelist, encoding="utf-8") as text:
        files = [line.strip() for line in text if line.strip() and not line.startswith("#")]
    points, spans = read_points(args.data)
    ranges, waived = read_exclusions(args.exclusions, files)
    print(f"coverage: {len(points)} points read from {args.data}")

    # Sum lines and branches per file
    line_count = {name: defaultdict(int) for name in files}
    branches = {name: {} for name in files}
    covers = {}
    for key, count in points.items():
        name, line, column, kind, comment = key
        if kind == "user":
            covers[(comment, name, line)] = count
        if name not in line_count or kind not in ("line", "branch"):
            continue
        if excluded(ranges, name, line):
            continue
        for number in spans[key]:
            if not excluded(ranges, name, number):
                line_count[name][number] = max(line_count[name][number], count)
        if kind == "branch" or comment in BRANCH_COMMENTS:
            branches[name][(line, column, comment)] = count

    # Print the table and the uncovered places
    totals = [0, 0, 0, 0]
    print(f"{'File':28} {'Lines':<19} {'Branches':<19}")
    with open(args.uncovered, "w", encoding="utf-8") as uncovered:
        for name in files:
            lines, arms = line_count[name], branches[name]
            row = [sum(1 for c in lines.values() if c), len(lines),
                   sum(1 for c in arms.values() if c), len(arms)]
            totals = [a + b for a, b in zip(totals, row)]
            if not lines and not arms:
                print(f"{name:28} no coverage points")
                continue
            print(f"{name:28} {cell(row[0], row[1])} {cell(row[2], row[3])}")
            missed = [n for n, c in lines.items() if not c]
            if missed:
                uncovered.write(f"{name} lines: {compress(missed)}\n")
            for (line, column, comment), count in sorted(arms.items()):
                if not count:
                    uncovered.write(f"{name}:{line}:{column} branch {comment}\n")
    line_total, branch_total = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    print(f"{'Total':28} {cell(totals[0], totals[1])} {cell(totals[2], totals[3])}")

    # Sum the files of each unit, a file ol_x_y.sv counting towards ol_x.sv when that exists
    stems = [Path(name).stem for name in files]
    units = defaultdict(lambda: [0, 0, 0, 0])
    for name in files:
        stem = Path(name).stem
        unit = min((s for s in stems if stem == s or stem.startswith(s + "_")), key=len)
        lines, arms = line_count[name], branches[name]
        row = [sum(1 for c in lines.values() if c), len(lines),
               sum(1 for c in arms.values() if c), len(arms)]
        units[unit] = [a + b for a, b in zip(units[unit], row)]
    print(f"{'Unit':28} {'Lines':<19} {'Branches':<19}")
    for unit, row in units.items():
        if row[1] or row[3]:
            print(f"{unit:28} {cell(row[0], row[1])} {cell(row[2], row[3])}")

    # Check the exclusions
    ok = True
    for name, first, last, reason, number, used in ranges:
        where = f"{name}:{first}" + (f"-{last}" if last != first else "")
        print(f"coverage: excluded {where} ({used} points and lines): {reason}")
        if not used:
            print(f"coverage: exclusion on line {number} matches nothing", file=sys.stderr)
            ok = False

    # List the cover points
    print(f"coverage: {len(covers)} cover points")
    for (label, name, line), count in sorted(covers.items(), key=lambda item: item[0][2]):
        state = "hit" if count else ("WAIVED" if label in waived else "MISSED")
        note = f"  ({waived[label]})" if label in waived and not count else ""
        print(f"  {state:6} {count:9}  {label}  {name}:{line}{note}")
        if not count and label not in waived:
            ok = False
    for label in sorted(set(waived) - {key[0] for key in covers}):
        print(f"coverage: waived cover point {label} does not exist", file=sys.stderr)
        ok = False
    if not covers:
        print("coverage: no cover points found in the data", file=sys.stderr)
        ok = False

    # Judge against the goal
    if not totals[1] or not totals[3]:
        print("coverage: no line or branch points found for the file list", file=sys.stderr)
        ok = False
    met = line_total >= args.goal and branch_total >= args.goal
    print(f"coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, goal {args.goal:.0f}%: "
          f"{'met' if met else 'NOT MET'}")
    return 0 if met and ok else 1


if __name__ == "__main__":
    sys.exit(main())
