#!/usr/bin/env python3
"""Summarize the perf runs of the top-level harness against the stated targets."""

import argparse
import os
import re
import subprocess
import sys

IPC_TARGET = 3.5
COND_TARGET = 96.0
RETURN_TARGET = 99.0
DROP_LIMIT = 1.0
IPC_PROGRAMS = {"straight", "shortloop", "lockloop", "tenloop"}
RETURN_PROGRAMS = {"recurse"}
READS_TARGET = 30.0
ACCESS_PROGRAMS = ["fir", "qmac"]
WAYPRED_PROGRAMS = [("perf_ipc", "straight"), ("perf", "dense")]
FULL_CTRL = 0x3FF
PLAIN_CTRL = 0x27F
NO_WAYPRED_CTRL = 0x1FF
NO_LPBUF_CTRL = 0x37F
RESIDENT_PROGRAMS = ["ubtbloop", "tenloop"]


def parse(path):
    """Return the perf fields, the worst branches and the verdict of one log."""
    fields, verdict, branches = None, None, []
    with open(path) as handle:
        for line in handle:
            if line.startswith("perf: "):
                fields = dict(item.split("=", 1) for item in line.split()[1:])
            elif line.startswith("perf_branch: "):
                branches.append(dict(item.split("=", 1) for item in line.split()[1:]))
            elif re.match(r"^(PASS|FAIL) ", line):
                verdict = line.strip()
    if fields is not None:
        fields["branches"] = branches
    return fields, verdict


def locate(addr2line, elf, addresses, problems):
    """Function and file:line of each address, from the ELF's symbols and debug data."""
    if not addresses:
        return {}
    try:
        result = subprocess.run([addr2line, "-f", "-s", "-e", elf] + addresses, capture_output=True,
                                text=True, check=True)
    except (OSError, subprocess.CalledProcessError) as error:
        problems.append(f"{elf}: {addr2line} failed: {error}")
        return {}
    lines = result.stdout.splitlines()
    if len(lines) != 2 * len(addresses):
        problems.append(f"{elf}: {addr2line} gave {len(lines)} lines for {len(addresses)} addresses")
        return {}
    return {address: (lines[2 * index], lines[2 * index + 1]) for index, address in enumerate(addresses)}


def branch_report(rows, programs, addr2line, problems):
    """Print the ten conditional branches with the most misses after the warmup, per program."""
    print()
    print(f"Conditional branches with the most misses after the warmup, CTRL {FULL_CTRL:#x} or, for a program "
          f"without such a run, its own CTRL value, with their share of the program's misses")
    seen = set()
    for row in sorted(rows, key=lambda row: ctrl_of(row) != FULL_CTRL):
        name = row["program"]
        if name in seen:
            continue
        seen.add(name)
        if ctrl_of(row) != FULL_CTRL:
            name = f"{name} (CTRL {ctrl_of(row):#x})"
        total = int(row["cond_warm_miss"])
        if total == 0:
            print(f"{name}: no conditional miss after the warmup")
            continue
        branches = row["branches"]
        if not branches:
            problems.append(f"{name}: {total} conditional misses after the warmup but no perf_branch lines")
            continue
        elf = os.path.join(programs, row["program"] + ".elf")
        where = locate(addr2line, elf, [branch["pc"] for branch in branches], problems)
        print(f"{name}: {total} misses in {int(row['cond_warm'])} conditional branches")
        print(f"  {'pc':>10} {'misses':>7} {'share':>6} {'executed':>9} {'accuracy':>8}  function, source line")
        for branch in branches:
            misses, executed = int(branch["misses"]), int(branch["executed"])
            function, source = where.get(branch["pc"], ("?", "?"))
            print(f"  {branch['pc']:>10} {misses:7d} {100.0 * misses / total:5.1f}% {executed:9d} "
                  f"{shown(share(misses, executed), 8)}  {function}, {source}")


def share(part, whole):
    """Percentage of whole that part is not, or None without a whole."""
    return 100.0 * (whole - part) / whole if whole else None


