#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs the test that should catch it."""
import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import uuid
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("table.tsv")
EQUIVALENCE = Path(__file__).with_name("equivalence")
WORK = ROOT / "build" / "mutants"
CACHE = ROOT / "build" / "objects"
RESULTS = ROOT / "build" / "test-logs"
TIMEOUT = 900
BUILD_TIMEOUT = 3600
WAIVERS = 2
# Every testbench marks a failed check with one of these at the start of a line, and so does
# the simulator for an assertion.
FAILURE = re.compile(r"^(\[\d+\] )?(FAIL|ERROR)\b|^%Error")
# Mean wall seconds of a row by testbench, from the whole-table run on c1e5623
COST = {
    "build/tb/inq/sim": 103,
    "build/tb/cbuf/sim": 76,
    "build/tb/outq/sim": 76,
    "proof": 67,
    "build/tb/csr/sim": 60,
    "build/tb/link/sim": 55,
    "build/tb/alloc/sim": 46,
    "build/tb/xbar/sim": 34,
    "build/tb/fc/sim": 25,
    "build/tb/notify/sim": 8,
    "other": 60,
}
PARTS = ("rtl", "dv", "tools", "include", "Makefile")


def tests():
    found = {}
    for line in (ROOT / "dv" / "tests.list").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, status, target, command = line.split(None, 3)
            found[name] = (target, command)
    return found


# A row with the wrong number of fields stops the run, so that no row is left out without notice.
def read_table():
    header, *body = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    keys = header.split("\t")
    rows = []
    for number, line in enumerate(body, start=2):
        fields = line.split("\t")
        if len(fields) != len(keys):
            sys.exit(f"table row {number}: {len(fields)} fields, the header has {len(keys)}")
        rows.append(dict(zip(keys, fields)))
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
    return wrong == 0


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


def cache_folder():
    return Path(os.environ.get("MUTANT_OBJECT_CACHE") or CACHE)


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
    if os.environ.get("MUTANT_COMPILE_LOG"):
        with open(os.environ["MUTANT_COMPILE_LOG"], "a") as log:
            log.write(f"{source.name}\n")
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


class Run:
    """One child process group, its wall and CPU time, and why it ended."""

    def __init__(self, command, cwd, log, limit, environment=None, stop=None):
        start = time.time()
        self.expired = False
        self.stopped = False
        with open(log, "a") as output:
            output.write(f"$ {' '.join(command)}\n")
            output.flush()
            process = subprocess.Popen(command, cwd=cwd, env=environment, stdin=subprocess.DEVNULL,
                                       stdout=subprocess.PIPE if stop else output,
                                       stderr=subprocess.STDOUT, text=True, errors="replace",
                                       start_new_session=True)
            timer = threading.Timer(limit, self.expire, [process])
            timer.start()
            if stop:
                for line in process.stdout:
                    output.write(line)
                    if stop.search(line):
                        self.stopped = True
                        self.end(process)
                        break
                process.stdout.close()
            _, status, usage = os.wait4(process.pid, 0)
            timer.cancel()
            process.returncode = self.status = os.waitstatus_to_exitcode(status)
            self.wall = time.time() - start
            self.cpu = usage.ru_utime + usage.ru_stime
            output.write(f"# exit {self.status}, {self.wall:.1f} s wall, {self.cpu:.1f} s CPU\n")

    def expire(self, process):
        self.expired = True
        self.end(process)

    @staticmethod
    def end(process):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass


def build(tree, target, options, log):
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "BUILD")}
    environment["OBJCACHE"] = f"{sys.executable} {Path(__file__).resolve()} --compile" if options.cache else ""
    environment["MUTANT_OBJECT_CACHE"] = str(cache_folder())
    environment["MUTANT_COMPILE_LOG"] = str(tree / "compiled")
    command = ["make", "-s", target, "NPROC=1", "BUILD=build"]
    if options.opt:
        command.append(f"SIM_OPT=-{options.opt}")
    return Run(command, tree, log, BUILD_TIMEOUT, environment)


# Output is line-buffered so that the first failure line is seen when it is printed.
def run_test(tree, command, log, stop):
    return Run(["stdbuf", "-oL", "-eL", "bash", "-c", command], tree, log, TIMEOUT,
               stop=FAILURE if stop else None)


