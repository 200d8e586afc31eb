#!/usr/bin/env python3
# =============================================================================
# check_results.py : judges unit and top-level test results
# =============================================================================

import argparse
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

SUMMARY_LINE = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$")


def read_known_issues(path):
    known = {}
    if not path.is_file():
        raise SystemExit(f"check_results: known-issues list {path} is missing")
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            raise SystemExit(f"check_results: {path}:{number} has a test name but no reason")
        known[fields[0]] = fields[1]
    return known


def judge_unit(log_path):
    """One unit bench: its exit code and its own summary line must agree."""
    name = "unit." + log_path.stem
    rc_path = log_path.with_suffix(".rc")
    if not log_path.is_file() or not rc_path.is_file():
        return name, False, "no log or exit code"
    exit_code = rc_path.read_text().strip()
    summaries = [SUMMARY_LINE.match(line) for line in log_path.read_text(errors="replace").splitlines()]
    summaries = [match for match in summaries if match]
    if not summaries:
        return name, False, f"exit code {exit_code}, no 'N passed, M failed' line"
    passed, failed = (int(value) for value in summaries[-1].groups())
    detail = f"{passed} passed, {failed} failed, exit code {exit_code}"
    ok = exit_code == "0" and failed == 0 and passed > 0 and len(summaries) == 1
    if len(summaries) > 1:
        detail += ", more than one summary line"
    return name, ok, detail


def judge_junit(results_path):
    """Every testcase of a cocotb results file; a skipped test counts as failed."""
    if not results_path.is_file():
        return [(f"results.{results_path.parent.name}", False, f"{results_path} is missing")]
    try:
        root = ElementTree.parse(results_path).getroot()
    except ElementTree.ParseError as error:
        return [(f"results.{results_path.parent.name}", False, f"{results_path} does not parse: {error}")]
    verdicts = []
    for case in root.iter("testcase"):
        name = f"{case.get('classname', '')}.{case.get('name', '')}".strip(".")
        problems = [child.tag for child in case if child.tag in ("failure", "error", "skipped")]
        detail = ", ".join(problems) if problems else "pass"
        verdicts.append((name, not problems, detail))
    if not verdicts:
        verdicts.append((f"results.{results_path.parent.name}", False, f"{results_path} holds no test"))
    return verdicts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", type=Path, required=True)
    parser.add_argument("--unit", type=Path, action="append", default=[])
    parser.add_argument("--junit", type=Path, action="append", default=[])
    parser.add_argument("--absent", action="append", default=[], help="NAME=REASON for a suite that cannot run")
    args = parser.parse_args()

    known = read_known_issues(args.known)

    verdicts = [judge_unit(path) for path in args.unit]
    for path in args.junit:
        verdicts.extend(judge_junit(path))
    for entry in args.absent:
        name, _, reason = entry.partition("=")
        verdicts.append((name, False, reason))

    passed = 0
    failed = 0
    unexpected = 0
    seen = set()
    for name, ok, detail in verdicts:
        seen.add(name)
        if ok:
            passed += 1
            status = "PASS"
            if name in known:
                status = "PASS (listed as a known issue)"
        else:
            failed += 1
            if name in known:
                status = f"FAIL (known: {known[name]})"
            else:
                status = "FAIL"
                unexpected += 1
        print(f"{status:<6} {name}: {detail}")

    for name in sorted(set(known) - seen):
        if name.startswith(("target.", "feature.", "mutant.", "cover.", "weakness.")):
            continue
        print(f"note   {name} is listed as a known issue but did not run")

    if not verdicts:
        print("no test results: no unit bench ran and no top-level results were given")
        unexpected += 1
    if unexpected:
        print(f"{unexpected} failure(s) not in the known-issues list")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
