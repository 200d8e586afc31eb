#!/usr/bin/env python3
# =============================================================================
# report.py : RTL coverage after exclusions, and cover points
# =============================================================================

import argparse
import fnmatch
import re
import sys
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from pathlib import Path

KINDS = ("line", "branch")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)\s*$")
SUMMARY_LINE = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$")
EXCLUSION_TARGET = re.compile(
    r"^(?P<files>[^:\s]+):(?:(?P<first>\d+)(?:-(?P<last>\d+))?|/(?P<pattern>.+)/)(?::(?P<arm>\w+))?$")
GAP = 3


class Point:
    def __init__(self, fields):
        self.file = fields["f"]
        self.line = int(fields["l"])
        self.column = fields.get("n", "0")
        self.kind = fields["t"]
        self.arm = fields.get("o", "")
        self.fields = fields
        self.count = 0
        self.exclusion = None

    @property
    def unit(self):
        return self.file.split("/")[1]


def read_points(path):
    """Points of one location are summed over instances, parameter sets and runs."""
    points = {}
    user = defaultdict(int)
    text = path.read_text(errors="replace").splitlines()
    for number, line in enumerate(text, start=1):
        if not line.startswith("C "):
            continue
        match = POINT_LINE.match(line)
        if not match:
            raise SystemExit(f"report: {path}:{number} does not parse")
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01") if item)
        if fields.get("t") == "user":
            user[(fields["f"], int(fields["l"]), fields.get("o", ""))] += int(match[2])
            continue
        if fields.get("t") not in KINDS:
            continue
        key = (fields["f"], int(fields["l"]), fields.get("n", "0"), fields["t"], fields.get("o", ""))
        point = points.setdefault(key, Point(fields))
        point.count += int(match[2])
    return points, user


def read_known_covers(path):
    """Entries cover.<checker>.<label> of the known-issues list, with their reasons."""
    if not path.is_file():
        raise SystemExit(f"report: known-issues list {path} is missing")
    known = {}
    for line in path.read_text().splitlines():
        fields = line.strip().split(None, 1)
        if fields and fields[0].startswith("cover."):
            if len(fields) < 2:
                raise SystemExit(f"report: {path}: {fields[0]} has no reason")
            known[fields[0]] = fields[1]
    return known


def read_run_covers(folder):
    """Cover points that one run hit, by name."""
    data = folder / "coverage.dat"
    hit = set()
    if not data.is_file():
        return hit
    with data.open(errors="replace") as lines:
        for line in lines:
            if "\x01t\x02user" not in line:
                continue
            match = POINT_LINE.match(line.rstrip("\n"))
            if not match or int(match[2]) == 0:
                continue
            fields = dict(item.split("\x02", 1) for item in match[1].split("\x01") if item)
            if fields.get("t") == "user":
                hit.add(cover_name(fields["f"], fields.get("o", "")))
    return hit


def cover_name(path, label):
    return f"cover.{Path(path).stem}.{label}"


def is_rtl(path):
    return path.startswith("rtl/") and not path.startswith("rtl/chk/")


class Exclusion:
    def __init__(self, source, target, reason):
        self.source = source
        self.target = target
        self.reason = reason
        match = EXCLUSION_TARGET.match(target)
        if not match:
            raise SystemExit(f"report: {source}: '{target}' is neither FILE:LINE, FILE:FIRST-LAST nor FILE:/PATTERN/")
        self.files = match["files"]
        self.arm = match["arm"]
        self.pattern = re.compile(match["pattern"]) if match["pattern"] else None
        self.first = int(match["first"]) if match["first"] else None
        self.last = int(match["last"]) if match["last"] else self.first
        self.matched = []

    def applies(self, point, source_lines):
        if not fnmatch.fnmatchcase(point.file, self.files):
            return False
        if self.arm and point.arm != self.arm:
            return False
        if self.pattern:
            lines = source_lines(point.file)
            return 0 < point.line <= len(lines) and bool(self.pattern.search(lines[point.line - 1]))
        return self.first <= point.line <= self.last


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            raise SystemExit(f"report: {path}:{number} has no reason")
        exclusions.append(Exclusion(f"{path}:{number}", fields[0], fields[1]))
    return exclusions


def judge_run(name, folder):
    """A failed test still counts, but a run that never reached its verdict does not."""
    data = folder / "coverage.dat"
    rc_path = folder / "sim.rc"
    exit_code = rc_path.read_text().strip() if rc_path.is_file() else "none"
    results = folder / "results.xml"
    log = folder / "sim.log"
    finished = False
    if name.startswith("cocotb/"):
        verdict = "no results file"
        if results.is_file():
            try:
                cases = list(ElementTree.parse(results).getroot().iter("testcase"))
                failed = sum(1 for case in cases if any(child.tag in ("failure", "error") for child in case))
                verdict = f"{len(cases) - failed} passed, {failed} failed"
                finished = len(cases) > 0
            except ElementTree.ParseError:
                verdict = "results file does not parse"
    else:
        summaries = []
        if log.is_file():
            summaries = [SUMMARY_LINE.match(line) for line in log.read_text(errors="replace").splitlines()]
            summaries = [match for match in summaries if match]
        verdict = summaries[-1][0].strip() if summaries else "no summary line"
        finished = bool(summaries)
    assertions = 0
    if log.is_file():
        assertions = sum(1 for line in log.read_text(errors="replace").splitlines() if "Assertion failed" in line)
    return data.is_file(), finished, exit_code, verdict, assertions


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(points):
    hit = {kind: 0 for kind in KINDS}
    total = {kind: 0 for kind in KINDS}
    for point in points:
        total[point.kind] += 1
        hit[point.kind] += point.count > 0
    return hit, total


