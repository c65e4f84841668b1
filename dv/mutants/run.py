#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs the test that should catch it."""
import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
import uuid
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("table.tsv")
WORK = ROOT / "build" / "mutants"
CACHE = ROOT / "build" / "objects"
RESULTS = ROOT / "build" / "test-logs"
TIMEOUT = 900
PARTS = ("rtl", "dv", "tools", "include", "Makefile")


def tests():
    found = {}
    for line in (ROOT / "dv" / "tests.list").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, status, target, command = line.split(None, 3)
            found[name] = (target, command)
    return found


SHARES = ("ci", "full")


# A row with the wrong number of fields or an unknown share stops the run, so that no row is
# left out of a run without notice.
def read_table():
    header, *body = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    keys = header.split("\t")
    rows = []
    for number, line in enumerate(body, start=2):
        fields = line.split("\t")
        if len(fields) != len(keys):
            sys.exit(f"table row {number}: {len(fields)} fields, the header has {len(keys)}")
        row = dict(zip(keys, fields))
        if row["share"] not in SHARES:
            sys.exit(f"table row {number}: share '{row['share']}' is neither ci nor full")
        rows.append(row)
    return rows


# LINE CHECK
def nearest_line(lines, text, number):
    matches = [i + 1 for i, line in enumerate(lines) if line.strip() == text]
    return min(matches, key=lambda found: abs(found - number)) if matches else None


def check_lines(rows):
    wrong = 0
    seen = {}
    for row in rows:
        path = ROOT / row["file"]
        number = int(row["line"])
        if not path.is_file():
            print(f"{row['id']}  {row['file']}:{number}  file gone")
            wrong += 1
            continue
        lines = path.read_text().splitlines()
        if number <= len(lines) and lines[number - 1].strip() == row["old"]:
            key = (row["file"], number, row["new"])
            if key in seen:
                print(f"{row['id']}  {row['file']}:{number}  same fault as {seen[key]}")
            seen.setdefault(key, row["id"])
            continue
        found = nearest_line(lines, row["old"], number)
        where = f"nearest line holding its text: {found}" if found else "line gone"
        print(f"{row['id']}  {row['file']}:{number}  {where}")
        wrong += 1
    print(f"{len(rows) - wrong} rows on their lines, {wrong} not")
    return wrong == 0 and check_share(rows)


def check_share(rows):
    units = sorted({row["unit"] for row in rows})
    missing = [unit for unit in units if not any(row["unit"] == unit and row["share"] == "ci" for row in rows)]
    for unit in missing:
        print(f"unit {unit} has no row in the ci share")
    return not missing


# OBJECT CACHE
# Every compiler call of a Verilator build is keyed on the compiler, its arguments, its source,
# the files that the source includes by quoted name, and every header in the object folder (the
# precompiled header is made from them). The path of the tree is taken out of the key, so that
# a copy of the tree finds the objects of the tree it was copied from. A mutant changes only a
# few of the generated files, and the others are taken from the build of the test step.
def tree_root(folder):
    for candidate in [folder, *folder.parents]:
        if (candidate / "rtl" / "pc_switch.f").is_file():
            return str(candidate)
    return None


def included_files(source):
    found = []
    pending = [source]
    while pending:
        path = pending.pop()
        if path in found:
            continue
        found.append(path)
        for name in re.findall(rb'^[ \t]*#[ \t]*include[ \t]*"([^"]+)"', path.read_bytes(), re.M):
            candidate = path.parent / name.decode()
            if candidate.is_file():
                pending.append(candidate)
    return found


