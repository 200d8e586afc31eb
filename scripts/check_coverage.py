#!/usr/bin/env python3
# =============================================================================
# check_coverage.py : line and branch coverage against the goal
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

KINDS = ("line", "branch")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--goal", type=float, required=True, help="percent")
    parser.add_argument("summary", type=Path)
    args = parser.parse_args()

    text = args.summary.read_text() if args.summary.is_file() else ""
    failed = 0
    for kind in KINDS:
        match = re.search(rf"^\s*{kind}\s*:\s*([\d.]+)% \(\s*(\d+)/\s*(\d+)\)", text, re.MULTILINE)
        if not match:
            print(f"FAIL {kind}: no figure in {args.summary}")
            failed += 1
            continue
        percent, covered, total = float(match[1]), int(match[2]), int(match[3])
        ok = total > 0 and percent >= args.goal
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} {kind}: {percent:.1f}% ({covered}/{total}), goal {args.goal:.0f}%")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
