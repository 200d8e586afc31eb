#!/usr/bin/env python3
# =============================================================================
# mutants_draw.py : draws one-line RTL faults into the mutant table
# =============================================================================

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

from mutants_run import list_files

UNITS = ["fe", "lookup", "update", "merge", "alloc", "regs"]
COLUMNS = ["id", "file", "line", "old", "new", "test"]
NOTE = "# Deliberate test bugs: each row is applied to a copy of the tree by the mutant runner, never to the product"

# Fixed operator list, tried in this order from a start that rotates by id
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("ge_to_gt", r"(?<![<>=])>=", ">"),
    ("gt_to_ge", r"(?<![-<>=])>(?![>=])", ">="),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("plus_to_minus", r"(?<=[\w)\]] )\+(?= [\w('])", "-"),
    ("minus_to_plus", r"(?<=[\w)\]] )-(?= [\w('])", "+"),
    ("drop_not", r"!(?=[\w(])", ""),
    ("drop_invert", r"~(?=[\w(])", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("bitand_to_bitor", r"(?<=[\w)\]] )&(?= [\w(~!])", "|"),
    ("bitor_to_bitand", r"(?<=[\w)\]] )\|(?= [\w(~!])", "&"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|unique|priority)\b|\?|"
    r"\w*(valid|ready|state|fire|grant|req|done|full|empty|busy|credit|count|ptr|en|enable|stall|pending|"
    r"take|retire|commit|ok|hit|sel|last|first|head|tail|epoch)\w*\s*(<=|=)[^=]"
)
SKIPPED = re.compile(
    r"^\s*(//|/\*|\*|`|import\b|package\b|endpackage\b|module\b|endmodule\b|typedef\b|localparam\b|parameter\b|"
    r"input\b|output\b|inout\b|function\b|endfunction\b|assert\b|assume\b|cover\b|for\b|\$|\.|\))"
)
# Reset branches and loop headers give faults that do not build or that
# nothing can see, so they are not drawn
RESET_TEST = re.compile(r"\bif\s*\(\s*!\s*rst_n")

# Engines that instance units shared with another engine: the engine's file
# list, the prefix of its unit benches and its top-level suite. A row counts
# for the engine whose test it names.
BLOCKS = {
    "lpm6": {"list": "rtl/lpm6.f", "benches": "lpm6_", "suite": "lpm6"},
}


def strip_comment(text):
    return text.split("//", 1)[0]


def unit_sources(unit, block=None):
    # The unit's own sources from every file list in its folder, or those that
    # the block's file list names
    folder = Path("rtl") / unit
    if block:
        words = list_files(Path("."), BLOCKS[block]["list"])
    else:
        words = [word for listing in sorted(folder.glob("*.f")) for word in listing.read_text().split()]
    sources = []
    for word in words:
        path = Path(word)
        if word.endswith(".sv") and path.parent == folder and path not in sources:
            sources.append(path)
    return sources


def lines_since(paths, revision):
    # Lines that blame gives to a commit after the revision; moved and copied
    # lines keep their first commit, so a file split adds nothing
    commits = set(
        subprocess.run(["git", "rev-list", f"{revision}..HEAD"], capture_output=True, text=True, check=True).stdout.split()
    )
    entries = set()
    for path in paths:
        blame = subprocess.run(
            ["git", "blame", "-w", "-M", "-C", "--porcelain", "--", str(path)], capture_output=True, text=True, check=True
        ).stdout
        for line in blame.splitlines():
            fields = line.split()
            if len(fields) >= 3 and len(fields[0]) == 40 and fields[0] in commits:
                entries.add(f"{path}:{fields[2]}")
    return entries


def candidate_lines(paths, allowed=None):
    control = []
    data = []
    for path in paths:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if allowed is not None and f"{path}:{number}" not in allowed:
                continue
            code = strip_comment(text)
            if not code.strip() or "\t" in text or SKIPPED.match(code) or RESET_TEST.search(code):
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            entry = f"{path}:{number}"
            (control if CONTROL_WORDS.search(code) else data).append(entry)
    return control, data


def random_stream(seed, path):
    # shuf reads its randomness from a file, so a fixed seed gives a fixed draw
    with open(path, "wb") as stream:
        for counter in range(4096):
            stream.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())


def shuffled(entries, seed, count):
    if not entries or count <= 0:
        return []
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        random_stream(seed, source)
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}"],
            input="\n".join(sorted(entries)) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    return result.stdout.split()


