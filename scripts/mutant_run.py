#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the design and run its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLES = {"matrix": os.path.join(ROOT, "dv", "tests", "cases", "mutants.tsv"),
          "att": os.path.join(ROOT, "dv", "tests", "cases", "att_mutants.tsv")}
LISTS = {"matrix": ["regress.list", "long.list"], "att": ["att_regress.list", "att_long.list"]}
BENCHES = {"axi": ["bmx_axi_tb"], "racc": ["tb_racc"], "array": ["tb_bmx_mac_cell", "tb_bmx_array"]}


def read_table(path=TABLES["matrix"]):
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if line.startswith("#") or fields[0] in ("id", ""):
                continue
            rows.append(dict(zip(["id", "file", "line", "unit", "class", "operator", "old", "new", "test"], fields)))
    return rows


def squeeze(text):
    """Line text without spaces, so that a reformatted line is still found."""
    return re.sub(r"\s+", "", text)


def apply_fault(path, row):
    """Replace the row's line, found by its text when the line number has moved."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    old = squeeze(row["old"])
    index = int(row["line"]) - 1
    if index >= len(lines) or squeeze(lines[index]) != old:
        matches = [at for at, text in enumerate(lines) if squeeze(text) == old]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return "" if index == int(row["line"]) - 1 else "at line %d" % (index + 1)


def seeds(bench):
    found = {}
    for name in LISTS[bench]:
        with open(os.path.join(ROOT, "dv", "tests", "cases", name)) as handle:
            for line in handle:
                fields = line.split()
                if fields and not fields[0].startswith("#"):
                    found.setdefault(fields[0], fields[1])
    return found


def rtl_files(scratch, bench):
    """The shipped file list, taken from the mutated copy. The testbench is read from the repository, because its
    generated code names its source paths and would otherwise differ in every row and miss the compiler cache."""
    name = "bmx_att.f" if bench == "att" else "bmx.f"
    files = []
    with open(os.path.join(ROOT, "rtl", name)) as handle:
        for line in handle:
            word = line.split("#")[0].strip()
            if word and not word.startswith(("+incdir", "-I")):
                files.append(os.path.join(scratch, word))
    # one file a line, as the test script's checker selection for the attention bench expects
    return "\n".join(files)


# a hung mutant is caught by the testbench's watchdogs: the cycle limit at about six
# times the longest top-level test of the table (int8_blocks, 68,000 cycles), and
# the idle limit, cycles without a transfer on either port
MAX_CYCLES = 400000
IDLE_CYCLES = 20000


def command(scratch, row, jobs):
    """Shell command of the row's test and the executables that show it was built."""
    words = row["test"].split()
    if words[0] == "eqy":
        top = words[1]
        config = os.path.join(scratch, "mutant.eqy")
        with open(config, "w") as handle:
            for side, tree in (("gold", ROOT), ("gate", scratch)):
                handle.write("[%s]\nread -sv -I%s/rtl/include %s/rtl/bmx_*.v\nprep -top %s\n\n" % (side, ROOT, tree, top))
            handle.write("[strategy sat]\nuse sat\ndepth 5\n")
        return "eqy -f -j 2 mutant.eqy -d eqy", ["eqy/PASS"]
    if words[:2] == ["waived", "sby"]:
        # the miter instantiates the shipped module as <module>_gold and the mutated one as <module>_mutant
        module = os.path.splitext(row["file"])[0]
        for side, tree in (("gold", ROOT), ("mutant", scratch)):
            with open(os.path.join(tree, "rtl", row["file"])) as handle:
                text = re.sub(r"^module %s\b" % module, "module %s_%s" % (module, side), handle.read(), flags=re.M)
            with open(os.path.join(scratch, "%s_%s.v" % (module, side)), "w") as handle:
                handle.write(text)
        return "TMPDIR=/tmp sby -f --prefix sby %s" % words[2], []
    if words[0].startswith("dv/unit/"):
        unit = words[0].split("/")[2]
        line = "BUILD=%s/obj sh %s/%s %s" % (scratch, scratch, words[0], " ".join(words[1:]))
        if unit == "array":
            return line, ["obj/%s/%s" % (test, BENCHES[unit][test != "cell"]) for test in words[1:]]
        return line, ["obj/" + BENCHES[unit][0]]
    known = seeds(row["bench"])
    if row["bench"] == "att":
        # the attention tests set their own cycle limits, and the idle
        # watchdog ends a hung mutant long before their completion waits
        with open(os.path.join(scratch, "cases.list"), "w") as handle:
            handle.writelines("%s %s +IDLE_CYCLES=%d\n" % (name, known[name], IDLE_CYCLES) for name in words)
        line = "BENCH=att TEST_TIMEOUT=3000 %s/dv/scripts/run_tests.sh tb cases.list %d" % (ROOT, jobs)
        return line, ["tb/obj/Vtb_att_top"]
    with open(os.path.join(scratch, "cases.list"), "w") as handle:
        handle.writelines("%s %s +MAX_CYCLES=%d +IDLE_CYCLES=%d\n" % (name, known[name], MAX_CYCLES, IDLE_CYCLES)
                          for name in words)
    line = "TEST_TIMEOUT=3000 %s/dv/scripts/run_tests.sh tb cases.list %d" % (ROOT, jobs)
    return line, ["tb/obj/Vtb_top"]


