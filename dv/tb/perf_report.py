#!/usr/bin/env python3
"""Summarize the perf runs of the top-level harness against the stated targets."""

import os
import re
import sys

IPC_TARGET = 3.5
COND_TARGET = 96.0
RETURN_TARGET = 99.0
DROP_LIMIT = 1.0
IPC_PROGRAMS = {"straight", "shortloop"}
RETURN_PROGRAMS = {"recurse"}


def parse(path):
    """Return the perf fields and the verdict of one log."""
    fields, verdict = None, None
    with open(path) as handle:
        for line in handle:
            if line.startswith("perf: "):
                fields = dict(item.split("=", 1) for item in line.split()[1:])
            elif re.match(r"^(PASS|FAIL) ", line):
                verdict = line.strip()
    return fields, verdict


def share(part, whole):
    """Percentage of whole that part is not, or None without a whole."""
    return 100.0 * (whole - part) / whole if whole else None


def shown(value, width):
    """A percentage, or n/a, right-aligned."""
    return f"{value:{width - 1}.2f}%" if value is not None else f"{'n/a':>{width}}"


def main():
    problems = []
    unmet = []
    rows = []
    for path in sys.argv[1:]:
        fields, verdict = parse(path)
        if fields is None or verdict is None:
            problems.append(f"{path}: no perf line or verdict")
            continue
        if not verdict.startswith("PASS"):
            problems.append(f"{path}: {verdict}")
        rows.append(fields)
    if not rows:
        problems.append("no perf logs")

    print(f"{'program':<10} {'test':<9} {'ipc':>5} {'steady':>6} {'cond misses (warm)':>20} {'cond acc':>9} "
          f"{'ret acc':>8} {'ret in reach':>12} {'reach acc':>9} {'updates':>8} {'drops':>6} {'drop %':>7} "
          f"{'MISP c/i/r/o/d':>20}")
    for row in rows:
        name = row["program"]
        warm, warm_miss = int(row["cond_warm"]), int(row["cond_warm_miss"])
        ret_all, ret_all_miss = int(row["ret"]), int(row["ret_miss"])
        ret, ret_miss = int(row["ret_within"]), int(row["ret_within_miss"])
        updates, drops = int(row.get("updates", 0)), int(row.get("drops", 0))
        cond_acc = share(warm_miss, warm)
        ret_all_acc = share(ret_all_miss, ret_all)
        ret_acc = share(ret_miss, ret)
        drop_share = 100.0 * drops / updates if updates else 0.0
        ipc = float(row["ipc"])
        steady = float(row["steady_ipc"])
        misp = "/".join(row[key] for key in ("misp_cond", "misp_indirect", "misp_return",
                                             "misp_other", "misp_decode"))
        print(f"{name:<10} {row['test']:<9} {ipc:5.2f} {steady:6.2f} "
              f"{warm_miss:>9} of {warm:<8} {shown(cond_acc, 9)} {shown(ret_all_acc, 8)} "
              f"{ret_miss:>4} of {ret:<5} {shown(ret_acc, 9)} {updates:>8} {drops:>6} {drop_share:6.2f}% "
              f"{misp:>20}")

        # Compare with the targets
        # The throughput target applies away from the refill after a back-end redirect
        if row["test"] == "perf_ipc" and name in IPC_PROGRAMS and steady < IPC_TARGET:
            problems.append(f"{name}: {steady:.2f} instructions per cycle away from redirects, "
                            f"target {IPC_TARGET}")
        if row["test"] == "perf" and cond_acc is not None and cond_acc < COND_TARGET:
            unmet.append(f"{name}: conditional accuracy {cond_acc:.2f}% after the warmup, "
                         f"target {COND_TARGET}%")
        if row["test"] == "perf" and name in RETURN_PROGRAMS and (ret_acc is None or ret_acc < RETURN_TARGET):
            text = "n/a" if ret_acc is None else f"{ret_acc:.2f}%"
            unmet.append(f"{name}: return accuracy within the 32-entry reach {text}, target {RETURN_TARGET}%")

        # Flag a program that loses more than 1% of its updates at the full queue
        if "updates" not in row:
            problems.append(f"{name}: the log has no update counts")
        elif drop_share > DROP_LIMIT:
            unmet.append(f"{name}: {drops} of {updates} updates dropped ({drop_share:.2f}%), "
                         f"above {DROP_LIMIT}%")
        if row.get("update_drops") not in (None, "none") and int(row["update_drops"]) != drops:
            problems.append(f"{name}: UPDATE_DROPS reads {row['update_drops']}, the trace shows {drops} drops")

    # Accuracy targets and drop shares fail the report only when PERF_STRICT is set
    for problem in problems:
        print(f"perf: FAILED: {problem}")
    for target in unmet:
        print(f"perf: target not met: {target}")
    strict = os.environ.get("PERF_STRICT", "") not in ("", "0")
    print(f"perf: {len(rows)} runs, {len(problems)} failures, {len(unmet)} targets not met"
          f"{' (strict)' if strict else ''}")
    return 1 if problems or (strict and unmet) else 0


if __name__ == "__main__":
    sys.exit(main())
