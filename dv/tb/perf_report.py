#!/usr/bin/env python3
"""Summarize the perf runs of the top-level harness against the stated targets."""

import os
import re
import sys

IPC_TARGET = 3.5
COND_TARGET = 96.0
RETURN_TARGET = 99.0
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
          f"{'ret in reach':>12} {'ret acc':>8} {'MISP c/i/r/o/d':>20}")
    for row in rows:
        warm, warm_miss = int(row["cond_warm"]), int(row["cond_warm_miss"])
        ret, ret_miss = int(row["ret_within"]), int(row["ret_within_miss"])
        cond_acc = 100.0 * (warm - warm_miss) / warm if warm else None
        ret_acc = 100.0 * (ret - ret_miss) / ret if ret else None
        ipc = float(row["ipc"])
        steady = float(row["steady_ipc"])
        misp = "/".join(row[key] for key in ("misp_cond", "misp_indirect", "misp_return",
                                             "misp_other", "misp_decode"))
        print(f"{row['program']:<10} {row['test']:<9} {ipc:5.2f} {steady:6.2f} "
              f"{warm_miss:>9} of {warm:<8} {cond_acc if cond_acc is not None else float('nan'):8.2f}% "
              f"{ret_miss:>4} of {ret:<5} {ret_acc if ret_acc is not None else float('nan'):7.2f}% {misp:>20}")

        # Compare with the targets
        name = row["program"]
        # The throughput target applies away from the refill after a back-end redirect
        if row["test"] == "perf_ipc" and name in IPC_PROGRAMS and steady < IPC_TARGET:
            problems.append(f"{name}: {steady:.2f} instructions per cycle away from redirects, "
                            f"target {IPC_TARGET}")
        if row["test"] == "perf" and cond_acc is not None and cond_acc < COND_TARGET:
            unmet.append(f"{name}: conditional accuracy {cond_acc:.2f}% after the warmup, "
                         f"target {COND_TARGET}%")
        if row["test"] == "perf" and name in RETURN_PROGRAMS and (ret_acc is None or ret_acc < RETURN_TARGET):
            shown = "n/a" if ret_acc is None else f"{ret_acc:.2f}%"
            unmet.append(f"{name}: return accuracy within the 32-entry reach {shown}, target {RETURN_TARGET}%")

    # Accuracy targets fail the report only when PERF_STRICT is set
    for problem in problems:
        print(f"perf: FAILED: {problem}")
    for target in unmet:
        print(f"perf: target not met: {target}")
    strict = os.environ.get("PERF_STRICT", "") not in ("", "0")
    print(f"perf: {len(rows)} runs, {len(problems)} failures, {len(unmet)} accuracy targets not met"
          f"{' (strict)' if strict else ''}")
    return 1 if problems or (strict and unmet) else 0


if __name__ == "__main__":
    sys.exit(main())