def run_row(row, args):
    start = time.time()
    outcome, note = mutate_and_run(row, args)
    return outcome, note, time.time() - start


def mutate_and_run(row, args):
    if row["test"] == "waived":
        return "waived", "reason on the mutants page"
    scratch = os.path.join(args.build, *(["att"] if row["bench"] == "att" else []), row["id"])
    shutil.rmtree(scratch, ignore_errors=True)
    os.makedirs(scratch)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(scratch, folder))
    note = apply_fault(os.path.join(scratch, "rtl", row["file"]), row)
    if note == "line gone":
        return "error", note
    line, products = command(scratch, row, args.build_jobs)
    # Verilator writes its headers just before the compile, so their times are left out of the cache's checks or
    # ccache takes them as too new for its direct mode
    environment = dict(os.environ, COVERAGE="", CCACHE_DIR=os.path.join(args.build, "ccache"), CCACHE_BASEDIR=args.build,
                       CCACHE_NOHASHDIR="1", CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime",
                       RTL_FILES=rtl_files(scratch, row["bench"]))
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
    # the top-level tests of a mutant run for seconds, so an unoptimized build is faster overall
    environment["MAKEFLAGS"] = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
    if args.opt:
        environment["MAKEFLAGS"] = "OPT_FAST=%s OPT_SLOW=-O0 OPT_GLOBAL=%s" % (args.opt, args.opt)
    environment["OPT_FLAGS"] = environment["MAKEFLAGS"]
    with open(os.path.join(scratch, "run.log"), "w") as log:
        log.write(line + "\n")
        log.flush()
        try:
            status = subprocess.run(line, shell=True, cwd=scratch, stdout=log, stderr=subprocess.STDOUT,
                                    env=environment, timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            return "error", "time-out after %d s" % args.timeout
    built = [item for item in products if os.path.exists(os.path.join(scratch, item))]
    for folder in ("obj", "tb/obj"):
        shutil.rmtree(os.path.join(scratch, folder), ignore_errors=True)
    if row["test"].startswith("eqy"):
        return ("equivalent" if status == 0 and built else "error"), note
    if row["test"].startswith("waived sby"):
        with open(os.path.join(scratch, "run.log")) as log:
            proved = status == 0 and "DONE (PASS" in log.read()
        return ("waived" if proved else "failed"), note
    if not built:
        return "error", "build failed"
    with open(os.path.join(scratch, "run.log")) as log:
        if "time-out after" in log.read():
            return "error", "test time-out"
    return ("killed" if status else "survived"), note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=4, help="mutants at once")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs per top-level mutant")
    parser.add_argument("--timeout", type=int, default=3600, help="limit per mutant, seconds")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--bench", choices=["all"] + sorted(TABLES), default="all", help="table to run")
    parser.add_argument("--opt", choices=["-O0", "-O1", "-O2"], help="compiler optimization of every top-level build")
    parser.add_argument("ids", nargs="*", help="rows of the table to run, by id")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    rows = []
    for bench in ["matrix", "att"]:
        if args.bench in ("all", bench):
            rows += [dict(row, bench=bench) for row in read_table(TABLES[bench]) if not args.ids or row["id"] in args.ids]

    # rows named on the command line run in that order; otherwise attention
    # rows go first, then the other top-level rows, because their builds are
    # the longest
    if args.ids:
        rows.sort(key=lambda row: args.ids.index(row["id"]))
    else:
        rows.sort(key=lambda row: (row["bench"] != "att",
                                   row["test"].split()[0].startswith(("dv/unit/", "eqy", "waived")), int(row["id"])))
    start = time.time()
    good = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_row, row, args): (row, time.time()) for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row, _ = futures[future]
            outcome, note, seconds = future.result()
            good += outcome in ("killed", "equivalent", "waived")
            print("%-6s %-3s %-7s %-28s %-10s %5d s  %s %s" % (row["bench"], row["id"], row["unit"],
                                                               row["file"] + ":" + row["line"], outcome, seconds,
                                                               row["test"], note), flush=True)
    print("wall time %d s" % (time.time() - start))
    print("%d passed, %d failed" % (good, len(rows) - good))
    return 0 if good == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
