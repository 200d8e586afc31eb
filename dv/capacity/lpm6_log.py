#!/usr/bin/env python3
# =============================================================================
# lpm6_log.py : simulation log with repeated errors counted
# =============================================================================

import argparse
import re
import sys
from collections import Counter

KEPT_PER_PLACE = 5


def main():
    parser = argparse.ArgumentParser(description="Copy a simulation log, keeping the first error lines of each place.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--error-pattern", required=True, help="regular expression with the error's place as group 1")
    parser.add_argument("--ignore-pattern", help="regular expression of lines to drop")
    arguments = parser.parse_args()

    error = re.compile(arguments.error_pattern)
    ignore = re.compile(arguments.ignore_pattern) if arguments.ignore_pattern else None
    seen = Counter()
    with open(arguments.out, "w", buffering=1) as out:
        for line in sys.stdin:
            if ignore and ignore.search(line):
                continue
            match = error.search(line)
            if match:
                place = match.group(1).strip()
                seen[place] += 1
                if seen[place] > KEPT_PER_PLACE:
                    continue
            out.write(line)

        # A long run can repeat one error on every cycle, so only the count of the rest is kept
        for place, count in seen.items():
            if count > KEPT_PER_PLACE:
                out.write(f"capacity: {count - KEPT_PER_PLACE} further error lines of {place}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