def run_reference(target, names, test_table, options):
    tree = WORK / "reference"
    made = build(tree, target, options, WORK / "logs" / f"reference-{Path(target).parent.name}.log")
    if made.status != 0:
        return {name: ("does not build unmutated", False) for name in names}
    problems = {}
    for name in names:
        log = WORK / "logs" / f"reference-{name}.log"
        log.unlink(missing_ok=True)
        ran = run_test(tree, test_table[name][1], log, stop=False)
        problem = None if ran.status == 0 else "times out unmutated" if ran.expired else "fails unmutated"
        problems[name] = (problem, clean_log(log))
    return problems


def clean_log(log):
    try:
        return not any(FAILURE.search(line) for line in log.read_text(errors="replace").splitlines())
    except OSError:
        return False


def run_one(row, test_table, options):
    tree = WORK / row["id"]
    log = WORK / "logs" / f"{row['id']}.log"
    log.unlink(missing_ok=True)
    copy_tree(tree)
    spent = []

    def measured(run):
        spent.append(run)
        return run

    def outcome():
        if not apply(row, tree):
            return "line gone"
        # A mutant that is not legal SystemVerilog does not build, even where one simulator takes it.
        legal = measured(Run(["slang", "-q", "-f", "rtl/pc_switch.f", "-f", "dv/sim.f", "--top", "pc_switch"],
                             tree, log, TIMEOUT))
        if legal.status != 0:
            return "no build"
        if row["test"].startswith("waived"):
            return "waived"
        if row["test"].startswith("equivalent"):
            if not (EQUIVALENCE / f"{row['id']}.eqy").is_file():
                return "equivalent without proof"
            proof = measured(Run([sys.executable, str(EQUIVALENCE / "prove.py"), row["id"]], ROOT, log, TIMEOUT))
            return "proof time-out" if proof.expired else "proved equivalent" if proof.status == 0 else "proof fails"
        if row["test"] not in test_table:
            return "test not in the list"
        target, command = test_table[row["test"]]
        made = measured(build(tree, target, options, log))
        if made.status != 0:
            return "build time-out" if made.expired else "no build"
        ran = measured(run_test(tree, command, log, stop=True))
        if ran.expired:
            return "time-out"
        if ran.stopped:
            return "killed at its first failure"
        return "killed" if ran.status != 0 else "survived"

    start = time.time()
    try:
        result = outcome()
    except (OSError, subprocess.SubprocessError) as error:
        result = f"runner error: {error}"
    compiled = tree / "compiled"
    count = len(compiled.read_text().splitlines()) if compiled.is_file() else 0
    if result != "no build":
        shutil.rmtree(tree, ignore_errors=True)
    return {"outcome": result, "wall": time.time() - start, "cpu": sum(run.cpu for run in spent),
            "compiled": count}


# Every test must pass on the unmutated tree. A test that passed in the test step on the same
# sources is taken as it is, and the others are built and run on an unmutated copy.
def references(rows, test_table, options):
    earlier = test_step_results()
    targets = {}
    found = {}
    for name in sorted({row["test"] for row in rows if row["test"] in test_table}):
        if earlier.get(name) == "PASS" and (ROOT / test_table[name][0]).is_file():
            print(f"{name} passed in the test step on these sources")
            found[name] = (None, clean_log(RESULTS / f"{name}.log"))
        else:
            targets.setdefault(test_table[name][0], []).append(name)
    if targets:
        copy_tree(WORK / "reference")
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for problems in pool.map(lambda item: run_reference(*item, test_table, options), targets.items()):
            found.update(problems)
    for name, (problem, clean) in sorted(found.items()):
        if problem:
            print(f"{name} {problem}, so its rows survive")
        elif not clean:
            print(f"{name} prints a failure line unmutated, so a stop at one is no kill")
    return found


def label(row):
    return row["test"].split(":")[0] if row["test"].startswith(("waived", "equivalent")) else row["test"]


def category(outcome):
    if outcome.startswith("killed"):
        return "killed"
    return outcome if outcome in ("proved equivalent", "waived") else "survived"


