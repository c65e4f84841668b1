#!/usr/bin/env python3
"""Draws one-line RTL faults and appends them to the mutant table."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("table.tsv")

# Fixed operator list, tried in this order on the drawn line; the first that applies is taken.
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("plus-to-minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("minus-to-plus", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("lt-to-le", r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    ("gt-to-ge", r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    ("ge-to-gt", r"(?<=[\w)\]]) >= (?=[\w(])", " > "),
    ("xor-to-or", r"(?<=[\w)\]]) \^ (?=[\w(])", " | "),
    ("and-to-or-bit", r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
    ("or-to-and-bit", r"(?<=[\w)\]]) \| (?=[\w(~])", " & "),
    ("fill-zero-to-one", r"'0\b", "'1"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|req|grant|enable|start|done|busy|full|empty)\b|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|logic|assert|assume|cover|a_|$)")

# The notification merge has only four lines the operators apply to, so the arbiter it
# instantiates is drawn with it and its rows run against the notification testbench.
UNITS = {
    "lrx": ("rtl/pc_lrx*.sv", "unit-link"),
    "ltx": ("rtl/pc_ltx*.sv", "unit-link"),
    "fc": ("rtl/pc_fc*.sv", "unit-fc"),
    "cbuf": ("rtl/pc_cbuf*.sv", "unit-cbuf"),
    "inq": ("rtl/pc_inq*.sv", "unit-inq"),
    "outq": ("rtl/pc_outq*.sv", "unit-outq"),
    "alloc": ("rtl/pc_alloc*.sv", "unit-alloc"),
    "xbar": ("rtl/pc_xbar.sv", "unit-xbar"),
    "notify": ("rtl/pc_notify.sv rtl/pc_rr_arb.sv", "unit-notify"),
    "ras": ("rtl/pc_ras.sv", "unit-csr"),
    "csr": ("rtl/pc_csr*.sv", "unit-csr"),
}


def candidates(unit_names=None, files=None):
    rows = []
    for unit, (pattern, test) in UNITS.items():
        if unit_names and unit not in unit_names:
            continue
        for path in sorted(path for part in pattern.split() for path in ROOT.glob(part)):
            if files and not any(path.match(name) for name in files):
                continue
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if SKIP.match(text) or "assert" in text:
                    continue
                for name, regex, replacement in OPERATORS:
                    if re.search(regex, text):
                        kind = "control" if CONTROL_WORDS.search(text) else "data"
                        rows.append((unit, str(path.relative_to(ROOT)), number, kind, test))
                        break
    return rows


def shuf(lines, count, seed):
    source = ROOT / "build" / "mutants" / f"seed-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return out.stdout.splitlines()


def mutate(text):
    for name, regex, replacement in OPERATORS:
        if re.search(regex, text):
            return name, re.sub(regex, replacement, text, count=1)
    return None, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=("both", "control", "data"), default="both",
                        help="draw only one kind, to replace rows of that kind that left the table")
    parser.add_argument("--unit", action="append", choices=sorted(UNITS),
                        help="draw only from this unit's files (repeatable)")
    parser.add_argument("--file", action="append",
                        help="draw only from files matching this pattern, such as rtl/pc_ltx_rbuf.sv")
    parser.add_argument("--share", choices=("ci", "full"), default="full",
                        help="share column of the new rows")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, leave the table")
    args = parser.parse_args()

    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    comments = [line for line in existing if line.startswith("#")]
    rows = [line for line in existing if line and not line.startswith("#")]
    taken = {tuple(line.split("\t")[1:3]) for line in rows[1:]}
    pool = [row for row in candidates(args.unit, args.file) if (row[1], str(row[2])) not in taken]
    keyed = [f"{unit}\t{path}\t{number}\t{kind}\t{test}" for unit, path, number, kind, test in pool]
    control = [k for k in keyed if k.split("\t")[3] == "control"]
    data = [k for k in keyed if k.split("\t")[3] == "data"]

    # A small unit may hold fewer lines of one kind than half the count. Its other kind then
    # makes up the rest, so the draw still has its count, and the note says so.
    half = {"both": args.count // 2, "control": args.count, "data": 0}[args.kind]
    if args.kind == "both" and len(control) + len(data) >= args.count:
        half = max(min(half, len(control)), args.count - len(data))
        if half != args.count // 2:
            print(f"{half} control and {args.count - half} data lines: the unit has too few of one kind")
    drawn = shuf(control, half, args.seed) if half else []
    drawn += shuf(data, args.count - half, args.seed) if args.count > half else []
    if len(drawn) < args.count:
        sys.exit(f"only {len(drawn)} lines could be drawn")

    next_id = max((int(line.split("\t")[0][1:]) for line in rows[1:]), default=-1) + 1
    first_id = next_id
    header = rows[:1] or ["id\tfile\tline\tunit\tkind\toperator\told\tnew\ttest\tshare"]
    added = []
    for key in drawn:
        unit, path, number, kind, test = key.split("\t")
        old = (ROOT / path).read_text().splitlines()[int(number) - 1]
        operator, new = mutate(old)
        added.append("\t".join([f"M{next_id:02d}", path, number, unit, kind, operator, old.strip(), new.strip(),
                                test, args.share]))
        next_id += 1
    if args.dry_run:
        print("\n".join(added))
        return

    # The command of every draw goes into the header comment, so a draw can be repeated.
    command = " ".join(["dv/mutants/draw.py"] + sys.argv[1:])
    comments.append(f"# M{first_id:02d}-M{next_id - 1:02d}: {command}")
    TABLE.write_text("\n".join(comments + header + rows[1:] + added) + "\n")


if __name__ == "__main__":
    main()
