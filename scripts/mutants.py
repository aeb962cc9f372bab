#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table and run each against its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "tests", "cases", "mutants.tsv")
SEED = os.path.join(ROOT, "scripts", "mutants.seed")
REGRESS = os.path.join(ROOT, "dv", "tests", "cases", "regress.list")
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test"]
HEADER = [
    "# Deliberate RTL faults for mutation testing. Each row is applied alone to a",
    "# copy of rtl/ under build/mutants/<id>/ and run against its test; the shipped",
    "# RTL never carries them. Rows are drawn once by scripts/mutants.py with shuf",
    "# and scripts/mutants.seed. Later draws only add rows, and a row is removed",
    "# only if it does not build or its line is gone.",
]

# strata: (class, has a unit testbench) -> rows in the first draw
QUOTA = {
    ("control", True): 10,
    ("control", False): 5,
    ("datapath", True): 10,
    ("datapath", False): 5,
}
UNIT_BENCH = ("axi", "racc", "array")
EXCLUDED = ("bmx_top.v", "bmx_kp_table.v", "bmx_fifo.v")
UNIT_TOP = {
    "host": "bmx_host",
    "seq": "bmx_seq",
    "agen": "bmx_agen",
    "axi": "bmx_axi",
    "spad": "bmx_spad",
    "array": "bmx_array",
    "racc": "bmx_racc",
    "epi": "bmx_epi",
}

# identifier parts that mark a line as control or datapath
CONTROL_WORDS = {
    "state", "valid", "ready", "count", "cnt", "ptr", "owner", "own", "owned",
    "busy", "done", "full", "empty", "last", "credit", "credits", "pending",
    "halt", "halted", "abort", "err", "error", "tail", "head", "fire", "issue",
    "start", "grant", "req", "ack", "stall", "flush", "flushing", "phase",
    "idle", "outstanding", "free", "room", "level", "pop", "push", "wait",
    "release", "claim", "irq", "clear", "enable", "en", "hold", "accept",
    "take", "go", "active", "run", "running", "busy", "step", "beats", "left",
    "remaining", "first", "end", "out", "inflight", "avail", "ok", "kill",
    "poison", "poisoned",
}
DATA_WORDS = {
    "data", "sum", "mant", "man", "exp", "frac", "sign", "addr", "prod",
    "product", "acc", "scale", "bias", "nan", "inf", "round", "shift", "byte",
    "bytes", "strb", "wdata", "rdata", "value", "operand", "result", "norm",
    "lzc", "bits", "word", "lane", "elem", "stride", "base", "offset", "fp",
    "int", "sat", "relu", "guard", "sticky", "carry", "sig", "big", "small",
    "diff", "mag", "zero", "payload", "bf16", "fp32", "e4m3", "e5m2", "mx",
    "a", "b", "c", "weight", "partial", "align", "skew", "mask",
}

SKIP_START = re.compile(
    r"^(//|/\*|\*|`|\.|\)|input\b|output\b|inout\b|module\b|endmodule\b|localparam\b|"
    r"parameter\b|genvar\b|integer\b|for\b|case\b|casez\b|default\b|function\b|"
    r"endfunction\b|generate\b|endgenerate\b|always\b|initial\b)"
)
ASSIGN = re.compile(
    r"^(?:assign\s+|(?:wire|reg)\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?"
    r"(\w+)(\s*\[[^\]]*\])?\s*(<=|=)(?!=)\s*(.*)$"
)
IF_LINE = re.compile(r"^(?:end\s+else\s+|else\s+)?if\s*\(")
LITERAL = re.compile(r"(\d+)'([dbh])([0-9a-fA-F_]+)")


def strip_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index].rstrip(), text[index:])


def balanced_end(text, start):
    """Index just past the group that opens at text[start], or -1."""
    pairs = {"(": ")", "{": "}", "[": "]"}
    stack = []
    for index in range(start, len(text)):
        char = text[index]
        if char in pairs:
            stack.append(pairs[char])
        elif char in ")}]":
            if not stack or stack.pop() != char:
                return -1
            if not stack:
                return index + 1
    return -1


def operand_end(text, start):
    """Index just past one operand (identifier with selects, literal or group)."""
    index = start
    while index < len(text) and text[index] == " ":
        index += 1
    if index >= len(text):
        return -1
    if text[index] in "({":
        return balanced_end(text, index)
    match = re.match(r"(\d+'[dbh][0-9a-fA-F_]+|\w+)", text[index:])
    if not match:
        return -1
    index += match.end()
    while index < len(text) and text[index] == "[":
        index = balanced_end(text, index)
        if index < 0:
            return -1
    return index


