#!/usr/bin/env python3
# =============================================================================
# equiv_names.py : give a netlist the reference's instance names
# =============================================================================

import argparse
import re
import sys
from pathlib import Path


def instance_pattern(cell):
    return re.compile(r"^(\s*" + re.escape(cell) + r"\s+)(\\\S+\s|[\w$]+)", re.M)


def box_names(text, cell):
    return [match.group(2).strip() for match in instance_pattern(cell).finditer(text)]


def segments(name):
    return name.lstrip("\\").split(".")


def is_inside(old, new):
    """True when the path of old is that of new with levels left out."""
    remaining = iter(segments(new))
    return all(segment in remaining for segment in segments(old)) and segments(old)[-1] == segments(new)[-1]


def pair(old_names, new_names):
    pairs = {}
    for old in old_names:
        if old in new_names:
            pairs[old] = old
            continue
        matches = [new for new in new_names if is_inside(old, new)]
        if len(matches) != 1:
            raise ValueError(f"{old}: {len(matches)} macros of the reference match it")
        pairs[old] = matches[0]
    taken = sorted(pairs.values())
    if len(set(taken)) != len(taken) or set(taken) != set(new_names):
        raise ValueError("the macros do not pair one to one")
    return pairs


def rename_prefixes(text, renames):
    """Escaped names that start with an old prefix take the new one, first match first."""

    def replace(match):
        name = match.group(1)
        for old, new in renames:
            if name.startswith(old):
                return "\\" + new + name[len(old) :]
        return match.group(0)

    return re.sub(r"\\(\S+)", replace, text)


def escaped(name):
    return name if name.startswith("\\") else "\\" + name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--ref", required=True, type=Path)
    parser.add_argument("--cell", required=True)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--rename", nargs="*", default=[], help="OLD=NEW prefixes of instance names")
    args = parser.parse_args()

    renames = [tuple(pair.split("=", 1)) for pair in args.rename]
    netlist = rename_prefixes(args.netlist.read_text(), renames)
    old_names = box_names(netlist, args.cell)
    new_names = box_names(args.ref.read_text(), args.cell)
    if len(old_names) != len(new_names):
        print(f"equiv_names: {len(old_names)} macros in the netlist, {len(new_names)} in the reference")
        return 1
    try:
        pairs = pair(old_names, new_names)
    except ValueError as error:
        print(f"equiv_names: {error}")
        return 1

    def rename(match):
        new = pairs[match.group(2).strip()]
        return match.group(1) + (escaped(new) + " " if new != match.group(2).strip() else match.group(2))

    args.out.write_text(instance_pattern(args.cell).sub(rename, netlist))
    for old, new in sorted(pairs.items()):
        print(f"{old} -> {new}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
