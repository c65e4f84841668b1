#!/usr/bin/env python3
"""Line and branch coverage of the shipped RTL from an lcov file, with the listed exclusions."""
import sys
from collections import defaultdict

TARGET = 90.0


def exclusions(path):
    ranges = defaultdict(list)
    for line in open(path):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 4 or not fields[3].strip():
            sys.exit(f"exclusion without a reason: {line.strip()}")
        ranges[fields[0]].append((int(fields[1]), int(fields[2])))
    return ranges


def main():
    info, excluded = sys.argv[1], exclusions(sys.argv[2])
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for text in open(info):
        text = text.strip()
        if text.startswith("SF:"):
            source = text[3:]
        elif text.startswith("DA:"):
            number, count = text[3:].split(",")[:2]
            key = int(number)
            lines[source][key] = lines[source].get(key, 0) + int(count)
        elif text.startswith("BRDA:"):
            number, block, branch, taken = text[5:].split(",")
            # Several branches of one line can share a name, so each keeps its place in the list.
            key = (int(number), block, branch, len(branches[source]))
            branches[source][key] = 0 if taken == "-" else int(taken)
    totals = [0, 0, 0, 0]
    print(f"{'file':34} {'lines':>13} {'branches':>13}")
    for source in sorted(set(lines) | set(branches)):
        if not source.startswith("rtl/") or source.startswith("rtl/sva/"):
            continue
        skip = excluded.get(source, [])
        kept = lambda number: not any(first <= number <= last for first, last in skip)
        line_hits = [count for number, count in lines[source].items() if kept(number)]
        branch_hits = [count for (number, _, _, _), count in branches[source].items() if kept(number)]
        counts = [sum(1 for c in line_hits if c), len(line_hits), sum(1 for c in branch_hits if c), len(branch_hits)]
        totals = [a + b for a, b in zip(totals, counts)]
        print(f"{source:34} {counts[0]:5}/{counts[1]:<5} {counts[2]:5}/{counts[3]:<5}")
    line_pct = 100.0 * totals[0] / max(totals[1], 1)
    branch_pct = 100.0 * totals[2] / max(totals[3], 1)
    print(f"Line coverage {line_pct:.1f}% ({totals[0]}/{totals[1]}), "
          f"branch coverage {branch_pct:.1f}% ({totals[2]}/{totals[3]}), target {TARGET:.0f}%")
    if totals[1] == 0 or totals[3] == 0:
        sys.exit("no RTL line or branch was found in the coverage data")
    sys.exit(0 if line_pct >= TARGET and branch_pct >= TARGET else 1)


main()