def depth_map(text):
    """Bracket depth per character, counting only square brackets."""
    depth = []
    level = 0
    for char in text:
        if char == "[":
            level += 1
        depth.append(level)
        if char == "]":
            level -= 1
    return depth


def split_line(code):
    """Return (kind, target, expression start) for an eligible line of code."""
    if IF_LINE.match(code):
        start = code.index("(")
        end = balanced_end(code, start)
        if end < 0 or code[end:].strip() not in ("begin", ""):
            return None
        return ("if", "", start)
    match = ASSIGN.match(code)
    if match:
        return ("assign", match.group(1), match.start(4))
    return None


def words(text):
    parts = set()
    for name in re.findall(r"[A-Za-z_]\w*", text):
        if name.isupper():
            continue
        parts.update(part.lower() for part in name.split("_") if part)
    return parts


def classify(kind, target, expression):
    names = words(target) if kind == "assign" else words(expression)
    names.discard("reg")
    names.discard("next")
    control = bool(names & CONTROL_WORDS)
    data = bool(names & DATA_WORDS)
    if control and not data:
        return "control"
    if data and not control:
        return "datapath"
    return None


# fault operators in their fixed order, each returning the new code or None


def op_invert_condition(code, kind, start):
    if kind != "if":
        return None
    end = balanced_end(code, start)
    inner = code[start + 1:end - 1]
    if inner.startswith("!rst_n"):
        return None
    return code[:start] + "(!(" + inner + "))" + code[end:]


def op_swap_and_or(code, kind, start):
    match = re.search(r"&&|\|\|", code[start:])
    if not match:
        return None
    at = start + match.start()
    new = "||" if match.group() == "&&" else "&&"
    return code[:at] + new + code[at + 2:]


def op_equal_not_equal(code, kind, start):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code[start:])
    if not match:
        return None
    at = start + match.start()
    new = "!=" if match.group() == "==" else "=="
    return code[:at] + new + code[at + 2:]


def op_relational(code, kind, start):
    swap = {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}
    depth = depth_map(code)
    for match in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", code[start:]):
        at = start + match.start()
        if depth[at]:
            continue
        old = match.group()
        return code[:at] + swap[old] + code[at + len(old):]
    return None


def op_constant_off_by_one(code, kind, start):
    depth = depth_map(code)
    for match in LITERAL.finditer(code, start):
        at = match.start()
        if depth[at] or re.search(r"\{\s*$", code[:at]):
            continue
        width = int(match.group(1))
        base = {"d": 10, "b": 2, "h": 16}[match.group(2)]
        digits = match.group(3).replace("_", "")
        if re.search(r"[^0-9a-fA-F]", digits):
            continue
        value = int(digits, base)
        value = value + 1 if value + 1 < (1 << width) else value - 1
        if value < 0:
            continue
        return code[:at] + "%d'd%d" % (width, value) + code[match.end():]
    return None


def op_drop_term(code, kind, start):
    depth = depth_map(code)
    for match in re.finditer(r"(?<=[\w)}\]]) ([+-]) ", code[start:]):
        at = start + match.start()
        if depth[at]:
            continue
        end = operand_end(code, at + 3)
        if end < 0:
            continue
        return code[:at] + code[end:]
    return None


def op_stuck(value):
    def op(code, kind, start):
        if kind != "assign" or not code.endswith(";"):
            return None
        expression = code[start:-1]
        if not re.search(r"&&|\|\||==|!=|^\s*!", expression) or re.search(r"[-+{?]|<<|>>", expression):
            return None
        if balanced_end("(" + expression + ")", 0) != len(expression) + 2:
            return None
        return code[:start] + value + ";"

    return op


def op_swap_operands(code, kind, start):
    at = code.find("?", start)
    if at >= 0:
        first = operand_end(code, at + 1)
        if first > 0:
            colon = code[first:].lstrip()
            if colon.startswith(":"):
                second_start = code.index(":", first) + 1
                second = operand_end(code, second_start)
                if second > 0 and code[second:].strip() in (";", ""):
                    a = code[at + 1:first].strip()
                    b = code[second_start:second].strip()
                    if a != b:
                        return code[:at] + "? " + b + " : " + a + code[second:]
    match = re.search(r"(?<=[\w)\]]) - ", code[start:])
    if match:
        at = start + match.start()
        left = code[start:at].strip()
        end = operand_end(code, at + 3)
        if re.fullmatch(r"\w+(\[[^\]]*\])?", left) and end > 0:
            right = code[at + 3:end].strip()
            lead = code[:start] + code[start:at][: len(code[start:at]) - len(code[start:at].lstrip())]
            return lead + right + " - " + left + code[end:]
    return None


