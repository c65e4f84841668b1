#!/usr/bin/env python3
"""usage: layout_table.py BUILD_SYN_DIR DOC BLOCK .."""
import pathlib
import re
import sys

HEADING = "Layout results\n--------------\n"
COLUMNS = [("Block", 12), ("Cells", 8), ("Macros", 6), ("Die mm2", 8), ("Util %", 6),
           ("Setup slow", 10), ("Hold slow", 9), ("Setup fast", 10), ("Hold fast", 9),
           ("DRC", 5), ("Equal", 5)]


def fail(message):
    sys.exit(f"layout_table: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


def summary(path):
    values = {}
    for line in read(path):
        words = line.split()
        if words == ["corner", "setup_wns", "setup_tns", "hold_wns", "hold_tns"]:
            continue
        try:
            if len(words) == 5 and words[0] in ("slow", "fast"):
                values[words[0]] = (float(words[1]), float(words[3]))
            elif len(words) == 2 and words[0] in ("unrouted_nets", "cells", "macros", "router_drc_errors"):
                values[words[0]] = int(words[1])
            elif len(words) == 2 and words[0] in ("die_area_um2", "utilization_pct"):
                values[words[0]] = float(words[1])
            else:
                raise ValueError
        except ValueError:
            fail(f"{path}: cannot read '{line}'")
    needed = {"slow", "fast", "unrouted_nets", "cells", "macros", "router_drc_errors",
              "die_area_um2", "utilization_pct"}
    if needed - values.keys():
        fail(f"{path}: no {', '.join(sorted(needed - values.keys()))}")
    return values


def equivalence(path):
    steps = set()
    for line in read(path):
        words = line.split()
        if len(words) != 2 or words[1] != "equal" or words[0] not in ("rtl_to_synthesized", "synthesized_to_routed"):
            fail(f"{path}: cannot read '{line}'")
        steps.add(words[0])
    return "yes" if len(steps) == 2 else "no"


def row(cells):
    return "  ".join(f"{cell:<{width}}" if index == 0 else f"{cell:>{width}}"
                     for index, (cell, (_, width)) in enumerate(zip(cells, COLUMNS))).rstrip()


def main():
    if len(sys.argv) < 4:
        fail(__doc__)
    syn = pathlib.Path(sys.argv[1])
    doc = pathlib.Path(sys.argv[2])
    rule = "  ".join("=" * width for _, width in COLUMNS)
    lines = [rule, row([name for name, _ in COLUMNS]), rule]
    for block in sys.argv[3:]:
        values = summary(syn / "pnr" / block / "reports/ihp-sg13g2" / block / "base/layout_summary.txt")
        if values["unrouted_nets"]:
            fail(f"{block}: {values['unrouted_nets']} unrouted nets")
        # A proof from before the last layout of the block does not count.
        proof = syn / "equiv" / block / "equivalence.txt"
        routed = syn / "pnr" / block / "results/ihp-sg13g2" / block / "base/6_final.v"
        equal = equivalence(proof)
        if not routed.is_file() or proof.stat().st_mtime < routed.stat().st_mtime:
            fail(f"{proof} is older than the layout of {block}")
        lines.append(row([block, f"{values['cells']:,}", str(values["macros"]),
                          f"{values['die_area_um2'] / 1e6:.3f}", f"{values['utilization_pct']:.0f}",
                          f"{values['slow'][0]:.3f}", f"{values['slow'][1]:.3f}",
                          f"{values['fast'][0]:.3f}", f"{values['fast'][1]:.3f}",
                          str(values["router_drc_errors"]), equal]))
    lines.append(rule)
    table = "\n".join(lines) + "\n"

    text = doc.read_text()
    start = text.find(HEADING)
    if start < 0:
        fail(f"{doc}: no section Layout results")
    match = re.compile(r"^=[= ]+\n.*?\n=[= ]+\n(?:.*\n)*?=[= ]+\n", re.M).search(text, start)
    if not match:
        fail(f"{doc}: no table under Layout results")
    doc.write_text(text[:match.start()] + table + text[match.end():])
    print(table, end="")


if __name__ == "__main__":
    main()
