#!/usr/bin/env python3
"""Tabulate the layout reports of make pnr, one row per hardened unit and one for the top."""

import argparse
import json
import re
import sys
from pathlib import Path

# Lines of a routed timing report (syn/timing.tcl), each with the fields it gives
REPORT_LINES = [
    ("design", r"Design \S+, clock clk_i at \d+ ps, final stage"),
    ("notes", r"Propagated clocks and extracted parasitics"),
    ("constraints", r"Constraints of \S+"),
    ("port_bits", r"\d+ data port bits, \d+ untimed by the SDC, \d+ held constant"),
    ("constraint_count", r"(Port bits without a minimum or maximum delay|"
     r"Port bits named in the SDC that the design lacks|Unconstrained endpoints)\s+\d+"),
    ("corner", r"Corner (?P<corner>WC|BC)"),
    ("setup", r"worst setup slack\s+(?P<setup>-?[\d.]+) ps"),
    ("tns", r"setup TNS\s+(?P<tns>-?[\d.]+) ps over (?P<failing>\d+) failing endpoints"),
    ("internal", r"worst internal slack\s+-?[\d.]+ ps"),
    ("hold", r"worst hold slack\s+(?P<hold>-?[\d.]+) ps"),
    ("title", r"(Worst setup paths.*|Failing endpoints by unit)"),
    ("path_head", r"Slack/ps\s+From unit\s+To unit\s+Startpoint -> endpoint"),
    ("path", r"-?[\d.]+\s+\S+\s+\S+\s+\S+ -> \S+"),
    ("unit_fail", r"\S+\s+\d+ endpoints, worst\s+-?[\d.]+ ps"),
    ("hold_title", r"Failing hold endpoints by unit, \d+ in all"),
    ("hold_fail", r"\S+\s+\d+ endpoints,\s+\d+ on macro pins, worst\s+-?[\d.]+ ps"),
    ("group_title",
     r"Failing (setup|hold) endpoints by start and end bus, \d+ groups, the worst \d+ listed"),
    ("group", r"\d+ endpoints, worst\s+-?[\d.]+ ps, \S+ -> \S+"),
    ("unit_head", r"Unit\s+Registers\s+Macros\s+Macro um2"),
    ("unit_row", r"\S+\s+\d+\s+\d+\s+[\d.]+"),
    ("cells", r"Standard cells (?P<cells>\d+) of [\d.]+ um2, macros (?P<macros>\d+) of [\d.]+ um2"),
    ("route", r"Unrouted nets (?P<unrouted>\d+), router DRC violations (?P<drc>\d+)"),
    ("result", r"Result: (?P<result>.+)"),
    ("trial", r"Trial with (?P<trial>floorplan|place) blocks, stopped before the GDS merge"),
    ("time", r"Run time (?P<time>\d+) s"),
]
REQUIRED = ["design", "constraints", "port_bits", "constraint_count", "setup", "tns", "hold", "cells",
            "route", "result", "time"]
PEAK_MEMORY = re.compile(r"Peak memory: (\d+)KB")


def fail(message):
    print(f"pnr-table: error: {message}", file=sys.stderr)
    sys.exit(1)


# Read a timing report, failing on any line it does not know
def read_report(path):
    if not path.is_file():
        fail(f"report {path} is missing")
    fields = {}
    corner = None
    found = set()
    last = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text:
            last = None
            continue
        for name, pattern in REPORT_LINES:
            match = re.fullmatch(pattern, text)
            if match:
                break
        else:
            # Take a missed port or endpoint group below its count in the constraints section
            if last == "constraint_count" or last == "constraint_group":
                last = "constraint_group"
                continue
            fail(f"{path}:{number}: unparsed line: {text}")
        last = name
        found.add(name)
        values = match.groupdict()
        if name == "corner":
            corner = values["corner"]
        elif name in ("setup", "tns", "hold"):
            if corner is None:
                fail(f"{path}:{number}: {name} outside a corner section")
            for key, value in values.items():
                fields[f"{corner}_{key}"] = value
        else:
            fields.update(values)
    missing = [name for name in REQUIRED if name not in found]
    for key in ("WC_setup", "WC_tns", "WC_hold", "BC_hold"):
        if key not in fields:
            missing.append(key)
    if missing:
        fail(f"{path} has no {', '.join(missing)} section")
    return fields


# Read the floorplan and finish metrics and the peak memory of every step
def read_flow(work, nickname):
    logs = work / "logs" / "asap7" / nickname / "base"
    metrics = logs / "6_report.json"
    if not metrics.is_file():
        fail(f"metrics {metrics} are missing")
    data = json.loads(metrics.read_text())
    for key in ("finish__design__core__area", "finish__design__instance__utilization"):
        if key not in data:
            fail(f"{metrics} has no {key}")
    peak = 0
    step_logs = sorted(path for path in logs.glob("*.log")
                       if re.match(r"\d_|generate_abstract\.log", path.name)
                       and not path.name.endswith(".tmp.log"))
    if not step_logs:
        fail(f"no step logs in {logs}")
    for log in step_logs:
        values = [int(value) for value in PEAK_MEMORY.findall(log.read_text(errors="replace"))]
        if not values:
            fail(f"{log} has no peak memory line")
        peak = max(peak, max(values))
    return data["finish__design__core__area"], data["finish__design__instance__utilization"], peak


# Say whether the layout met every check, and mark a top laid out with trial blocks
# A trial top has unrouted blocks whose insides are not timed, so it never reads as met alone.
def result_text(report):
    result = "met" if report["result"] == "every check met" else "not met"
    if "trial" in report:
        result = f"trial with {report['trial']} blocks, {result} at the top"
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="WORK_HOME of the layouts (build/pnr)")
    parser.add_argument("designs", nargs="+", help="units and top to list")
    args = parser.parse_args()

    header = ("Design", "Revision", "Cells", "Macros", "Core um2", "Util %", "WC WNS ps",
              "WC TNS ps", "WC hold ps", "BC hold ps", "Unrouted", "DRC", "Peak GB", "Time s", "Result")
    rows = []
    for design in args.designs:
        print(f"pnr-table: reading {design}", file=sys.stderr)
        nickname = design if design == "ol_bpu" else f"ol_bpu_{design}"
        report = read_report(args.work / f"{design}.txt")
        revision_file = args.work / f"{design}.revision"
        if not revision_file.is_file():
            fail(f"{revision_file} is missing")
        core, utilization, peak = read_flow(args.work, nickname)
        rows.append((design, revision_file.read_text().strip(), report["cells"], report["macros"],
                     f"{core:.0f}", f"{100 * utilization:.1f}", report["WC_setup"],
                     report["WC_tns"], report["WC_hold"], report["BC_hold"], report["unrouted"], report["drc"],
                     f"{peak / 1024 / 1024:.1f}", report["time"],
                     result_text(report)))

    widths = [max(len(str(row[column])) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).rjust(width) for value, width in zip(row, widths)))


if __name__ == "__main__":
    main()
