#!/usr/bin/env python3
# =============================================================================
# merge_results.py : one results file from per-test cocotb runs
# =============================================================================

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def testcase(build, name, failure=None, time="0"):
    case = ElementTree.Element("testcase", classname=build, name=name, time=time)
    if failure:
        ElementTree.SubElement(case, "failure", message=failure)
    return case


def first_error(log):
    if not log.is_file():
        return "no log"
    for line in log.read_text(errors="replace").splitlines():
        if line.startswith("ERROR") or " Error" in line or "error:" in line:
            return line.strip()[:300]
    return "no error line in the log"


def exit_problem(run_dir):
    """A nonzero exit of the simulator fails the test even if cocotb passed it."""
    rc_path = run_dir / "sim.rc"
    if not rc_path.is_file():
        return "no exit code recorded"
    code = rc_path.read_text().strip()
    if code == "0":
        return None
    if code == "124":
        return f"timed out (see {run_dir / 'sim.log'})"
    return f"simulator exited {code}: {first_error(run_dir / 'sim.log')}"


def collect(build, name, path):
    """The named test from one run; a missing or empty run is a failure."""
    test = name.split("[")[0]
    if not path.is_file():
        log = path.parent / "sim.log"
        problem = exit_problem(path.parent) or "exited 0"
        return testcase(build, name, f"no results file, the simulation did not finish ({problem}, see {log})")
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError as error:
        return testcase(build, name, f"results file does not parse: {error}")
    for case in root.iter("testcase"):
        if case.get("name") == test:
            merged = testcase(build, name, time=case.get("time", "0"))
            for child in case:
                if child.tag in ("failure", "error", "skipped"):
                    merged.append(child)
            problem = exit_problem(path.parent)
            if problem:
                ElementTree.SubElement(merged, "failure", message=problem)
            return merged
    return testcase(build, name, "the results file holds no such test")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("runs", nargs="+", help="NAME=RESULTS_FILE")
    args = parser.parse_args()

    suite = ElementTree.Element("testsuite", name=args.build)
    failures = 0
    for run in args.runs:
        name, path = run.split("=", 1)
        case = collect(args.build, name, Path(path))
        if len(case):
            failures += 1
        suite.append(case)
    suite.set("tests", str(len(args.runs)))
    suite.set("failures", str(failures))
    root = ElementTree.Element("testsuites")
    root.append(suite)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    ElementTree.ElementTree(root).write(args.out, encoding="utf-8", xml_declaration=True)
    for case in suite:
        verdict = "FAIL" if len(case) else "PASS"
        print(f"{verdict:<5} {args.build}.{case.get('name')}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
