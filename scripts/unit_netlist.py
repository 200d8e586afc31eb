#!/usr/bin/env python3
# =============================================================================
# unit_netlist.py : cut a hierarchical netlist along unit boundaries
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\\\S+|[\w$]+)", re.M)
INSTANCE = re.compile(r"^\s*(\\\S+|[\w$]+)\s+(\\\S+\s|[\w$]+)\s*\(", re.M)
BOX_COMMENT = re.compile(r"^//\s*(\S+):\s*(\w+)\s*#", re.M)
VARIANT = re.compile(r"(__[0-9a-f]+|\$\w+|_\d+)$")


def split_modules(text):
    """Module name to its text, from 'module' to 'endmodule'."""
    modules = {}
    starts = [match for match in MODULE.finditer(text)]
    for match in starts:
        end = text.find("endmodule", match.start())
        if end < 0:
            raise ValueError(f"module {match.group(1)} has no endmodule")
        modules[match.group(1)] = text[match.start() : end + len("endmodule")]
    return modules


def instances(module_text):
    """(type, instance name, offset of the type) of each instance in a module."""
    found = []
    for match in INSTANCE.finditer(module_text):
        kind = match.group(1)
        if kind in ("module", "input", "output", "inout", "wire", "assign", "reg"):
            continue
        found.append((kind, match.group(2).strip(), match.start(1)))
    return found


def base_name(module):
    return VARIANT.sub("", module)


def box_names(boxes_path):
    """Base module name to the box names that the reference gives it."""
    text = boxes_path.read_text()
    named = {}
    for box in MODULE.findall(text):
        named.setdefault(box, set()).add(box)
    for box, base in BOX_COMMENT.findall(text):
        named.pop(box, None)
        named.setdefault(base, set()).add(box)
    return named


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, type=Path, help="hierarchical netlist")
    parser.add_argument("--ref", required=True, type=Path, help="reference whose .boxes names the boxes")
    parser.add_argument("--top", required=True, help="top module of the netlist")
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    modules = split_modules(args.netlist.read_text())
    if args.top not in modules:
        # A unit built for other parameters than its defaults has a variant name
        variants = [name for name in modules if base_name(name) == args.top]
        if len(variants) != 1:
            print(f"unit_netlist: {len(variants)} modules of {args.top} in {args.netlist}")
            return 1
        text = modules.pop(variants[0])
        modules[args.top] = text.replace(variants[0], args.top, 1)
    boxes = box_names(Path(f"{args.ref}.boxes"))

    # Box type of each instance of the reference's top, for bases with variants
    ref_modules = split_modules(args.ref.read_text())
    ref_types = {name: kind for kind, name, _ in instances(ref_modules.get(args.top, ""))}

    kept = []
    boxed = set()
    pending = [args.top]
    while pending:
        name = pending.pop()
        if name in kept:
            continue
        text = modules[name]
        edits = []
        for kind, instance, offset in instances(text):
            if kind not in modules:
                continue
            choices = boxes.get(base_name(kind)) or boxes.get(kind)
            if not choices:
                pending.append(kind)
                continue
            if len(choices) == 1:
                box = next(iter(choices))
            elif ref_types.get(instance) in choices:
                box = ref_types[instance]
            else:
                print(f"unit_netlist: no box of the reference matches {instance} ({kind})")
                return 1
            edits.append((offset, kind, box))
            boxed.add(box)
        for offset, kind, box in sorted(edits, reverse=True):
            text = text[:offset] + box + text[offset + len(kind) :]
        modules[name] = text
        kept.append(name)

    args.out.write_text("\n\n".join(modules[name] for name in kept) + "\n")
    print(f"unit_netlist: {len(kept)} modules kept, boxes {' '.join(sorted(boxed)) or 'none'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
