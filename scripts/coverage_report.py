#!/usr/bin/env python3
"""Line, branch and cover point figures of rtl/ from the coverage data of every run."""

import argparse
import collections
import fnmatch
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
WAIVERS = os.path.join(ROOT, "dv", "coverage_waivers.tsv")
BAR = 90.0
UNITS = ["host", "seq", "agen", "axi", "spad", "array", "racc", "epi", "common"]


def unit_of(name):
    stem = os.path.basename(name)[4:-2]
    first = stem.split("_")[0]
    if first in ("top", "fifo", "ram", "kp"):
        return "common"
    return {"mac": "array", "row": "racc"}.get(first, first)


def relative(path):
    """Repository path of a source file, whichever folder it was built from."""
    match = re.search(r"(?:^|/)((?:rtl|dv)/.*)$", path)
    return match.group(1) if match else None


def points(files):
    """Counts summed over instances and runs, keyed by point."""
    total = collections.Counter()
    for path in files:
        with open(path, encoding="latin-1") as handle:
            for line in handle:
                match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
                if not match:
                    if line.startswith("C "):
                        sys.exit("unparsed line in %s: %s" % (path, line[:80]))
                    continue
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
                source = relative(fields.get("f", ""))
                if source is None:
                    continue
                if fields["t"] == "covergroup":
                    name = fields["page"].split("/", 1)[-1] + " " + fields.get("h", "")
                else:
                    name = fields.get("o", "")
                key = (source, int(fields["l"]), int(fields.get("n", 0)), fields["t"], name, fields.get("S", ""))
                total[key] += int(match.group(2))
    return total


def waivers():
    rules = []
    with open(WAIVERS) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                pattern, text, reason = line.rstrip("\n").split("\t")
                rules.append((pattern, re.compile(text), reason))
    return rules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", help="folders searched for coverage.dat files")
    parser.add_argument("--missed", action="store_true", help="list every point not reached")
    args = parser.parse_args()
    files = [os.path.join(folder, name) for top in args.folders for folder, _, names in os.walk(top)
             for name in names if name.endswith(".dat") and name.startswith("coverage")]
    if not files:
        sys.exit("no coverage data under %s" % " ".join(args.folders))
    counts = points(files)
    rules = waivers()
    sources = {}
    figures = collections.defaultdict(lambda: [0, 0, 0, 0])
    waived = collections.Counter()
    missed = []
    covers = {}
    lines = collections.defaultdict(int)
    for (source, line, column, kind, name, span), count in sorted(counts.items()):
        if kind in ("user", "covergroup"):
            label = "%s:%d %s" % (source, line, name if kind == "covergroup" else "")
            covers[label.strip()] = covers.get(label.strip(), 0) + count
            continue
        if not source.startswith("rtl/"):
            continue
        if source not in sources:
            with open(os.path.join(ROOT, source)) as handle:
                sources[source] = handle.read().split("\n")
        text = sources[source][line - 1]
        rule = next((rule for rule in rules if fnmatch.fnmatch(source, rule[0]) and rule[1].search(text)), None)
        if rule:
            waived[rule[2]] += 1
            continue
        # a source line is hit when any block or branch arm that spans it was reached
        for item in (span or str(line)).split(","):
            first, _, last = item.partition("-")
            for number in range(int(first), int(last or first) + 1):
                lines[(source, number)] = max(lines[(source, number)], count)
        if kind == "branch" or name in ("if", "else", "elsif", "case"):
            figure = figures[unit_of(source)]
            figure[2] += 1
            figure[3] += count > 0
            if not count:
                missed.append("%s:%d branch %s: %s" % (source, line, name, text.strip()))
    for (source, number), count in sorted(lines.items()):
        figure = figures[unit_of(source)]
        figure[0] += 1
        figure[1] += count > 0
        if not count:
            missed.append("%s:%d line: %s" % (source, number, sources[source][number - 1].strip()))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    failed = False
    print("%-8s %16s %8s %16s %8s" % ("unit", "lines", "", "branches", ""))
    overall = [0, 0, 0, 0]
    for unit in UNITS + ["total"]:
        figure = overall if unit == "total" else figures.get(unit)
        if not figure:
            print("%-8s no coverage data" % unit)
            failed = True
            continue
        if unit != "total":
            overall = [a + b for a, b in zip(overall, figure)]
        lines, branches = percent(figure[1], figure[0]), percent(figure[3], figure[2])
        short = " (below %d%%)" % BAR if min(lines, branches) < BAR else ""
        failed |= bool(short)
        print("%-8s %7d / %-6d %7.1f%% %7d / %-6d %7.1f%%%s" % (unit, figure[1], figure[0], lines, figure[3],
                                                             figure[2], branches, short))
    for reason, number in sorted(waived.items()):
        print("waived %d points: %s" % (number, reason))
    hit = sum(1 for count in covers.values() if count)
    print("cover points: %d of %d hit" % (hit, len(covers)))
    for label, count in sorted(covers.items()):
        if not count:
            print("    not hit: %s" % label)
            failed = True
    if args.missed:
        print("\n".join("missed " + item for item in missed))
    print("%d coverage files" % len(files))
    print("coverage %s" % ("FAILED" if failed else "PASSED"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
