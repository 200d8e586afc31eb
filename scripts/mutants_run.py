#!/usr/bin/env python3
# =============================================================================
# mutants_run.py : runs each mutant against its catching test
# =============================================================================

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

COLUMNS = ["id", "file", "line", "old", "new", "test"]
COPIED = ["Makefile", "rtl", "dv", "tools", "scripts", "tests", "formal", "model"]
SUMMARY_LINE = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$", re.MULTILINE)
MAX_WAIVED = 2
# Test column of a row proved equivalent by its job, followed by the test it survives
PROVED = "equiv:"
# Processor seconds of the row that this thread runs
SPENT = threading.local()
# Process groups of the runs under way, ended with the runner
RUNNING = set()


def read_table(path):
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        raise SystemExit(f"mutants_run: {path} does not start with the header {' '.join(COLUMNS)}")
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line.strip() and not line.startswith("#")]


def read_waivers(path):
    waivers = {}
    for line in path.read_text().splitlines():
        fields = line.strip().split(None, 1)
        if len(fields) == 2 and fields[0].startswith("mutant."):
            waivers[fields[0].split(".", 1)[1]] = fields[1]
    return waivers


def run_timed(command, timeout=None, environment=None, folder=None):
    # Exit code (None on a time-out) and output of the command, whose user and
    # system seconds, with those of all that it waited for, go to the row's sum
    with tempfile.TemporaryFile(mode="w+") as output:
        process = subprocess.Popen(
            command, stdout=output, stderr=subprocess.STDOUT, text=True, env=environment, cwd=folder, start_new_session=True
        )
        RUNNING.add(process.pid)
        deadline = None if timeout is None else time.monotonic() + timeout
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            if deadline is not None and time.monotonic() > deadline:
                # The whole group goes, so no simulator is left running. A
                # term signal first lets the equivalence checker end the runs
                # that it started in groups of their own.
                end_groups([process.pid])
                _, _, usage = os.wait4(process.pid, 0)
                code = None
                break
            time.sleep(0.2)
        RUNNING.discard(process.pid)
        process.returncode = -1 if code is None else code
        SPENT.seconds = getattr(SPENT, "seconds", 0.0) + usage.ru_utime + usage.ru_stime
        output.seek(0)
        return code, output.read()


def make(tree, *targets, timeout=None, environment=None):
    code, output = run_timed(["make", "--no-print-directory", "-C", str(tree), *targets], timeout, environment)
    return code, output if code is not None else ""


def copy_tree(tree):
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for name in COPIED:
        source = Path(name)
        if source.is_dir():
            shutil.copytree(source, tree / name, ignore=shutil.ignore_patterns("__pycache__", "sim_build"))
        elif source.is_file():
            shutil.copy2(source, tree / name)