def compile_cached(command):
    cache = os.environ.get("MUTANT_OBJECT_CACHE")
    args = list(command[1:])
    output = args[args.index("-o") + 1] if "-o" in args else None
    rest = [arg for i, arg in enumerate(args) if arg != "-o" and (i == 0 or args[i - 1] != "-o")]
    source = Path(rest[-1]) if rest else None
    if output is None and "-c" in args and source is not None:
        output = source.with_suffix(".o").name
    if not cache or output is None or source is None or not source.is_file():
        return subprocess.call(command)
    outputs = [Path(output)]
    if "-MMD" in args:
        outputs.append(Path(output).with_suffix(".d"))

    root = tree_root(Path.cwd().resolve())
    def neutral(text):
        return text.replace(root, "<tree>") if root else text

    digest = hashlib.sha256()
    compiler = Path(shutil.which(command[0]) or command[0]).resolve()
    if compiler.is_file():
        stat = compiler.stat()
        digest.update(f"{compiler} {stat.st_size} {stat.st_mtime_ns}\0".encode())
    for part in command:
        digest.update(neutral(part).encode() + b"\0")
    # Verilator's own library files see no header of the object folder, so every testbench
    # shares their objects.
    library = (source.resolve().parent / "verilated.h").is_file() and "-include" not in args
    headers = [] if library else sorted(Path(".").glob("*.h"))
    for path in included_files(source) + headers:
        digest.update(neutral(str(path)).encode() + b"\0" + path.read_bytes())
    entry = Path(cache) / digest.hexdigest()

    if entry.is_dir():
        for index, path in enumerate(outputs):
            shutil.copyfile(entry / str(index), path)
        return 0

    status = subprocess.call(command)
    if status == 0 and all(path.is_file() for path in outputs):
        staging = Path(cache) / f".{uuid.uuid4().hex}"
        staging.mkdir(parents=True)
        for index, path in enumerate(outputs):
            shutil.copyfile(path, staging / str(index))
        try:
            staging.rename(entry)
        except OSError:
            shutil.rmtree(staging, ignore_errors=True)
    return status


# TREE DIGEST
# The test step records it with its results, and the mutant runner takes those results for the
# unmutated tree only where the digest is unchanged.
def tree_digest():
    files = []
    for part in PARTS:
        path = ROOT / part
        found = [path] if path.is_file() else sorted(path.rglob("*"))
        files += [item for item in found if item.is_file() and "mutants" not in item.relative_to(ROOT).parts
                  and "__pycache__" not in item.parts]
    digest = hashlib.sha256()
    for path in files:
        digest.update(str(path.relative_to(ROOT)).encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()


def test_step_results():
    try:
        if (RESULTS / "tree").read_text().strip() != tree_digest():
            return {}
        lines = (RESULTS / "results.tsv").read_text().splitlines()
    except OSError:
        return {}
    return {fields[0]: fields[2] for fields in (line.split("\t") for line in lines) if len(fields) == 4}


# MUTANT RUNS
def copy_tree(tree):
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for part in PARTS:
        source = ROOT / part
        if source.is_dir():
            shutil.copytree(source, tree / part, ignore=shutil.ignore_patterns("mutants"))
        elif source.exists():
            shutil.copy2(source, tree / part)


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


def build(tree, target, options):
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "BUILD")}
    environment["OBJCACHE"] = f"{sys.executable} {Path(__file__).resolve()} --compile" if options.cache else ""
    environment["MUTANT_OBJECT_CACHE"] = str(CACHE)
    command = ["make", "-s", target, "NPROC=1", "BUILD=build"]
    if options.opt:
        command.append(f"SIM_OPT=-{options.opt}")
    return subprocess.run(command, cwd=tree, env=environment, capture_output=True, text=True).returncode == 0