OPERATORS = [
    ("invert-condition", op_invert_condition),
    ("swap-and-or", op_swap_and_or),
    ("eq-ne", op_equal_not_equal),
    ("relational-off-by-one", op_relational),
    ("constant-off-by-one", op_constant_off_by_one),
    ("drop-term", op_drop_term),
    ("stuck-at-0", op_stuck("1'b0")),
    ("stuck-at-1", op_stuck("1'b1")),
    ("swap-operands", op_swap_operands),
]


def unit_of(name):
    stem = name[len("bmx_"):-len(".v")]
    if stem.startswith("mac_cell"):
        return "array"
    if stem.startswith("row_acc"):
        return "racc"
    return stem.split("_")[0]


def regress_seeds():
    seeds = {}
    with open(REGRESS) as handle:
        for line in handle:
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                seeds.setdefault(fields[0], fields[1])
    return seeds


def pick_test(unit, name, text):
    """The test named for a fault: a unit bench where one exists."""
    names = words(text)
    if unit == "axi":
        test = "poison" if names & {"err", "error", "resp", "poison"} else "random"
        return "dv/unit/axi/run.sh " + test
    if unit == "racc":
        return "dv/unit/racc/run.sh random"
    if unit == "array":
        if name in ("bmx_mac_cell.v", "bmx_array_decode.v"):
            return "dv/unit/array/run.sh cell"
        return "dv/unit/array/run.sh 4x4"
    if name == "bmx_host_check.v":
        return "malformed"
    return {
        "host": "ring_wrap",
        "seq": "int8_96x160x320",
        "agen": "int8_odd_strides",
        "spad": "int8_random",
        "epi": "int8_edges",
    }[unit]


def shuffled(lines):
    result = subprocess.run(
        ["shuf", "--random-source=" + SEED],
        input="".join(item + "\n" for item in lines),
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def candidates():
    """Every eligible line as 'file:line:class', with its text and applicable faults."""
    pool = {}
    with open(os.path.join(ROOT, "rtl", "bmx.f")) as handle:
        shipped = sorted(os.path.basename(line.split()[0]) for line in handle if line.strip().startswith("rtl/"))
    for name in shipped:
        if not re.fullmatch(r"bmx_\w+\.v", name) or name in EXCLUDED or name.startswith("bmx_ram_"):
            continue
        with open(os.path.join(ROOT, "rtl", name)) as handle:
            lines = handle.read().split("\n")
        for number, text in enumerate(lines, 1):
            code, comment = strip_comment(text.strip())
            if not code or SKIP_START.match(code) or "$" in code:
                continue
            split = split_line(code)
            if not split:
                continue
            kind, target, start = split
            expression = code[start:]
            if kind == "assign" and re.fullmatch(r"\s*(\d+'[dbh][0-9a-fA-F_]+|\d+|\w+)\s*;", expression):
                continue
            if "rst_n" in expression:
                continue
            group = classify(kind, target, expression)
            if not group:
                continue
            faults = []
            for operator, function in OPERATORS:
                new = function(code, kind, start)
                if new and new != code:
                    faults.append((operator, (new + " " + comment).rstrip()))
            if faults:
                pool["%s:%d:%s" % (name, number, group)] = (text.strip(), faults)
    return pool


def lint_ok(name, number, new, unit):
    """The fault must at least elaborate, so the copy is linted first."""
    scratch = os.path.join(ROOT, "build", "mutants", "draw")
    shutil.rmtree(scratch, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(scratch, "rtl"))
    if not apply_fault(os.path.join(scratch, "rtl", name), number, None, new)[0]:
        return False
    files = sorted(
        os.path.join(scratch, "rtl", item)
        for item in os.listdir(os.path.join(scratch, "rtl"))
        if item.endswith(".v") and item != "bmx_top.v"
    )
    params = ["-GROWS=4", "-GCOLS=4"] if unit == "array" else []
    result = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "-I" + os.path.join(ROOT, "rtl", "include"), "--top-module", UNIT_TOP[unit]]
        + params + files,
        capture_output=True,
        text=True,
    )
    return result.returncode == 0