def shown(value, width):
    """A percentage, or n/a, right-aligned."""
    return f"{value:{width - 1}.2f}%" if value is not None else f"{'n/a':>{width}}"


def ctrl_of(row):
    """The CTRL value of a run, 0x3FF when the log does not say."""
    return int(row.get("ctrl", "3ff"), 16)


def ratio(row, numerator, denominator):
    """numerator / denominator of a row, or None when either counter is missing or zero."""
    top, bottom = row.get(numerator, "none"), row.get(denominator, "none")
    if "none" in (top, bottom) or int(bottom) == 0:
        return None
    return int(top) / int(bottom)


def find(rows, test, name, ctrl):
    """The row of one test, program and CTRL value, or None."""
    for row in rows:
        if row["test"] == test and row["program"] == name and ctrl_of(row) == ctrl:
            return row
    return None


def access_report(rows, problems, unmet):
    """Print array reads per retired instruction with the loop buffer and filtering off and on."""
    print()
    print(f"Array reads per retired instruction, CTRL {PLAIN_CTRL:#x} (LPBUF and FILTER clear) against "
          f"{FULL_CTRL:#x}, target at least {READS_TARGET:.0f}% lower at the same conditional misses after "
          f"the warmup")
    print(f"{'program':<10} {'reads/insn off':>14} {'reads/insn on':>13} {'reduction':>9} "
          f"{'warm misses off':>18} {'warm misses on':>18} {'lpbuf insns':>11}  result")
    for name in ACCESS_PROGRAMS:
        plain, full = find(rows, "perf", name, PLAIN_CTRL), find(rows, "perf", name, FULL_CTRL)
        if plain is None or full is None:
            problems.append(f"{name}: no perf run at CTRL {PLAIN_CTRL:#x} and {FULL_CTRL:#x}")
            continue
        off, on = ratio(plain, "reads", "commit_insns"), ratio(full, "reads", "commit_insns")
        if off is None or on is None:
            problems.append(f"{name}: the array read or COMMIT_INSNS counters are missing")
            continue
        if int(plain["cond_warm"]) == 0 or int(full["cond_warm"]) == 0:
            problems.append(f"{name}: no conditional branch after the warmup, so the accuracy is not compared")
            continue
        if plain.get("lpbuf_insns", "none") != "0":
            problems.append(f"{name}: the run at CTRL {PLAIN_CTRL:#x} reports {plain.get('lpbuf_insns', 'none')} "
                            f"instructions from the loop buffer, expected 0")
        reduction = 100.0 * (off - on) / off if off else 0.0
        same = plain["cond_warm_miss"] == full["cond_warm_miss"]
        met = reduction >= READS_TARGET and same
        misses_off = f"{plain['cond_warm_miss']} of {plain['cond_warm']}"
        misses_on = f"{full['cond_warm_miss']} of {full['cond_warm']}"
        print(f"{name:<10} {off:14.3f} {on:13.3f} {reduction:8.1f}% {misses_off:>18} {misses_on:>18} "
              f"{full.get('lpbuf_insns', 'none'):>11}  {'met' if met else 'NOT MET'}")
        if reduction < READS_TARGET:
            unmet.append(f"{name}: array reads per retired instruction {reduction:.1f}% lower with the loop "
                          f"buffer and filtering, target {READS_TARGET:.0f}%")
        if not same:
            unmet.append(f"{name}: conditional misses after the warmup {plain['cond_warm_miss']} with the loop "
                         f"buffer and filtering off, {full['cond_warm_miss']} with them on")