# Rows start in order of their estimated cost, the longest first, so that the last rows to
# end are short ones.
def estimate(row, test_table):
    if row["test"].startswith("equivalent"):
        return COST["proof"]
    if row["test"] in test_table:
        return COST.get(test_table[row["test"]][0], COST["other"])
    return 0


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--compile":
        sys.exit(compile_cached(sys.argv[2:]))
    if sys.argv[1:] == ["--digest"]:
        print(tree_digest())
        return

    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated units whose mutants run")
    parser.add_argument("--rows", default="", help="comma-separated row ids that run, in this order")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--after", type=int, default=0,
                        help="process id of a test step that runs beside, whose results are taken when it ends")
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
    units = set(options.units.split(",")) if options.units else None
    chosen = set(options.rows.split(",")) if options.rows else None
    rows = [row for row in rows if (units is None or row["unit"] in units)
            and (chosen is None or row["id"] in chosen)]
    test_table = tests()
    started = time.time()
    if chosen is not None:
        order = options.rows.split(",")
        runnable = sorted(rows, key=lambda row: order.index(row["id"]))
    else:
        runnable = sorted(rows, key=lambda row: -estimate(row, test_table))

    # Rows stop at their first failure line, which counts as a kill only if the unmutated test
    # prints no such line. With --after the rows run beside the test step and take its results
    # when it ends, so the unmutated objects must already be in the cache.
    shutil.rmtree(WORK / "logs", ignore_errors=True)
    (WORK / "logs").mkdir(parents=True)
    cache_folder().mkdir(parents=True, exist_ok=True)
    if not options.after:
        reference = references(rows, test_table, options)
        print(f"references ready at {time.time() - started:.0f} s", flush=True)

    # Each outcome is printed as it comes, so a run cut short still leaves its results.
    results = {}
    if not options.after:
        for row in runnable:
            if reference.get(row["test"], (None, True))[0]:
                results[row["id"]] = {"outcome": "", "wall": 0.0, "cpu": 0.0, "compiled": 0}
        runnable = [row for row in runnable if row["id"] not in results]
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        pending = {pool.submit(run_one, row, test_table, options): row for row in runnable}
        for future in concurrent.futures.as_completed(pending):
            row = pending[future]
            result = results[row["id"]] = future.result()
            print(f"{row['id']:5} {row['unit']:6} {label(row):26} {result['outcome']:28} "
                  f"{result['wall']:5.0f} s wall {result['cpu']:6.0f} s CPU {result['compiled']:3} compiled  "
                  f"at {time.time() - started:.0f} s", flush=True)

    if options.after:
        while Path(f"/proc/{options.after}").exists():
            time.sleep(5)
        print(f"test step ended at {time.time() - started:.0f} s", flush=True)
        reference = references(rows, test_table, options)
    for row in rows:
        problem, clean = reference.get(row["test"], (None, True))
        if problem:
            results[row["id"]]["outcome"] = f"test {problem}"
        elif results[row["id"]]["outcome"] == "killed at its first failure" and not clean:
            results[row["id"]]["outcome"] = "stopped, test prints failures"

    # COST PER TESTBENCH
    kinds = {}
    for row in rows:
        if row["test"] in test_table and results[row["id"]]["cpu"] > 0:
            kinds.setdefault(Path(test_table[row["test"]][0]).parent.name, []).append(results[row["id"]])
    for kind, runs in sorted(kinds.items()):
        print(f"{kind:10} {len(runs):3} rows, wall {sum(run['wall'] for run in runs) / len(runs):5.0f} s mean "
              f"{max(run['wall'] for run in runs):5.0f} s max, CPU {sum(run['cpu'] for run in runs) / len(runs):5.0f} s "
              f"mean, {max(run['compiled'] for run in runs)} files compiled at most")

    # COUNTS
    tally = {name: 0 for name in ("killed", "proved equivalent", "waived", "survived")}
    for row in rows:
        tally[category(results[row["id"]]["outcome"])] += 1
    for row in rows:
        if category(results[row["id"]]["outcome"]) == "survived":
            print(f"{row['id']:5} {row['unit']:6} {label(row):26} {results[row['id']]['outcome']}")
    print(f"rows ended in {time.time() - started:.0f} s")
    print(f"mutants: {tally['killed']} killed, {tally['proved equivalent']} proved equivalent, "
          f"{tally['waived']} waived, {tally['survived']} survived ({len(rows)} rows)", flush=True)
    if tally["waived"] > WAIVERS:
        print(f"{tally['waived']} rows waived, at most {WAIVERS} may be")
    sys.exit(0 if tally["survived"] == 0 and tally["waived"] <= WAIVERS else 1)


if __name__ == "__main__":
    main()