def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("\n".join(HEADER) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def draw(args):
    rows = read_table()
    if rows and not args.more:
        sys.exit("%s exists; later draws only add rows (use --more N)" % TABLE)
    quota = dict(QUOTA)
    if args.more:
        share = {}
        for index, key in enumerate(sorted(QUOTA)):
            share[key] = args.more // 4 + (1 if index < args.more % 4 else 0)
        taken = {}
        for row in rows:
            key = (row["class"], row["unit"] in UNIT_BENCH)
            taken[key] = taken.get(key, 0) + 1
        quota = {key: taken.get(key, 0) + share[key] for key in QUOTA}

    pool = candidates()
    used = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for key in sorted(QUOTA, key=lambda item: (item[0], not item[1])):
        group, bench = key
        have = sum(1 for row in rows if (row["class"], row["unit"] in UNIT_BENCH) == key)
        stratum = [
            item for item in pool
            if item.endswith(":" + group) and (unit_of(item.split(":")[0]) in UNIT_BENCH) == bench
        ]
        pairs = sorted(item + ":" + fault[0] for item in stratum for fault in pool[item][1])
        for pair in shuffled(pairs):
            if have >= quota[key]:
                break
            name, number, _, operator = pair.split(":")
            if (name, number) in used:
                continue
            old, faults = pool[pair.rsplit(":", 1)[0]]
            new = dict(faults)[operator]
            unit = unit_of(name)
            if not lint_ok(name, int(number), new, unit):
                print("skipped %s:%s (%s does not elaborate)" % (name, number, operator))
                continue
            rows.append({
                "id": next_id,
                "file": name,
                "line": number,
                "unit": unit,
                "class": group,
                "operator": operator,
                "old": old.replace("\t", " "),
                "new": new.replace("\t", " "),
                "test": pick_test(unit, name, old),
            })
            used.add((name, number))
            next_id += 1
            have += 1
        if have < quota[key]:
            print("only %d eligible lines for %s" % (have, key))
    shutil.rmtree(os.path.join(ROOT, "build", "mutants", "draw"), ignore_errors=True)
    write_table(rows)
    print("%d rows in %s" % (len(rows), os.path.relpath(TABLE, ROOT)))


def apply_fault(path, number, old, new):
    """Replace one line; returns (applied, note)."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = number - 1
    if old is not None and (index >= len(lines) or lines[index].strip() != old):
        matches = [at for at, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            return False, "line gone"
        index = matches[0]
    text = lines[index]
    lines[index] = text[: len(text) - len(text.lstrip())] + new
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    note = "" if index == number - 1 else "moved to line %d" % (index + 1)
    return True, note


def prepare(scratch):
    shutil.rmtree(scratch, ignore_errors=True)
    os.makedirs(scratch)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(scratch, "rtl"))
    shutil.copytree(os.path.join(ROOT, "dv"), os.path.join(scratch, "dv"))


def command_for(scratch, tests):
    """Shell command running tests (all one kind) in scratch, and its executables."""
    first = tests[0].split()
    if first[0].startswith("dv/unit/"):
        unit = first[0].split("/")[2]
        names = [test.split()[1] for test in tests]
        command = "BUILD=%s/obj sh %s/%s %s" % (scratch, scratch, first[0], " ".join(names))
        binaries = {
            "axi": ["obj/bmx_axi_tb"],
            "racc": ["obj/tb_racc"],
            "array": ["obj/%s/%s" % (name, "tb_bmx_mac_cell" if name == "cell" else "tb_bmx_array")
                      for name in names],
        }[unit]
        return command, binaries
    seeds = regress_seeds()
    with open(os.path.join(scratch, "cases.list"), "w") as handle:
        for test in tests:
            handle.write("%s %s\n" % (test, seeds[test]))
    command = "TEST_TIMEOUT=100000 %s/dv/scripts/run_tests.sh %s/tb %s/cases.list 2" % (scratch, scratch, scratch)
    return command, ["tb/obj/Vtb_top"]


def execute(scratch, tests, limit):
    command, binaries = command_for(scratch, tests)
    start = time.time()
    with open(os.path.join(scratch, "run.log"), "w") as log:
        log.write(command + "\n")
        log.flush()
        environment = dict(os.environ)
        if not tests[0].startswith("dv/unit/"):
            # the top-level tests run for seconds, so an unoptimized build is faster overall
            environment["MAKEFLAGS"] = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
        process = subprocess.Popen(command, shell=True, cwd=scratch, stdout=log, env=environment,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
    elapsed = time.time() - start
    built = all(os.path.exists(os.path.join(scratch, item)) for item in binaries)
    return status, built, elapsed


def clean(scratch):
    """Drop the build products and keep the logs."""
    for item in ("obj", os.path.join("tb", "obj")):
        shutil.rmtree(os.path.join(scratch, item), ignore_errors=True)


def run_row(row, args):
    scratch = os.path.join(args.build, str(row["id"]))
    prepare(scratch)
    applied, note = apply_fault(os.path.join(scratch, "rtl", row["file"]), int(row["line"]),
                                row["old"], row["new"])
    if not applied:
        return "error", note, 0.0
    limit = args.timeout if row["test"].startswith("dv/unit/") else args.top_timeout
    status, built, elapsed = execute(scratch, [row["test"]], limit)
    if not args.keep:
        clean(scratch)
    if status is None:
        return "error", "time-out after %d s" % limit, elapsed
    if not built:
        return "error", "build failed", elapsed
    if status != 0:
        return "killed", note, elapsed
    return "survived", note, elapsed


def parallel(jobs, work):
    """Run (label, function) pairs on jobs workers; print one line per result."""
    lock = threading.Lock()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(function): label for label, function in work}
        for future in concurrent.futures.as_completed(futures):
            label = futures[future]
            try:
                results[label] = future.result()
            except Exception as error:  # keep going, report it as an error
                results[label] = ("error", str(error), 0.0)
            with lock:
                outcome, note, elapsed = results[label]
                print("%s %s (%d s)%s" % (label, outcome, elapsed, " " + note if note else ""), flush=True)
    return results


def order(rows):
    """Top-level rows first, because their builds are the longest."""
    return sorted(rows, key=lambda row: (row["test"].startswith("dv/unit/"), int(row["id"])))


def run(args):
    rows = read_table()
    if not rows:
        sys.exit("no table at %s; run draw first" % TABLE)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    start = time.time()
    work = []
    for row in order(rows):
        label = "%-3s %-5s %-8s %s:%s %-22s %-28s" % (
            row["id"], row["unit"], row["class"], row["file"], row["line"], row["operator"], row["test"])
        work.append((label, lambda row=row: run_row(row, args)))
    results = parallel(args.jobs, work)
    passed = sum(1 for outcome, _, _ in results.values() if outcome == "killed")
    print("wall time %d s" % (time.time() - start))
    print("%d passed, %d failed" % (passed, len(results) - passed))
    return 0 if passed == len(results) else 1


def baseline(args):
    """Every named test must pass on the unmodified RTL, or its kills mean nothing."""
    groups = {}
    for row in read_table():
        test = row["test"]
        key = test.split()[0] if test.startswith("dv/unit/") else "top"
        groups.setdefault(key, [])
        if test not in groups[key]:
            groups[key].append(test)
    work = []
    for key, tests in sorted(groups.items()):
        scratch = os.path.join(args.build, "base-" + (key.split("/")[2] if "/" in key else key))

        def job(scratch=scratch, tests=tests):
            prepare(scratch)
            status, built, elapsed = execute(scratch, tests, args.top_timeout)
            if not args.keep:
                clean(scratch)
            if status is None or not built:
                return "error", "time-out" if status is None else "build failed", elapsed
            return ("passed" if status == 0 else "failed"), " ".join(tests), elapsed

        work.append(("base " + key, job))
    results = parallel(args.jobs, work)
    good = sum(1 for outcome, _, _ in results.values() if outcome == "passed")
    print("%d passed, %d failed" % (good, len(results) - good))
    return 0 if good == len(results) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="write the table, or add rows to it")
    draw_parser.add_argument("--more", type=int, default=0)
    helps = {
        "run": "apply each fault to a copy and run its test",
        "baseline": "run every named test on an unmodified copy",
    }
    for name in ("run", "baseline"):
        item = sub.add_parser(name, help=helps[name])
        item.add_argument("-j", "--jobs", type=int, default=4)
        item.add_argument("--timeout", type=int, default=1200, help="unit bench limit, seconds")
        item.add_argument("--top-timeout", type=int, default=2400, help="top-level limit, seconds")
        item.add_argument("--keep", action="store_true", help="keep build products")
        item.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"), help="scratch folder")
        if name == "run":
            item.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command != "draw":
        args.build = os.path.abspath(args.build)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args) if args.command == "run" else baseline(args)


if __name__ == "__main__":
    sys.exit(main())