def run_test(tree, command):
    try:
        result = subprocess.run(["bash", "-c", command], cwd=tree, capture_output=True, text=True,
                                timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return None
    return result.returncode == 0


def run_reference(target, names, test_table, options):
    tree = WORK / "reference"
    if not build(tree, target, options):
        return {name: "does not build unmutated" for name in names}
    problems = {}
    for name in names:
        passed = run_test(tree, test_table[name][1])
        problems[name] = None if passed else ("times out unmutated" if passed is None else "fails unmutated")
    return problems


def run_one(row, test_table, options):
    tree = WORK / row["id"]
    copy_tree(tree)
    if not apply(row, tree):
        return row["id"], "line gone"
    # A mutant that is not legal SystemVerilog does not build, even where one simulator takes it.
    legal = subprocess.run(["slang", "-q", "-f", "rtl/pc_switch.f", "-f", "dv/sim.f", "--top", "pc_switch"],
                           cwd=tree, capture_output=True, text=True)
    if legal.returncode != 0:
        return row["id"], "no build"
    if row["test"].startswith("waived"):
        return row["id"], "waived"
    # An equivalence that no config proves stands on the argument written in its row, and is
    # counted apart from the proved ones.
    if row["test"].startswith("equivalent"):
        if not (Path(__file__).with_name("equivalence") / f"{row['id']}.eqy").is_file():
            return row["id"], "equivalent (argued)"
        import equivalence.prove as prove
        return row["id"], prove.prove(row)
    target, command = test_table[row["test"]]
    if not build(tree, target, options):
        return row["id"], "no build"
    passed = run_test(tree, command)
    if passed is None:
        return row["id"], "survived (wall-clock time-out)"
    shutil.rmtree(tree, ignore_errors=True)
    return row["id"], "survived" if passed else "killed"


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--compile":
        sys.exit(compile_cached(sys.argv[2:]))
    if sys.argv[1:] == ["--digest"]:
        print(tree_digest())
        return

    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated units whose mutants run")
    parser.add_argument("--rows", default="", help="comma-separated row ids that run, in this order")
    parser.add_argument("--share", choices=SHARES, help="only the rows of this share")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--check", action="store_true",
                        help="only confirm that every row names a line holding its old text")
    parser.add_argument("--opt", default="",
                        help="C++ optimization level of the mutant builds, empty for the Makefile's own")
    parser.add_argument("--no-cache", dest="cache", action="store_false",
                        help="compile every mutant build in full")
    options = parser.parse_args()

    rows = read_table()
    if options.check:
        sys.exit(0 if check_lines(rows) else 1)
    if options.share == "ci" and not check_share(rows):
        sys.exit(1)
    units = set(options.units.split(",")) if options.units else None
    chosen = set(options.rows.split(",")) if options.rows else None
    rows = [row for row in rows if (units is None or row["unit"] in units)
            and (chosen is None or row["id"] in chosen)
            and (options.share is None or row["share"] == options.share)]
    if chosen is not None:
        order = options.rows.split(",")
        rows.sort(key=lambda row: order.index(row["id"]))
    test_table = tests()
    started = time.time()

    # Every test must pass on the unmutated tree. A test that passed in the test step on the same
    # sources is taken as it is, and the others are built and run on an unmutated copy first.
    CACHE.mkdir(parents=True, exist_ok=True)
    earlier = test_step_results()
    targets = {}
    for name in sorted({row["test"] for row in rows if row["test"] in test_table}):
        if earlier.get(name) == "PASS" and (ROOT / test_table[name][0]).is_file():
            print(f"{name} passed in the test step on these sources")
        else:
            targets.setdefault(test_table[name][0], []).append(name)
    broken = {}
    if targets:
        copy_tree(WORK / "reference")
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for problems in pool.map(lambda item: run_reference(*item, test_table, options), targets.items()):
            broken.update(problems)
    for test, problem in broken.items():
        if problem:
            print(f"{test} {problem}, so its rows count as failed")

    results = {}
    runnable = [row for row in rows if not broken.get(row["test"])]
    for row in rows:
        if broken.get(row["test"]):
            results[row["id"]] = f"test {broken[row['test']]}"
    # Each outcome is printed as it comes, so a run cut short still leaves its results.
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        pending = [pool.submit(run_one, row, test_table, options) for row in runnable]
        for future in concurrent.futures.as_completed(pending):
            mutant, outcome = future.result()
            results[mutant] = outcome
            print(f"{mutant}  {outcome}  at {time.time() - started:.0f} s", flush=True)
    waived = sum(1 for outcome in results.values() if outcome == "waived")
    if waived > 2:
        print(f"{waived} rows waived, at most two are allowed")
        results = {mutant: ("too many waivers" if outcome == "waived" else outcome)
                   for mutant, outcome in results.items()}
    killed = sum(1 for outcome in results.values()
                 if outcome in ("killed", "equivalent", "equivalent (argued)", "waived"))
    for row in rows:
        print(f"{row['id']}  {row['unit']:6} {row['test'][:28]:28} {results[row['id']]}")
    tally = {}
    for outcome in results.values():
        tally[outcome] = tally.get(outcome, 0) + 1
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(tally.items())))
    survivors = len(rows) - killed
    print(f"{killed} passed, {survivors} failed in {time.time() - started:.0f} s")
    sys.exit(0 if survivors == 0 else 1)


if __name__ == "__main__":
    main()