def ipc_report(rows, problems, unmet):
    """Print the throughput targets: straight-line code, micro-BTB loops, and a loop the loop buffer locks."""
    print()
    print(f"Instructions per cycle to decode, CTRL {FULL_CTRL:#x}, target {IPC_TARGET} away from redirects "
          f"(steady) and while the loop buffer delivers (locked)")
    print(f"{'program':<10} {'overall':>7} {'steady':>6} {'locked':>6} {'lpbuf insns':>11} {'of committed':>12}  result")
    for name, needs_lock in (("straight", False), ("shortloop", False), ("lockloop", True), ("tenloop", True)):
        row = find(rows, "perf_ipc", name, FULL_CTRL)
        if row is None:
            problems.append(f"{name}: no perf_ipc run at CTRL {FULL_CTRL:#x}, so its throughput is not measured")
            continue
        fields = ("ipc", "steady_ipc", "lpbuf_insns", "commit_insns") + (("locked_ipc",) if needs_lock else ())
        missing = [field for field in fields if row.get(field, "none") == "none"]
        if missing:
            problems.append(f"{name}: the perf line has no {', '.join(missing)}, so its throughput is not measured")
            continue
        overall, steady = float(row["ipc"]), float(row["steady_ipc"])
        lpbuf, committed = int(row["lpbuf_insns"]), int(row["commit_insns"])
        locked = float(row["locked_ipc"]) if needs_lock else None
        met = steady >= IPC_TARGET and (not needs_lock or (lpbuf > 0 and locked >= IPC_TARGET))
        result = "NOT MET" if not met else "met" if overall >= IPC_TARGET else "met away from redirects"
        locked_text = f"{locked:6.2f}" if locked is not None else f"{'n/a':>6}"
        print(f"{name:<10} {overall:7.2f} {steady:6.2f} {locked_text} {lpbuf:>11} "
              f"{100.0 * lpbuf / committed if committed else 0.0:11.1f}%  {result}")
        if needs_lock and lpbuf == 0:
            problems.append(f"{name}: the loop buffer delivered no instruction, so the locked-loop throughput "
                            f"is not measured")
        elif needs_lock and locked < IPC_TARGET:
            problems.append(f"{name}: {locked:.2f} instructions per cycle while the loop buffer delivers, "
                            f"target {IPC_TARGET}")
        if overall < IPC_TARGET:
            unmet.append(f"{name}: {overall:.2f} instructions per cycle over the whole run, {steady:.2f} away "
                         f"from redirects, target {IPC_TARGET}")


def resident_report(rows, problems, unmet):
    """Print the delivery rate after the warmup on loops resident in the micro-BTB."""
    print()
    print(f"Instructions per cycle to decode after the warmup on loops resident in the micro-BTB, CTRL "
          f"{NO_LPBUF_CTRL:#x} (LPBUF clear), target {IPC_TARGET} over the whole run after the warmup")
    print(f"{'program':<10} {'after warmup':>12} {'overall':>7} {'steady':>6} {'override s3':>11} "
          f"{'cond misses (warm)':>20}  result")
    for name in RESIDENT_PROGRAMS:
        row = find(rows, "perf_ipc", name, NO_LPBUF_CTRL)
        if row is None:
            problems.append(f"{name}: no perf_ipc run at CTRL {NO_LPBUF_CTRL:#x}, so its throughput is not measured")
            continue
        if row.get("warm_ipc", "none") == "none":
            problems.append(f"{name}: the perf line has no warm_ipc, so the rate after the warmup is not measured")
            continue
        if row.get("lpbuf_insns", "none") != "0":
            problems.append(f"{name}: {row.get('lpbuf_insns', 'none')} instructions from the loop buffer while "
                            f"CTRL.LPBUF was clear, expected 0")
        warm = float(row["warm_ipc"])
        misses = f"{row['cond_warm_miss']} of {row['cond_warm']}"
        print(f"{name:<10} {warm:12.2f} {float(row['ipc']):7.2f} {float(row['steady_ipc']):6.2f} "
              f"{row.get('override_s3', 'none'):>11} {misses:>20}  {'met' if warm >= IPC_TARGET else 'NOT MET'}")
        if warm < IPC_TARGET:
            unmet.append(f"{name}: {warm:.2f} instructions per cycle after the warmup on loops resident in the "
                         f"micro-BTB, target {IPC_TARGET}")


