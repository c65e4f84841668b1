#!/usr/bin/env python3
"""Proves surviving mutants equivalent to the design with eqy, one config per row id."""
import argparse
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
import run  # noqa: E402  the mutants' own table reader and line patcher


def prove(row):
    work = run.WORK / "equivalence" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    for part in ("rtl", "dv/sram", "dv/mutants/equivalence"):
        shutil.copytree(run.ROOT / part, work / "gold" / part)
    shutil.copytree(work / "gold" / "rtl", work / "gate" / "rtl")
    if not run.apply(row, work / "gate"):
        return "line gone"
    result = subprocess.run(["eqy", "-f", "-j", "1", str(HERE / f"{row['id']}.eqy"), "-d", "eqy"],
                            cwd=work, capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    return "equivalent" if result.returncode == 0 else "not proved"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="row ids, default every row with a config")
    args = parser.parse_args()

    header, *body = [line for line in run.TABLE.read_text().splitlines() if not line.startswith("#")]
    keys = header.split("\t")
    rows = {row["id"]: row for row in (dict(zip(keys, line.split("\t"))) for line in body)}
    ids = args.ids or sorted(path.stem for path in HERE.glob("*.eqy"))

    proved = 0
    for mutant in ids:
        outcome = prove(rows[mutant])
        proved += outcome == "equivalent"
        print(f"{mutant}  {rows[mutant]['file']:24} {outcome}")
    print(f"{proved} passed, {len(ids) - proved} failed")
    sys.exit(0 if proved == len(ids) else 1)


if __name__ == "__main__":
    main()
