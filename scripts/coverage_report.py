#!/usr/bin/env python3
"""Line, branch and cover point figures of rtl/ from the coverage data of every run, per engine."""

import argparse
import collections
import fnmatch
import glob
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
WAIVERS = os.path.join(ROOT, "dv", "coverage_waivers.tsv")
BAR = 90.0
UNITS = {"matrix": ["host", "seq", "agen", "axi", "spad", "array", "racc", "epi", "common"],
         "att": ["host", "seq", "walk", "kv", "qk", "softmax", "pv", "out", "common"]}
TITLES = {"matrix": "matrix engine", "att": "attention engine"}


def engine_of(source):
    return "att" if source.startswith("rtl/bmx_att_") else "matrix"


def unit_of(name):
    parts = os.path.basename(name)[4:-2].split("_")
    if parts[0] == "att":
        return parts[1] if parts[1] in UNITS["att"] else "common"
    if parts[0] in ("top", "fifo", "ram", "kp"):
        return "common"
    # the FP32 rounding stage is shared with the attention score path, and is counted where the
    # matrix engine places it, in the conversion of the row accumulate units
    return {"mac": "array", "row": "racc", "fp32": "racc"}.get(parts[0], parts[0])


def unlisted():
    """Files of rtl/ whose unit is not one that their engine reports."""
    files = sorted(os.path.relpath(path, ROOT) for path in glob.glob(os.path.join(ROOT, "rtl", "*.v")))
    if not files:
        sys.exit("no Verilog files under %s" % os.path.join(ROOT, "rtl"))
    return [source for source in files if unit_of(source) not in UNITS[engine_of(source)]]


def counted(engine, source):
    """Whether a source file's lines and branches count for the engine."""
    return source.startswith("rtl/") and engine_of(source) == engine


def cover_source(engine, source):
    """Whether a cover statement or covergroup in this file is one of the engine's points."""
    if engine == "att":
        return source.startswith(("dv/att/", "dv/checkers/bmx_att_"))
    return True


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
    """Line rules (file glob, pattern of the source line, reason) and cover point waivers."""
    rules = []
    covers = []
    with open(WAIVERS) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 4 or fields[0] not in ("lines", "cover") or not fields[3].strip():
                sys.exit("%s:%d: expected kind (lines or cover), file glob, pattern and reason" % (WAIVERS, number))
            kind, pattern, text, reason = fields
            if kind == "lines":
                rules.append((pattern, re.compile(text), reason))
            else:
                covers.append({"where": "%s:%d" % (os.path.basename(WAIVERS), number), "glob": pattern,
                               "name": re.compile(text), "reason": reason, "matched": []})
    return rules, covers


def cover_waiver(cover_rules, source, name):
    """The waiver that names one cover point, if any."""
    for rule in cover_rules:
        if fnmatch.fnmatch(source, rule["glob"]) and rule["name"].fullmatch(name):
            return rule
    return None


def data_files(folders):
    """Coverage files of every run, less top-level runs that failed (a log without a passed file)."""
    files = []
    failed = 0
    for top in folders:
        for folder, _, names in os.walk(top):
            found = [os.path.join(folder, name) for name in names if name.endswith(".dat") and name.startswith("coverage")]
            if found and "log" in names and "passed" not in names:
                failed += 1
                continue
            files += found
    if not files:
        sys.exit("no coverage data under %s" % " ".join(folders))
    if failed:
        print("left out the coverage of %d failed runs under %s" % (failed, " ".join(folders)))
    return files


