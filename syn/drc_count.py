#!/usr/bin/env python3
"""usage: drc_count.py DRC_RUN_DIR"""
import pathlib
import sys
import xml.etree.ElementTree as ElementTree

if len(sys.argv) != 2:
    sys.exit(__doc__)
counts = {}
for report in sorted(pathlib.Path(sys.argv[1]).glob("*.lyrdb")):
    for item in ElementTree.parse(report).getroot().iter("item"):
        rule = item.findtext("category", "").strip("'")
        counts[rule] = counts.get(rule, 0) + 1
for rule, count in sorted(counts.items()):
    print(f"{rule:24} {count}")
print(f"{'total':24} {sum(counts.values())}")
