#!/usr/bin/env python3
"""Covergroup bins of the attention testbench, summed over the coverage data
of every run under the given folders; fails when a bin was never hit."""

import collections
import glob
import os
import re
import sys


def bins(files):
    total = collections.Counter()
    for path in files:
        with open(path, encoding="latin-1") as handle:
            for line in handle:
                match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
                if not match:
                    if line.startswith("C "):
                        sys.exit(f"unparsed line in {path}: {line[:80]}")
                    continue
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
                if fields.get("t") != "covergroup" or "/dv/att/" not in "/" + fields.get("f", ""):
                    continue
                group = fields["page"].split("/", 1)[-1].replace("__vlAnonCG_", "")
                total[(group, fields.get("h", "").replace("__vlAnonCG_", ""))] += int(match.group(2))
    return total


def main():
    folders = sys.argv[1:] or ["build/att_tb"]
    files = [path for folder in folders for path in glob.glob(os.path.join(folder, "*", "coverage.dat"))]
    if not files:
        print("cover points: no coverage data under " + " ".join(folders))
        return 1
    total = bins(files)
    if not total:
        print("cover points: no covergroup bins in the coverage data")
        return 1
    missed = sorted(key for key, count in total.items() if count == 0)
    for _, name in missed:
        print(f"MISSED {name}")
    for group in sorted({group for group, _ in total}):
        hit = sum(1 for key, count in total.items() if key[0] == group and count)
        size = sum(1 for key in total if key[0] == group)
        print(f"cover points: {group} {hit} of {size} bins hit")
    print(f"cover points: {len(total) - len(missed)} of {len(total)} bins hit in {len(files)} runs")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