def report(engine, files, rules, cover_rules, sources, missed):
    """Prints one engine's figures and returns whether it meets the bar."""
    counts = points(files)
    figures = collections.defaultdict(lambda: [0, 0, 0, 0])
    waived = collections.Counter()
    covers = {}
    cover_waived = {}
    lines = collections.defaultdict(int)
    for (source, line, column, kind, name, span), count in sorted(counts.items()):
        if kind in ("user", "covergroup"):
            if cover_source(engine, source):
                label = ("%s:%d %s" % (source, line, name)).strip()
                covers[label] = covers.get(label, 0) + count
                point = name.split()[-1] if kind == "covergroup" and name.strip() else name
                rule = cover_waiver(cover_rules, source, point)
                if rule:
                    cover_waived[label] = rule
                    if label not in rule["matched"]:
                        rule["matched"].append(label)
            continue
        if not counted(engine, source):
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
                missed.append("%s %s:%d branch %s: %s" % (engine, source, line, name, text.strip()))
    for (source, number), count in sorted(lines.items()):
        figure = figures[unit_of(source)]
        figure[0] += 1
        figure[1] += count > 0
        if not count:
            missed.append("%s %s:%d line: %s" % (engine, source, number, sources[source][number - 1].strip()))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    good = True
    print("%s, %d coverage files" % (TITLES[engine], len(files)))
    print("%-8s %16s %8s %16s %8s" % ("unit", "lines", "", "branches", ""))
    overall = [0, 0, 0, 0]
    for unit in UNITS[engine] + ["total"]:
        figure = overall if unit == "total" else figures.get(unit)
        if not figure:
            print("%-8s no coverage data" % unit)
            good = False
            continue
        if unit != "total":
            overall = [a + b for a, b in zip(overall, figure)]
        line_share, branch_share = percent(figure[1], figure[0]), percent(figure[3], figure[2])
        short = " (below %d%%)" % BAR if min(line_share, branch_share) < BAR else ""
        good &= not short
        print("%-8s %7d / %-6d %7.1f%% %7d / %-6d %7.1f%%%s" % (unit, figure[1], figure[0], line_share, figure[3],
                                                             figure[2], branch_share, short))
    for reason, number in sorted(waived.items()):
        print("waived %d points: %s" % (number, reason))
    hit = sum(1 for count in covers.values() if count)
    print("cover points: %d of %d hit, %d waived" % (hit, len(covers), len(cover_waived)))
    if not covers:
        print("    no cover points in the coverage data")
        good = False
    for label, count in sorted(covers.items()):
        if label in cover_waived:
            print("    %s: %s (%s: %s)" % ("waived but hit" if count else "waived", label,
                                         cover_waived[label]["where"], cover_waived[label]["reason"]))
        elif not count:
            print("    not hit: %s" % label)
            good = False
    print("%s coverage %s\n" % (TITLES[engine], "met" if good else "short"))
    return good


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", help="folders searched for the matrix engine's coverage.dat files")
    parser.add_argument("--att", action="append", default=[], help="folder of the attention engine's runs")
    parser.add_argument("--missed", help="file that lists every line and branch not reached")
    args = parser.parse_args()
    rules, cover_rules = waivers()
    sources = {}
    missed = []
    failed = False
    for source in unlisted():
        print("%s maps to unit %s, which the %s does not report" % (source, unit_of(source),
                                                                  TITLES[engine_of(source)]))
        failed = True
    failed |= not report("matrix", data_files(args.folders), rules, cover_rules, sources, missed)
    if not args.att:
        print("attention engine: no coverage folder given")
        failed = True
    else:
        failed |= not report("att", data_files(args.att), rules, cover_rules, sources, missed)
    # a waiver names exactly one cover point, and that point must be in the data
    for rule in cover_rules:
        if len(rule["matched"]) != 1:
            print("%s names %d cover points in the coverage data, not one: %s" % (
                rule["where"], len(rule["matched"]), " ".join(rule["matched"]) or rule["name"].pattern))
            failed = True
    if args.missed:
        with open(args.missed, "w") as handle:
            handle.writelines(item + "\n" for item in missed)
        print("%d lines and branches not reached, listed in %s" % (len(missed), args.missed))
    print("coverage %s" % ("FAILED" if failed else "PASSED"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
