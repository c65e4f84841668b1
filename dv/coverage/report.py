#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0

# Files split from a unit are reported under it. The pieces that several units share (FIFO,
# arbiter, SECDED, RAM wrapper, markers, event pick, the top) are one row, "common".
UNITS = [
    ("pc_inq", "pc_inq"), ("pc_outq", "pc_outq"), ("pc_cbuf", "pc_cbuf"), ("pc_alloc", "pc_alloc"),
    ("pc_lrx", "pc_lrx"), ("pc_ltx", "pc_ltx"), ("pc_fc", "pc_fc"), ("pc_xbar", "pc_xbar"),
    ("pc_notify", "pc_notify"), ("pc_ras", "pc_ras"), ("pc_csr", "pc_csr"), ("pc_cam", "pc_cam"),
]


def unit_of(source):
    name = Path(source).stem
    for prefix, unit in UNITS:
        if name.startswith(prefix):
            return unit
    return "common"


def run_name(path):
    # NAME.dat from a unit testbench, NAME-N.dat from the harness (one file per context)
    stem = Path(path).stem
    head, _, tail = stem.rpartition("-")
    return head if head and tail.isdigit() else stem


def points(files):
    counts = defaultdict(int)
    spans = {}
    hit_by = defaultdict(set)
    for path in files:
        with open(path, encoding="latin-1") as data:
            for text in data:
                if not text.startswith("C '"):
                    continue
                key, _, count = text.rstrip("\n").rpartition(" ")
                fields = dict(item.split("\x02", 1) for item in key[3:-1].split("\x01") if "\x02" in item)
                ident = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""),
                         fields.get("t", ""), fields.get("o", ""))
                counts[ident] += int(count)
                spans[ident] = fields.get("S", "")
                if ident[3] == "user" and int(count):
                    hit_by[ident[4]].add(run_name(path))
    return counts, spans, hit_by


def span_lines(line, span):
    if not span:
        return [line]
    found = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        found.extend(range(int(first), int(last or first) + 1))
    return found


def exclusions(path, root):
    # A row names its first line by text, so it follows the line when code above it moves.
    ranges = defaultdict(list)
    for number, text in enumerate(open(path), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.rstrip("\n").split("\t")
        if len(fields) != 4 or not fields[3].strip():
            sys.exit(f"exclusions line {number}: four fields needed, the last a reason")
        source, count, expected = fields[0], int(fields[1]), fields[2].strip()
        lines = [line.strip() for line in (root / source).read_text().splitlines()]
        found = [index + 1 for index, line in enumerate(lines) if line == expected]
        if len(found) != 1:
            sys.exit(f"exclusions line {number}: '{expected}' is on {len(found)} lines of {source}")
        ranges[source].append((found[0], found[0] + count - 1))
    return ranges


def cover_labels(listing, root):
    labels = []
    for name in open(listing).read().split():
        for text in open(root / name):
            match = re.match(r"\s*(\w+)\s*:\s*$", text)
            if match:
                labels.append(match.group(1))
    return labels


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", nargs="+", help="coverage data files")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", required=True, help="file list of the cover modules")
    parser.add_argument("--root", default=".", help="tree the data was taken from")
    parser.add_argument("--missed", help="write every uncovered line and branch here")
    args = parser.parse_args()
    root = Path(args.root)

    counts, spans, hit_by = points(args.data)
    excluded = exclusions(args.exclusions, root)

    # LINES AND BRANCHES PER FILE
    line_hit = defaultdict(dict)
    branch_hit = defaultdict(dict)
    user_hit = defaultdict(int)
    for ident, count in counts.items():
        source, line, column, kind, name = ident
        if kind == "user":
            user_hit[name] += count
            continue
        if not source.startswith("rtl/") or source.startswith("rtl/sva/"):
            continue
        for number in span_lines(line, spans[ident]):
            line_hit[source][number] = line_hit[source].get(number, False) or count > 0
        if kind == "branch":
            branch_hit[source][(line, column, name)] = count > 0

    failed = []
    missed = []
    files = {}
    dropped = [0, 0]
    for source in sorted(set(line_hit) | set(branch_hit)):
        skip = excluded.get(source, [])
        kept = lambda number: not any(first <= number <= last for first, last in skip)
        lines = {n: hit for n, hit in line_hit[source].items() if kept(n)}
        branches = {k: hit for k, hit in branch_hit[source].items() if kept(k[0])}
        files[source] = (sum(lines.values()), len(lines), sum(branches.values()), len(branches))
        dropped[0] += len(line_hit[source]) - len(lines)
        dropped[1] += len(branch_hit[source]) - len(branches)
        missed += [f"{source}:{n} line" for n, hit in sorted(lines.items()) if not hit]
        missed += [f"{source}:{k[0]} {k[2]} (column {k[1]})" for k, hit in sorted(branches.items()) if not hit]
    for source in excluded:
        if source not in files:
            print(f"Note: no coverage data for {source}, which has exclusions")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    def row(name, figures):
        return (f"{name:28} {figures[0]:6}/{figures[1]:<6} {percent(figures[0], figures[1]):6.1f}% "
                f"{figures[2]:6}/{figures[3]:<6} {percent(figures[2], figures[3]):6.1f}%")

    header = f"{'':28} {'lines':>21} {'branches':>21}"
    print(header)
    for source, figures in files.items():
        print(row(source, figures))

    units = defaultdict(lambda: [0, 0, 0, 0])
    for source, figures in files.items():
        units[unit_of(source)] = [a + b for a, b in zip(units[unit_of(source)], figures)]
    print()
    print(header)
    for unit in sorted(units):
        print(row(unit, units[unit]))
    totals = [sum(figures[i] for figures in files.values()) for i in range(4)]
    print(row("total", totals))
    print(f"Excluded: {dropped[0]} lines and {dropped[1]} branches")
    for unit in sorted(units):
        hit_lines, lines, hit_branches, branches = units[unit]
        if percent(hit_lines, lines) < TARGET:
            failed.append(f"line coverage of {unit} under {TARGET:.0f}%")
        if percent(hit_branches, branches) < TARGET:
            failed.append(f"branch coverage of {unit} under {TARGET:.0f}%")

    # COVER POINTS
    print()
    for label in cover_labels(args.covers, root):
        rows = sorted(hit_by.get(label, ()))
        shown = ", ".join(rows[:4]) + (f" and {len(rows) - 4} more" if len(rows) > 4 else "")
        print(f"{label:40} {user_hit.get(label, 0):10}  {shown}".rstrip())
        if not user_hit.get(label):
            failed.append(f"cover point {label} never hit")

    if args.missed:
        Path(args.missed).write_text("".join(line + "\n" for line in missed))

    line_pct, branch_pct = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    print()
    print(f"Line coverage {line_pct:.1f}% ({totals[0]}/{totals[1]}), branch coverage {branch_pct:.1f}% "
          f"({totals[2]}/{totals[3]}), target {TARGET:.0f}%")
    if totals[1] == 0 or totals[3] == 0:
        failed.append("no RTL line or branch in the coverage data")
    if line_pct < TARGET:
        failed.append(f"line coverage under {TARGET:.0f}%")
    if branch_pct < TARGET:
        failed.append(f"branch coverage under {TARGET:.0f}%")
    for reason in failed:
        print(f"FAIL: {reason}")
    sys.exit(1 if failed else 0)


main()
