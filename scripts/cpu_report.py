#!/usr/bin/env python3
# =============================================================================
# cpu_report.py : processor time of the timed runs under a folder
# =============================================================================

import argparse
import sys
from collections import defaultdict
from pathlib import Path


def read_times(path):
    """User, system and wall seconds as the shell's timer wrote them, None while the run goes on."""
    fields = path.read_text().split()
    if not fields:
        return None
    if len(fields) != 3:
        raise SystemExit(f"cpu_report: {path} does not hold user, system and wall seconds")
    return tuple(float(field) for field in fields)


# Make target of each top folder of the build tree
TARGETS = {"cocotb": "test", "test": "test", "coverage": "coverage", "cocotb_record": "capacity"}


def target_of(suite):
    return TARGETS.get(suite.split("/")[0], "other")


def run_of(path, root):
    # A run folder holds cpu.txt, or cpu_<step>.txt, and a unit bench its <unit>.cpu
    relative = path.relative_to(root)
    if path.suffix == ".cpu":
        return relative.parent.as_posix(), path.stem
    step = path.stem.removeprefix("cpu").lstrip("_")
    run = relative.parent
    return run.parent.as_posix(), run.name + (f" ({step})" if step else "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("root", type=Path)
    parser.add_argument("--runs", type=int, default=0, help="also list this many of the longest runs")
    args = parser.parse_args()

    files = sorted(args.root.rglob("cpu*.txt")) + sorted(args.root.rglob("*.cpu"))
    if not files:
        print(f"cpu_report: no timed runs under {args.root}")
        return 1

    suites = defaultdict(lambda: [0, 0.0, 0.0])
    runs = []
    unfinished = []
    for path in files:
        suite, run = run_of(path, args.root)
        times = read_times(path)
        if times is None:
            unfinished.append(f"{suite}/{run}")
            continue
        user, system, wall = times
        suites[suite][0] += 1
        suites[suite][1] += user + system
        suites[suite][2] += wall
        runs.append((user + system, suite, run))

    # Suites
    print(f"{'suite':<36} {'target':<9} {'runs':>5} {'cpu min':>9} {'wall min':>9}")
    for suite, (count, cpu, wall) in sorted(suites.items(), key=lambda item: -item[1][1]):
        print(f"{suite:<36} {target_of(suite):<9} {count:>5} {cpu / 60:>9.2f} {wall / 60:>9.2f}")

    # Make targets
    targets = defaultdict(lambda: [0, 0.0])
    for cpu, suite, _ in runs:
        targets[target_of(suite)][0] += 1
        targets[target_of(suite)][1] += cpu
    print()
    for target, (count, cpu) in sorted(targets.items(), key=lambda item: -item[1][1]):
        print(f"{target:<46} {count:>5} {cpu / 60:>9.2f}")
    total = sum(cpu for cpu, _, _ in runs)
    print(f"{'all':<46} {len(runs):>5} {total / 60:>9.2f}")
    if unfinished:
        print(f"not finished, so not counted: {' '.join(unfinished)}")

    # Longest runs
    if args.runs:
        print()
        print(f"{'run':<62} {'cpu s':>8}")
        for cpu, suite, run in sorted(runs, reverse=True)[: args.runs]:
            print(f"{suite + '/' + run:<62} {cpu:>8.1f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
