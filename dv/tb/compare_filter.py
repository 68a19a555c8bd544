#!/usr/bin/env python3
"""Compare each program's run with lookup filtering on and off."""

import os
import re
import sys

FILTER_BIT = 1 << 8

# Fields that must match, from the perf line
SAME_FIELDS = ["committed_stream", "commit_insns", "cond", "cond_miss", "cond_warm_miss", "ret_miss",
               "misp_cond", "misp_indirect", "misp_return", "misp_other", "misp_decode", "lpbuf_insns",
               "replayed"]

# Fields compared when both logs report them: the delivered stream with its wrong paths, the way-miss
# holds, the cycles in which S1 fired, and every training write with its cycle
TIMING_FIELDS = ["stream", "way_holds", "s1_hash", "train_hash"]


def parse(path):
    """Return the perf fields, the counters and the verdict of one log."""
    fields, counters, verdict = None, {}, None
    with open(path) as handle:
        for line in handle:
            if line.startswith("perf: "):
                fields = dict(item.split("=", 1) for item in line.split()[1:])
            elif line.startswith("  counters:"):
                counters = dict(item.split("=", 1) for item in line.split()[1:])
            elif re.match(r"^(PASS|FAIL) ", line):
                verdict = line.strip()
    return fields, counters, verdict


def known_issues():
    """Return the fields in which each known-issue program may differ."""
    known = {}
    for line in os.environ.get("FILTER_KNOWN_ISSUES", "").splitlines():
        words = line.split()
        if len(words) == 1:
            sys.exit(f"test-filter: FILTER_KNOWN_ISSUES names {words[0]} without the fields it differs in")
        if words:
            known[words[0]] = set(words[1:])
    return known


def main():
    print("test-filter: compares each program with CTRL.FILTER set and clear, on the same seed with fixed timing,")
    print("test-filter: once with way prediction off and once with it on. Must be equal: the committed instructions")
    print("test-filter: with the predicted taken bit and target each was delivered with, the misses, the way-miss")
    print("test-filter: holds, the S1 cycles, the training writes and their cycles, and every counter but *_READS.")
    known = known_issues()
    runs = {}
    problems = []
    known_count = 0
    for path in sys.argv[1:]:
        fields, counters, verdict = parse(path)
        if fields is None or verdict is None:
            problems.append(f"{path}: no perf line or verdict")
            continue
        if not verdict.startswith("PASS"):
            problems.append(f"{path}: {verdict}")
        ctrl = int(fields["ctrl"], 16)
        runs.setdefault((fields["program"], fields["seed"], ctrl | FILTER_BIT), {})[bool(ctrl & FILTER_BIT)] = \
            (fields, counters)

    compared = 0
    for (program, seed, ctrl), pair in sorted(runs.items()):
        label = f"{program} seed {seed} CTRL {ctrl:#x}"
        if set(pair) != {True, False}:
            problems.append(f"{label}: no run with FILTER {'clear' if True in pair else 'set'}")
            continue
        (on, on_counters), (off, off_counters) = pair[True], pair[False]
        differ = [f"{key} {off.get(key)} -> {on.get(key)}" for key in SAME_FIELDS if on.get(key) != off.get(key)]
        differ += [f"{key} {off[key]} -> {on[key]}" for key in TIMING_FIELDS
                   if key in on and key in off and on[key] != off[key]]
        for name in sorted(set(on_counters) | set(off_counters)):
            if name.endswith("_READS"):
                continue
            if on_counters.get(name) != off_counters.get(name):
                differ.append(f"{name} {off_counters.get(name)} -> {on_counters.get(name)}")
        reads_off, reads_on = off.get("reads", "none"), on.get("reads", "none")
        if reads_off == "none" or reads_on == "none":
            problems.append(f"{label}: array read counters missing")
            continue
        change = 100.0 * (int(reads_on) - int(reads_off)) / int(reads_off) if int(reads_off) else 0.0
        compared += 1
        wrong_path = "same" if on.get("stream") == off.get("stream") else "different"
        summary = (f"{program:<16} {ctrl:#x}/{ctrl & ~FILTER_BIT:#05x} {on['cond_miss']} conditional misses, "
                   f"{wrong_path} wrong-path lanes, array reads {reads_off} off, {reads_on} on ({change:+.1f}%)")
        # A known-issue pair must differ in exactly its listed fields
        fields = {item.split()[0] for item in differ}
        if differ and fields == known.get(program):
            known_count += 1
            print(f"test-filter: DIFFERS {summary}, a known issue: " + ", ".join(differ))
        elif differ:
            extra = f" beyond its known issue ({' '.join(sorted(known[program]))})" if program in known else ""
            problems.append(f"{label}: differs{extra} in " + ", ".join(differ))
            print(f"test-filter: DIFFERS {summary}")
        elif program in known:
            print(f"test-filter: same    {summary}, but listed in FILTER_KNOWN_ISSUES, so its entry and "
                  f"README line must go")
        else:
            print(f"test-filter: same    {summary}")

    for problem in problems:
        print(f"test-filter: FAILED: {problem}")
    print(f"test-filter: {compared} pairs compared, {len(problems)} failures, {known_count} known issues")
    return 1 if problems or compared == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