def mutate(text, mutant_id):
    code = strip_comment(text)
    for offset in range(len(OPERATORS)):
        _, pattern, replacement = OPERATORS[(mutant_id + offset) % len(OPERATORS)]
        match = re.search(pattern, code)
        if match:
            return text[: match.start()] + replacement + text[match.end() :]
    return None


def block_test(path, block):
    # The block's smallest unit bench that compiles the file, else its suite
    benches = []
    for listing in sorted(Path("dv/unit").glob(f"{BLOCKS[block]['benches']}*/tb.f")):
        files = list_files(Path("."), str(listing))
        if str(path) in files:
            benches.append((len(files), listing.parent.name))
    return f"unit.{min(benches)[1]}" if benches else BLOCKS[block]["suite"]


def catching_test(path, block=None):
    # The unit's own bench, or a bench named after the file's block, else the
    # lpm4 suite, since every suite together would count for no one block
    if block:
        return block_test(path, block)
    unit = Path(path).parts[1]
    benches = sorted(bench.parent.name for bench in Path("dv/unit").glob("*/tb.f"))
    for bench in benches:
        if bench == unit or Path(path).stem.startswith(f"chn_{bench}"):
            return f"unit.{bench}"
    return "lpm4"


def read_table(path):
    rows = []
    if path.is_file():
        for line in path.read_text().splitlines()[1:]:
            if line.strip() and not line.startswith("#"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def used_ids(path):
    # Every id the table has held, so that a removed row's id is never given again
    history = subprocess.run(
        ["git", "log", "--format=", "-p", "--", str(path)], capture_output=True, text=True, check=True
    ).stdout
    return {int(match) for match in re.findall(r"^[-+ ](\d+)\t", history, re.MULTILINE)}


def write_table(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    lines = ["\t".join(COLUMNS), NOTE]
    lines += ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="chinle-lpm")
    parser.add_argument("--units", nargs="*", default=UNITS, help="folders under rtl/")
    parser.add_argument("--block", choices=sorted(BLOCKS), help="the units as this engine instances them")
    parser.add_argument("--files", nargs="*", type=Path, help="only these sources, in the units that hold one")
    parser.add_argument("--since", help="only lines written by commits after this revision")
    parser.add_argument("--test", help="catching test of every drawn row, such as a build's whole suite")
    args = parser.parse_args()

    sources = {unit: unit_sources(unit, args.block) for unit in args.units}
    if args.files:
        unknown = set(args.files) - {path for paths in sources.values() for path in paths}
        sources = {unit: [path for path in paths if path in args.files] or paths for unit, paths in sources.items()}
        if unknown:
            print(f"mutants_draw: not a source of the units: {' '.join(sorted(map(str, unknown)))}")
            return 1
    missing = [unit for unit in args.units if not sources[unit]]
    if missing:
        print(f"mutants_draw: no sources for unit(s) {' '.join(missing)}")
        return 1
    allowed = lines_since([path for paths in sources.values() for path in paths], args.since) if args.since else None

    rows = read_table(args.table)
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    next_id = max({int(row["id"]) for row in rows} | used_ids(args.table), default=0) + 1

    # Each unit gets an equal share, and half of all lines are control logic
    shares = [args.count // len(args.units) + (index < args.count % len(args.units)) for index in range(len(args.units))]
    control_left = args.count // 2
    drawn = []
    control_total = 0
    data_total = 0
    for index, unit in enumerate(args.units):
        control, data = candidate_lines(sources[unit], allowed)
        control = [entry for entry in control if entry not in taken]
        data = [entry for entry in data if entry not in taken]
        control_total += len(control)
        data_total += len(data)
        units_left = len(args.units) - index
        control_share = min(shares[index], -(-control_left // units_left) if index % 2 == 0 else control_left // units_left)
        picked = shuffled(control, f"{args.seed}:{unit}:control:{next_id}", control_share)
        control_left -= len(picked)
        picked += shuffled(data, f"{args.seed}:{unit}:data:{next_id}", shares[index] - len(picked))
        drawn += picked

    added = 0
    for entry in drawn:
        file_name, number = entry.rsplit(":", 1)
        text = Path(file_name).read_text().splitlines()[int(number) - 1]
        new_text = mutate(text, next_id)
        if new_text is None or new_text == text:
            continue
        rows.append(
            {
                "id": next_id,
                "file": file_name,
                "line": number,
                "old": text.strip(),
                "new": new_text.strip(),
                "test": args.test or catching_test(file_name, args.block),
            }
        )
        next_id += 1
        added += 1

    write_table(args.table, rows)
    print(f"mutants_draw: {added} rows added ({control_total} control and {data_total} data lines to draw from)")
    return 0 if added == args.count else 1


if __name__ == "__main__":
    sys.exit(main())
