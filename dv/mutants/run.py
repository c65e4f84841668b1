#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs the test that should catch it."""
import argparse
import concurrent.futures
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("table.tsv")
WORK = ROOT / "build" / "mutants"
TIMEOUT = 900


def tests():
    found = {}
    for line in (ROOT / "dv" / "tests.list").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, status, target, command = line.split(None, 3)
            found[name] = (target, command)
    return found


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_one(row, test_table):
    tree = WORK / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for part in ("rtl", "dv", "tools", "Makefile"):
        source = ROOT / part
        if source.is_dir():
            shutil.copytree(source, tree / part, ignore=shutil.ignore_patterns("mutants"))
        else:
            shutil.copy2(source, tree / part)
    if not apply(row, tree):
        return row["id"], "line gone"
    # A mutant that is not legal SystemVerilog does not build, even where one simulator takes it.
    legal = subprocess.run(["slang", "-q", "-f", "rtl/pc_switch.f", "-f", "dv/sim.f", "--top", "pc_switch"],
                           cwd=tree, capture_output=True, text=True)
    if legal.returncode != 0:
        return row["id"], "no build"
    if row["test"].startswith("waived"):
        return row["id"], "waived"
    if row["test"].startswith("equivalent"):
        import equivalence.prove as prove
        return row["id"], prove.prove(row)
    target, command = test_table[row["test"]]
    build = subprocess.run(["make", "-s", target, "NPROC=1", "BUILD=build"], cwd=tree,
                           capture_output=True, text=True)
    if build.returncode != 0:
        return row["id"], "no build"
    try:
        result = subprocess.run(["bash", "-c", command], cwd=tree, capture_output=True, text=True,
                                timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row["id"], "survived (wall-clock time-out)"
    outcome = "killed" if result.returncode != 0 else "survived"
    shutil.rmtree(tree, ignore_errors=True)
    return row["id"], outcome


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated units whose mutants run")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    header, *body = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    keys = header.split("\t")
    rows = [dict(zip(keys, line.split("\t"))) for line in body]
    units = set(args.units.split(",")) if args.units else None
    rows = [row for row in rows if units is None or row["unit"] in units]
    test_table = tests()

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for mutant, outcome in pool.map(lambda row: run_one(row, test_table), rows):
            results[mutant] = outcome
    waived = sum(1 for outcome in results.values() if outcome == "waived")
    if waived > 2:
        print(f"{waived} rows waived, at most two are allowed")
        results = {mutant: ("too many waivers" if outcome == "waived" else outcome)
                   for mutant, outcome in results.items()}
    killed = sum(1 for outcome in results.values() if outcome in ("killed", "equivalent", "waived"))
    for row in rows:
        print(f"{row['id']}  {row['unit']:6} {row['test']:28} {results[row['id']]}")
    survivors = len(rows) - killed
    print(f"{killed} passed, {survivors} failed")
    sys.exit(0 if survivors == 0 else 1)


if __name__ == "__main__":
    main()