def apply(tree, row):
    path = tree / row["file"]
    if not path.is_file():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it, so take the text where it now stands if it is there once
        places = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return False
        index = places[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_unit_bench(tree, bench, timeout):
    code, output = make(tree, f"unit-build-{bench}")
    if code != 0:
        return "no-build", output
    log = tree / "build/test/unit" / f"{bench}.log"
    # Any error kills the mutant, so the bench ends at its first
    code, _ = make(tree, f"build/test/unit/{bench}.log", "UNIT_FIRST_ERROR_ENDS=1", timeout=timeout)
    if code is None:
        return "timeout", ""
    # A bench that left no log or exit code never ran, which is no kill
    if not log.is_file() or not log.with_suffix(".rc").is_file():
        return "no-result", ""
    text = log.read_text(errors="replace")
    exit_code = log.with_suffix(".rc").read_text().strip()
    summaries = SUMMARY_LINE.findall(text)
    if exit_code == "0" and summaries and int(summaries[-1][1]) == 0:
        return "survived", text
    return "killed", text


def run_top_suite(tree, timeout, build=None):
    # Every top-level test, or every test of one build, for a row that names no single one
    code, output = make(tree, "print-cocotb-results")
    results = [tree / word for word in output.split()] if code == 0 else []
    if build:
        results = [path for path in results if path.parent.name == build]
    if not results:
        return "no-result", f"no top-level results are defined{' for ' + build if build else ''}"
    code, output = make(tree, *[str(path.relative_to(tree)) for path in results], timeout=timeout)
    if code is None:
        return "timeout", ""
    cases = []
    for path in results:
        if not path.is_file():
            return "no-result", output
        cases += list(ElementTree.parse(path).getroot().iter("testcase"))
    if any(child.tag in ("failure", "error") for case in cases for child in case):
        return "killed", output
    return "survived", output


def run_top_test(tree, test, timeout):
    # One cocotb test of one build, named <build>.<test> as in its results file
    if test == "top":
        return run_top_suite(tree, timeout)
    if "." not in test:
        return run_top_suite(tree, timeout, test)
    build, name = test.split(".", 1)
    run = Path("build/cocotb") / build / name
    code, output = make(tree, str(run / "results.xml"), timeout=timeout)
    if code is None:
        return "timeout", ""
    rc_path = tree / run / "sim.rc"
    results = tree / run / "results.xml"
    exit_code = rc_path.read_text().strip() if rc_path.is_file() else "?"
    log = tree / run / "sim.log"
    output += log.read_text(errors="replace") if log.is_file() else ""
    if exit_code == "124":
        return "timeout", output
    if not results.is_file():
        return "no-result", output
    cases = [case for case in ElementTree.parse(results).getroot().iter("testcase") if case.get("name") == name]
    if not cases:
        return "no-result", f"{test} did not run\n{output}"
    # A failed assertion in the design ends the simulation with exit code 1 and the test passed
    if exit_code != "0" or any(child.tag in ("failure", "error") for case in cases for child in case):
        return "killed", output
    return "survived", output


def list_files(root, listing):
    # A file list names its files and nested lists from the repository root
    words = (root / listing).read_text().split()
    files = []
    for index, word in enumerate(words):
        if word == "-f":
            files += list_files(root, words[index + 1])
        elif word.endswith((".sv", ".v")) and (index == 0 or words[index - 1] != "-f"):
            files.append(str(root / word))
    return files


def run_proof(tree, row, timeout, jobs):
    # The job names the unchanged sources as @GOLD@ and the mutated copy as @GATE@,
    # and the files of a list as @GOLD_FILES(list)@ or @GATE_FILES(list)@
    job = Path("dv/mutants/equiv") / f"{row['id']}.eqy"
    if not job.is_file():
        return "no-proof", f"{job} is missing"
    roots = {"GOLD": Path.cwd().resolve(), "GATE": tree}
    text = job.read_text()
    for side, root in roots.items():
        text = re.sub(rf"@{side}_FILES\(([^)]+)\)@", lambda match: " ".join(list_files(root, match.group(1))), text)
        text = text.replace(f"@{side}@", str(root))
    resolved = tree / f"mutant_{row['id']}.eqy"
    resolved.write_text(text)
    command = ["eqy", "-j", str(jobs), "-f", str(resolved), "-d", str(tree / "equiv")]
    code, output = run_timed(command, timeout, folder=tree)
    if code is None:
        return "timeout", ""
    # The checker leaves a file named after its verdict in its work folder
    if code == 0 and (tree / "equiv" / "PASS").is_file():
        return "equivalent", output
    return "not-proved", output


def run_test(tree, row, test, timeout, proofs):
    # A row of the table proves in its own job slot, the proof option on the
    # cores it names, else on every core
    if test == "equiv" or proofs:
        return run_proof(tree, row, timeout, proofs or 1)
    # A row whose proof takes too long for every run names the test it survives.
    # Its proof runs with the proof option, and here the test must still let it
    # live, else the proof no longer holds for the RTL.
    if test.startswith(PROVED):
        status, output = run_test(tree, row, test[len(PROVED) :], timeout, proofs)
        if status == "survived":
            return "equivalent", output + "\nproved by its job with the proof option, survives its test"
        if status == "killed":
            return "proof-stale", output + "\nits test catches it, so the recorded proof no longer holds"
        return status, output
    if test.startswith("unit."):
        return run_unit_bench(tree, test.split(".", 1)[1], timeout)
    return run_top_test(tree, test, timeout)


def run_row(row, work, timeout, proofs, tries=None):
    # With tries, the tests run in the order given until one catches the mutant
    tree = work / row["id"]
    copy_tree(tree)
    SPENT.seconds = 0.0
    if not apply(tree, row):
        return row, "line-gone", row["test"], 0.0
    outputs = []
    for test in tries or [row["test"]]:
        status, output = run_test(tree, row, test, timeout, proofs)
        outputs.append(f"== {test}: {status}\n{output}")
        if status != "survived":
            break
    (work / f"{row['id']}.log").write_text("\n".join(outputs))
    if status in ("killed", "survived", "equivalent"):
        shutil.rmtree(tree)
    return row, status, test, SPENT.seconds


def end_groups(groups, grace=5):
    for kind in (signal.SIGTERM, signal.SIGKILL):
        for group in groups:
            try:
                os.killpg(group, kind)
            except ProcessLookupError:
                pass
        if kind == signal.SIGTERM:
            time.sleep(grace)


def stop(number, frame):
    # Each run has a session of its own, so a signal to the runner's group
    # does not reach it
    end_groups(list(RUNNING))
    os._exit(128 + number)


class Slots:
    """Job slots: those of the calling make's jobserver, or as many as the jobs given."""

    def __init__(self):
        self.fifo = None
        self.own_free = True
        self.lock = threading.Lock()
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            try:
                self.fifo = os.open(match[1], os.O_RDWR)
            except OSError:
                self.fifo = None

    def take(self):
        # Make gave this process one slot of its own; every further run waits for a token
        if self.fifo is None:
            return None
        with self.lock:
            if self.own_free:
                self.own_free = False
                return None
        return os.read(self.fifo, 1)

    def give(self, token):
        if token:
            os.write(self.fifo, token)
        elif self.fifo is not None:
            with self.lock:
                self.own_free = True


def cost(row):
    # Longest first: whole suites, then single top-level tests, then the merge bench
    test = row["test"].removeprefix(PROVED)
    if test == "top" or test == "equiv" or "." not in test:
        return 0
    if not test.startswith("unit."):
        return 1
    return 2 if test == "unit.merge" else 3


def block_of(row):
    # The engine whose test the row names; a row proved by its job alone
    # counts for the build whose file list the job reads
    test = row["test"].removeprefix(PROVED).removeprefix("unit.")
    if test == "equiv":
        job = Path("dv/mutants/equiv") / f"{row['id']}.eqy"
        lists = re.findall(r"_FILES\(rtl/(\w+)\.f\)", job.read_text()) if job.is_file() else []
        test = lists[0] if lists else Path(row["file"]).parts[1]
    for block in ("lpm6", "ecmp"):
        if test.startswith(block):
            return block
    return "lpm"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, required=True)
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--known", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds for one test")
    parser.add_argument("--units", nargs="*", help="only rows in rtl/<unit>/")
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument(
        "--proofs",
        nargs="?",
        type=int,
        const=os.cpu_count() or 1,
        default=0,
        help="run each row's equivalence job in place of its test, on this many cores",
    )
    parser.add_argument("--tries", nargs="*", help="in place of each row's test, these in turn until one catches it")
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.units:
        rows = [row for row in rows if Path(row["file"]).parts[1] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("mutants_run: no rows to run")
        return 1
    waivers = read_waivers(args.known)
    args.work.mkdir(parents=True, exist_ok=True)

    slots = Slots()
    for number in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(number, stop)

    def run_in_slot(row):
        token = slots.take()
        try:
            return run_row(row, args.work.resolve(), args.timeout, args.proofs, args.tries)
        finally:
            slots.give(token)

    order = sorted(rows, key=cost)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        finished = dict(zip((row["id"] for row in order), pool.map(run_in_slot, order)))
    outcomes = [finished[row["id"]] for row in rows]

    counts = {}
    blocks = {}
    failures = 0
    report = ["\t".join(["id", "block", "file", "line", "test", "status", "cpu_s"])]
    for row, status, test, seconds in outcomes:
        if status == "survived" and row["id"] in waivers:
            status = f"waived: {waivers[row['id']]}"
        elif status not in ("killed", "equivalent"):
            failures += 1
        outcome = status.split(":")[0]
        block = block_of(row)
        counts[outcome] = counts.get(outcome, 0) + 1
        blocks.setdefault(block, {})[outcome] = blocks.get(block, {}).get(outcome, 0) + 1
        report.append("\t".join([row["id"], block, row["file"], row["line"], test, status, f"{seconds:.1f}"]))
        print(f"{row['id']:>3} {block:<5} {outcome:<10} {seconds:>7.1f} s  {test:<28} {row['file']}:{row['line']}")
    (args.work / "report.tsv").write_text("\n".join(report) + "\n")

    # The limit holds for the whole table, whichever rows ran
    waived = sorted(set(waivers) & {row["id"] for row in read_table(args.table)}, key=int)
    if len(waived) > MAX_WAIVED:
        print(f"mutants_run: {len(waived)} rows are waived ({' '.join(waived)}), at most {MAX_WAIVED} may be")
        failures += 1
    for block, tally in sorted(blocks.items()):
        print(f"{block}: {sum(tally.values())} rows, " + ", ".join(f"{count} {status}" for status, count in sorted(tally.items())))
    print(", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    print(f"processor time of the runs: {sum(outcome[3] for outcome in outcomes):.0f} s user and system")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