def waypred_report(rows, problems, unmet):
    """Print BTB reads per predicted block with way prediction on and off."""
    print()
    print(f"BTB reads per predicted block, CTRL {NO_WAYPRED_CTRL:#x} (WAYPRED clear) against {FULL_CTRL:#x}, "
          f"target lower with WAYPRED set, and {IPC_TARGET} instructions per cycle on straight-line code")
    for test, name in WAYPRED_PROGRAMS:
        off_row, on_row = find(rows, test, name, NO_WAYPRED_CTRL), find(rows, test, name, FULL_CTRL)
        if off_row is None or on_row is None:
            problems.append(f"{name}: no {test} run at CTRL {NO_WAYPRED_CTRL:#x} and {FULL_CTRL:#x}")
            continue
        off, on = ratio(off_row, "btb_reads", "blocks"), ratio(on_row, "btb_reads", "blocks")
        if off is None or on is None:
            problems.append(f"{name}: the BTB_READS counter or the block count is missing")
            continue
        steady = float(on_row["steady_ipc"])
        met = on < off and (test != "perf_ipc" or steady >= IPC_TARGET)
        print(f"{name:<10} {off:6.3f} off {on:6.3f} on, {on_row.get('way_holds', 'none')} way misses, "
              f"{steady:5.2f} instructions per cycle with WAYPRED  {'met' if met else 'NOT MET'}")
        if on >= off:
            unmet.append(f"{name}: {on:.3f} BTB reads per block with way prediction, {off:.3f} without")
        if test == "perf_ipc" and steady < IPC_TARGET:
            unmet.append(f"{name}: {steady:.2f} instructions per cycle with way prediction, target {IPC_TARGET}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--programs", default="build/sw", help="folder of the program ELF files")
    parser.add_argument("--addr2line", default="riscv64-unknown-elf-addr2line", help="addr2line of the toolchain")
    parser.add_argument("logs", nargs="*", help="perf logs of the harness")
    args = parser.parse_args()
    problems = []
    unmet = []
    rows = []
    # Take the logs in case order, which their names give after the target name
    def case_index(path):
        found = re.search(r"-(\d+)-", os.path.basename(path))
        return int(found.group(1)) if found else 0

    for path in sorted(args.logs, key=case_index):
        fields, verdict = parse(path)
        if fields is None or verdict is None:
            problems.append(f"{path}: no perf line or verdict")
            continue
        if not verdict.startswith("PASS"):
            problems.append(f"{path}: {verdict}")
        rows.append(fields)
    if not rows:
        problems.append("no perf logs")

    print(f"{'program':<10} {'test':<9} {'ctrl':>5} {'ipc':>5} {'steady':>6} {'cond misses (warm)':>20} {'cond acc':>9} "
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
        print(f"{name:<10} {row['test']:<9} {ctrl_of(row):#5x} {ipc:5.2f} {steady:6.2f} "
              f"{warm_miss:>9} of {warm:<8} {shown(cond_acc, 9)} {shown(ret_all_acc, 8)} "
              f"{ret_miss:>4} of {ret:<5} {shown(ret_acc, 9)} {updates:>8} {drops:>6} {drop_share:6.2f}% "
              f"{misp:>20}")

        # Compare with the targets, on the runs with every feature enabled
        # The throughput target applies away from the refill after a back-end redirect
        full = ctrl_of(row) == FULL_CTRL
        if full and row["test"] == "perf_ipc" and name in IPC_PROGRAMS and steady < IPC_TARGET:
            problems.append(f"{name}: {steady:.2f} instructions per cycle away from redirects, "
                            f"target {IPC_TARGET}")
        # Compare the accuracy of every run that has conditional branches, throughput runs included
        if full and cond_acc is not None and cond_acc < COND_TARGET:
            run = "" if row["test"] == "perf" else f" in its {row['test']} run"
            unmet.append(f"{name}: conditional accuracy {cond_acc:.2f}% after the warmup{run}, "
                         f"target {COND_TARGET}%")
        if full and row["test"] == "perf" and name in RETURN_PROGRAMS and (ret_acc is None or ret_acc < RETURN_TARGET):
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

    access_report(rows, problems, unmet)
    ipc_report(rows, problems, unmet)
    resident_report(rows, problems, unmet)
    waypred_report(rows, problems, unmet)
    branch_report(rows, args.programs, args.addr2line, problems)

    # Accuracy targets and drop shares fail the report only when PERF_STRICT is set
    print()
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