def uncovered_ranges(points):
    """Missed points of one file, gathered into ranges of nearby lines."""
    ranges = []
    for point in sorted(points, key=lambda point: (point.line, point.column)):
        if ranges and point.line - ranges[-1][1] <= GAP:
            ranges[-1][1] = point.line
            ranges[-1][2].append(point)
        else:
            ranges.append([point.line, point.line, [point]])
    return ranges


def write_rtl_data(path, points):
    with path.open("w") as out:
        out.write("# SystemC::Coverage-3\n")
        for point in points:
            keys = "".join(f"\x01{key}\x02{value}" for key, value in point.fields.items())
            out.write(f"C '{keys}' {point.count}\n")


def write_covers(path, covers):
    """One verdict a line, then the totals, for the goal check."""
    hit = sum(1 for cover in covers if cover[2] == "hit")
    listed = sum(1 for cover in covers if cover[2] == "listed")
    with path.open("w") as out:
        for name, count, verdict, place in covers:
            out.write(f"{verdict} {name} {count} {place}\n")
        out.write(f"total {hit} hit, {listed} listed, {len(covers) - hit - listed} missed, {len(covers)} points\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=Path, required=True, help="merged coverage data")
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--goal", type=float, required=True, help="percent")
    parser.add_argument("--report", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True, help="RTL points after the exclusions")
    parser.add_argument("--known", type=Path, required=True, help="known-issues list")
    parser.add_argument("--covers", type=Path, required=True, help="cover point verdicts")
    parser.add_argument("--run", action="append", default=[], help="NAME=FOLDER of one run")
    args = parser.parse_args()

    problems = []
    args.covers.unlink(missing_ok=True)

    # Runs
    runs = []
    hit_by = defaultdict(list)
    for item in args.run:
        name, _, folder = item.partition("=")
        for cover in read_run_covers(Path(folder)):
            hit_by[cover].append(name)
        present, finished, exit_code, verdict, assertions = judge_run(name, Path(folder))
        runs.append((name, present, exit_code, verdict, assertions))
        if not present:
            problems.append(f"run {name} wrote no coverage data")
        elif not finished:
            problems.append(f"run {name} ended before its test did ({verdict}, exit code {exit_code})")
    if not runs:
        problems.append("no runs given")
    if not args.data.is_file():
        raise SystemExit(f"report: merged data {args.data} is missing")

    # Points and exclusions
    points, user = read_points(args.data)
    rtl_points = [point for point in points.values() if is_rtl(point.file)]
    if not rtl_points:
        problems.append("the data holds no RTL point")
    exclusions = read_exclusions(args.exclusions)
    known_covers = read_known_covers(args.known)
    sources = {}

    def source_lines(path):
        if path not in sources:
            sources[path] = Path(path).read_text(errors="replace").splitlines() if Path(path).is_file() else []
        return sources[path]

    for point in rtl_points:
        for exclusion in exclusions:
            if exclusion.applies(point, source_lines):
                point.exclusion = exclusion
                exclusion.matched.append(point)
                break
    for exclusion in exclusions:
        if not exclusion.matched:
            problems.append(f"exclusion {exclusion.target} ({exclusion.source}) matches no point")
    kept = [point for point in rtl_points if point.exclusion is None]
    excluded = [point for point in rtl_points if point.exclusion is not None]

    # Figures
    by_unit = defaultdict(list)
    for point in kept:
        by_unit[point.unit].append(point)
    excluded_by_unit = defaultdict(int)
    for point in excluded:
        excluded_by_unit[point.unit] += 1
    total_hit, total_count = figures(kept)

    lines = ["Chinle-LPM RTL coverage", "=======================", ""]
    lines.append("Points of one source location are merged over instances, parameter sets and runs. Only")
    lines.append(f"rtl/ counts, without rtl/chk. The goal is {args.goal:.0f}% of lines and of branches.")
    lines.append("")
    lines.append("1. Figures")
    lines.append("----------")
    lines.append("")
    table_start = len(lines)
    header = f"{'unit':<10} {'line':>7} {'hit/total':>11}   {'branch':>7} {'hit/total':>11}   {'excluded':>8}"
    lines.append(header)
    lines.append("-" * len(header))
    units = {folder.name for folder in Path("rtl").iterdir() if folder.is_dir() and folder.name != "chk"}
    for unit in sorted(units | set(by_unit) | set(excluded_by_unit)):
        if not by_unit[unit] and not excluded_by_unit[unit]:
            lines.append(f"{unit:<10} {'no points (structure only)':>27}")
            continue
        hit, total = figures(by_unit[unit])
        lines.append(
            f"{unit:<10} {percent(hit['line'], total['line']):6.1f}% {hit['line']:>5}/{total['line']:<5}   "
            f"{percent(hit['branch'], total['branch']):6.1f}% {hit['branch']:>5}/{total['branch']:<5}   "
            f"{excluded_by_unit[unit]:>8}")
    lines.append("-" * len(header))
    lines.append(
        f"{'total':<10} {percent(total_hit['line'], total_count['line']):6.1f}% "
        f"{total_hit['line']:>5}/{total_count['line']:<5}   "
        f"{percent(total_hit['branch'], total_count['branch']):6.1f}% "
        f"{total_hit['branch']:>5}/{total_count['branch']:<5}   {len(excluded):>8}")
    table = lines[table_start:]
    lines.append("")

    lines.append("2. Runs")
    lines.append("-------")
    lines.append("")
    lines.append(f"{'run':<46} {'data':<5} {'exit':>4}  {'assertions':>10}  verdict")
    for name, present, exit_code, verdict, assertions in runs:
        lines.append(f"{name:<46} {'yes' if present else 'NO':<5} {exit_code:>4}  {assertions:>10}  {verdict}")
    lines.append("")

    lines.append("3. Cover points")
    lines.append("---------------")
    lines.append("")
    lines.append("Every cover property of the bound checkers, summed over instances, builds and runs. A point")
    lines.append("that no run hits fails the coverage target unless the known-issues list names it.")
    lines.append("")
    covers = []
    cover_lines = []
    names = defaultdict(list)
    for (path, line, label), count in sorted(user.items()):
        names[cover_name(path, label)].append(f"{path}:{line}")
    for name, places in sorted(names.items()):
        if len(places) > 1:
            problems.append(f"{name} is declared at {', '.join(places)}; cover labels must be unique in a checker")
    for (path, line, label), count in sorted(user.items()):
        name = cover_name(path, label)
        if count > 0:
            verdict = "hit"
        elif name in known_covers:
            verdict = "listed"
        else:
            verdict = "missed"
        covers.append((name, count, verdict, f"{path}:{line}"))
        runs_hit = sorted(hit_by[name])
        shown = ", ".join(run.split("/", 1)[1] for run in runs_hit[:3]) + (", ..." if len(runs_hit) > 3 else "")
        cover_lines.append(f"{name:<52} {count:>10}  {verdict:<7} {len(runs_hit):>4}  {shown}")
    lines.append(f"{'cover point':<52} {'hits':>10}  {'verdict':<7} {'runs':>4}  first runs that hit it")
    lines.extend(cover_lines or ["none in the data"])
    lines.append("")
    for name in sorted(set(known_covers) - set(names)):
        problems.append(f"known issue {name} names no cover point in the data")
    for name, count, verdict, place in covers:
        if verdict == "listed":
            lines.append(f"{name} is listed as a known issue: {known_covers[name]}")
        elif verdict == "hit" and name in known_covers:
            problems.append(f"known issue {name} is hit {count} times, so its entry is out of date")
    if any(cover[2] == "listed" for cover in covers):
        lines.append("")
    if not covers:
        problems.append("the data holds no cover point")

    lines.append("4. Uncovered")
    lines.append("------------")
    lines.append("")
    missed_by_file = defaultdict(list)
    for point in kept:
        if point.count == 0:
            missed_by_file[point.file].append(point)
    for path in sorted(missed_by_file):
        for first, last, missed in uncovered_ranges(missed_by_file[path]):
            kinds = {kind: sum(1 for point in missed if point.kind == kind) for kind in KINDS}
            arms = sorted({point.arm for point in missed})
            span = f"{path}:{first}" if first == last else f"{path}:{first}-{last}"
            text = source_lines(path)[first - 1].strip() if first <= len(source_lines(path)) else ""
            lines.append(f"{span:<42} line {kinds['line']:>2} branch {kinds['branch']:>2}  "
                         f"{','.join(arms):<22} {text[:60]}")
    lines.append("")

    lines.append("5. Exclusions")
    lines.append("-------------")
    lines.append("")
    for exclusion in exclusions:
        hit = sum(1 for point in exclusion.matched if point.count > 0)
        count = len(exclusion.matched)
        lines.append(f"{exclusion.target}  ({count} point{'' if count == 1 else 's'}, {hit} hit)")
        lines.append(f"    {exclusion.reason}")
    lines.append("")

    if problems:
        lines.append("6. Problems")
        lines.append("-----------")
        lines.append("")
        lines.extend(problems)
        lines.append("")

    args.report.write_text("\n".join(lines))
    if not problems:
        write_rtl_data(args.out, kept)
        write_covers(args.covers, covers)

    # Console
    print("\n".join(table))
    for name, count, verdict, place in covers:
        if verdict != "hit":
            print(f"coverage: {name} ({place}) {verdict}, no run hits it")
    print(f"coverage: report in {args.report}")
    for problem in problems:
        print(f"coverage: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
