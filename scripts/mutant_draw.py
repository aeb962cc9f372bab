#!/usr/bin/env python3
"""Add rows to the mutant table: lines drawn with shuf, each with a fault from a fixed list."""

import argparse
import os
import re
import shutil
import subprocess
import sys

from mutant_run import ROOT, TABLES, apply_fault, read_table

COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test"]
SEED = 20261220

# matrix strata are class and whether the unit has a testbench of its own;
# the attention engine has none, so its strata are the class alone
QUOTA = {("control", True): 10, ("control", False): 5, ("datapath", True): 10, ("datapath", False): 5}
ATT_QUOTA = {("control", False): 15, ("datapath", False): 15}
BENCH_UNITS = ("axi", "racc", "array")
TOPS = {"host": "bmx_host", "seq": "bmx_seq", "agen": "bmx_agen", "axi": "bmx_axi", "spad": "bmx_spad",
        "array": "bmx_array", "racc": "bmx_racc", "epi": "bmx_epi"}
TESTS = {"host": "ring_wrap", "seq": "int8_96x160x320", "agen": "int8_odd_strides", "spad": "int8_random",
         "epi": "int8_edges", "axi": "dv/unit/axi/run.sh random", "racc": "dv/unit/racc/run.sh random",
         "array": "dv/unit/array/run.sh 4x4"}
ATT_TESTS = {"host": "att_registers", "seq": "att_queue", "walk": "att_pages", "kv": "att_single_bf16_r8",
             "qk": "att_single_bf16_r8", "softmax": "att_single_bf16_r8", "pv": "att_single_bf16_r8",
             "out": "att_single_bf16_r8", "common": "att_single_bf16_r8"}

CONTROL = set("""state valid ready count cnt ptr owner own owned busy done full empty last credit credits pending
halt halted abort err error tail head fire issue start grant req ack stall flush flushing phase idle outstanding
free room level pop push wait release claim irq clear enable en hold accept take go active run running step beats
left remaining first end out inflight avail ok kill poison poisoned""".split())
DATAPATH = set("""data sum mant man exp frac sign addr prod product acc scale bias nan inf round shift byte bytes
strb wdata rdata value operand result norm lzc bits word lane elem stride base offset fp int sat relu guard sticky
carry sig big small diff mag zero payload bf16 fp32 e4m3 e5m2 mx a b c weight partial align skew mask""".split())

SKIP = re.compile(r"^(//|/\*|\*|`|\.|\)|(input|output|module|endmodule|localparam|parameter|genvar|integer|for|"
                  r"case|casez|default|function|endfunction|generate|endgenerate|always|initial)\b)")
ASSIGN = re.compile(r"^(?:assign\s+|(?:wire|reg)\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?(\w+)(\s*\[[^\]]*\])?\s*<?=(?!=)\s*")
IF = re.compile(r"^(?:end\s+)?(?:else\s+)?if\s*\((.*)\)\s*(begin)?$")
LITERAL = re.compile(r"(\d+)'([dbh])([0-9a-fA-F_]+)")


def names(text):
    return {part.lower() for name in re.findall(r"[A-Za-z_]\w*", text) if not name.isupper()
            for part in name.split("_") if part and part not in ("reg", "next")}


def outside_selects(code, start, pattern):
    """Matches of pattern at or after start that are not inside [ ]."""
    for match in re.finditer(pattern, code[start:]):
        at = start + match.start()
        if code[:at].count("[") == code[:at].count("]"):
            yield at, match.group()


def operand(code, at):
    """End of one operand (name with selects, literal or bracketed group) starting at code[at]."""
    match = re.match(r"\s*(\d+'[dbh][0-9a-fA-F_]+|\w+)", code[at:])
    depth, index = 0, at
    if not match:
        for index in range(at, len(code)):
            depth += code[index] in "({[" and 1 or code[index] in ")}]" and -1 or 0
            if depth == 0 and code[index] in ")}]":
                return index + 1
        return -1
    index = at + match.end()
    while index < len(code) and code[index] == "[":
        index = code.index("]", index) + 1
    return index


def faults(code, start, condition):
    """Every operator of the fixed list that applies, in order, as (name, new code)."""
    found = []
    if condition:
        inner = IF.match(code).group(1)
        found.append(("invert-condition", code.replace("(" + inner + ")", "(!(" + inner + "))", 1)))
    for name, pattern, swap in (("swap-and-or", r"&&|\|\|", {"&&": "||", "||": "&&"}),
                                ("eq-ne", r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="}),
                                ("relational-off-by-one", r"(?<![<>=!])(<=|>=|<|>)(?![<>=])",
                                 {"<": "<=", ">": ">=", "<=": "<", ">=": ">"})):
        for at, old in outside_selects(code, start, pattern):
            found.append((name, code[:at] + swap[old] + code[at + len(old):]))
            break
    for at, _ in outside_selects(code, start, LITERAL.pattern):
        width, base, digits = LITERAL.match(code, at).groups()
        value = int(digits.replace("_", ""), {"d": 10, "b": 2, "h": 16}[base])
        if not re.search(r"\{\s*$", code[:at]):
            value = value + 1 if value + 1 < 1 << int(width) else value - 1
            found.append(("constant-off-by-one", code[:at] + "%s'd%d" % (width, value) + code[LITERAL.match(code, at).end():]))
            break
    for at, _ in outside_selects(code, start, r"(?<=[\w)}\]]) [+-] "):
        end = operand(code, at + 3)
        if end > 0:
            found.append(("drop-term", code[:at] + code[end:]))
            break
    expression = code[start:-1]
    if not condition and code.endswith(";") and re.search(r"&&|\|\||==|!=|^\s*!", expression) \
            and not re.search(r"[-+{?]|<<|>>", expression):
        found += [("stuck-at-0", code[:start] + "1'b0;"), ("stuck-at-1", code[:start] + "1'b1;")]
    question = code.find("?", start)
    if question > 0:
        first = operand(code, question + 1)
        colon = code.find(":", first) if first > 0 and code[first:].lstrip().startswith(":") else -1
        second = operand(code, colon + 1) if colon > 0 else -1
        if second > 0 and code[second:].strip() == ";" and code[question + 1:first].strip() != code[colon + 1:second].strip():
            found.append(("swap-operands", code[:question] + "? " + code[colon + 1:second].strip() + " : "
                          + code[question + 1:first].strip() + code[second:]))
            return found
    subtraction = re.match(r"(\w+(?:\[[^\]]*\])?) - ", code[start:])
    if subtraction:
        end = operand(code, start + subtraction.end())
        if end > 0:
            right = code[start + subtraction.end():end].strip()
            found.append(("swap-operands", code[:start] + right + " - " + subtraction.group(1) + code[end:]))
    return found


def unit_of(name):
    parts = name[4:-2].split("_")
    if parts[0] == "att":
        return parts[1] if parts[1] in ATT_TESTS else "common"
    return {"mac": "array", "row": "racc"}.get(parts[0], parts[0])


def unit_files(bench):
    """The files a bench draws from: its own units, less tops, wrappers and generated tables."""
    with open(os.path.join(ROOT, "rtl", "bmx_att.f" if bench == "att" else "bmx.f")) as handle:
        files = sorted(os.path.basename(line.split()[0]) for line in handle if line.startswith("rtl/bmx_"))
    if bench == "att":
        return [name for name in files if name.startswith("bmx_att_")
                and name not in ("bmx_att_exp2_table.v", "bmx_att_rcp_table.v")]
    return [name for name in files if name not in ("bmx_top.v", "bmx_kp_table.v", "bmx_fifo.v")
            and not name.startswith("bmx_ram_")]


def candidates(bench):
    """(file, line, class, old text, faults) for every eligible line of the unit files."""
    for name in unit_files(bench):
        with open(os.path.join(ROOT, "rtl", name)) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//")[0].strip()
                condition = IF.match(code)
                assign = None if condition else ASSIGN.match(code)
                if not code or SKIP.match(code) or "$" in code or "rst_n" in code or not (condition or assign):
                    continue
                start = code.index("(") if condition else assign.end()
                if re.fullmatch(r"(\d+'[dbh][0-9a-fA-F_]+|\w+);", code[start:]):
                    continue
                kinds = names(code[start:] if condition else assign.group(1))
                kind = {(True, False): "control", (False, True): "datapath"}.get(
                    (bool(kinds & CONTROL), bool(kinds & DATAPATH)))
                found = [(operator, new) for operator, new in faults(code, start, condition) if new != code]
                if kind and found:
                    yield name, number, kind, text.strip(), found


def elaborates(name, row, bench):
    scratch = os.path.join(ROOT, "build", "mutants", "draw")
    shutil.rmtree(scratch, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), scratch)
    apply_fault(os.path.join(scratch, name), row)
    unit = row["unit"]
    top = "bmx_att_top" if bench == "att" else TOPS[unit]
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-I" + ROOT + "/rtl/include",
               "--top-module", top] + (["-GROWS=4", "-GCOLS=4"] if unit == "array" and bench != "att" else [])
    command += sorted(os.path.join(scratch, item) for item in os.listdir(scratch) if item.endswith(".v"))
    return subprocess.run(command, capture_output=True).returncode == 0


def shuffled(items, seed):
    script = 'shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null)'
    result = subprocess.run(["bash", "-c", script, "shuf", str(seed)], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--more", type=int, default=0, help="rows to add to an existing table")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--bench", choices=sorted(TABLES), default="matrix", help="engine whose table is drawn")
    args = parser.parse_args()
    table = TABLES[args.bench]
    rows = read_table(table) if os.path.exists(table) else []
    if rows and not args.more:
        sys.exit("the table exists, and later draws only add rows (--more N)")
    shares = ATT_QUOTA if args.bench == "att" else QUOTA
    tests = ATT_TESTS if args.bench == "att" else TESTS

    def stratum(kind, unit):
        return kind, args.bench != "att" and unit in BENCH_UNITS

    # a stratum short of its share after a removal is refilled first, and the
    # rest is split evenly
    quota = dict(shares)
    if args.more:
        taken = {key: sum(stratum(row["class"], row["unit"]) == key for row in rows) for key in shares}
        quota = {key: max(taken[key], shares[key]) for key in shares}
        left = max(args.more - sum(quota[key] - taken[key] for key in shares), 0)
        for index, key in enumerate(sorted(shares)):
            quota[key] += left // len(shares) + (index < left % len(shares))

    pool = {"%s:%d" % (name, number): (kind, old, dict(found))
            for name, number, kind, old, found in candidates(args.bench)}
    used = {"%s:%s" % (row["file"], row["line"]) for row in rows} | {row["old"] for row in rows}
    for key in sorted(shares, key=lambda item: (item[0], not item[1])):
        have = sum(stratum(row["class"], row["unit"]) == key for row in rows)
        pairs = sorted("%s:%s" % (place, operator) for place, (kind, _, found) in pool.items()
                       if stratum(kind, unit_of(place.split(":")[0])) == key for operator in found)
        for pair in shuffled(pairs, args.seed):
            name, number, operator = pair.split(":")
            kind, old, found = pool[name + ":" + number]
            if have >= quota[key] or name + ":" + number in used or old in used:
                continue
            row = {"id": str(max([int(row["id"]) for row in rows] + [0]) + 1), "file": name, "line": number,
                   "unit": unit_of(name), "class": kind, "operator": operator, "old": old, "new": found[operator]}
            row["test"] = tests[row["unit"]]
            if not elaborates(name, row, args.bench):
                print("skipped %s (%s does not elaborate)" % (pair, operator))
                continue
            rows.append(row)
            used |= {name + ":" + number, old}
            have += 1
    shutil.rmtree(os.path.join(ROOT, "build", "mutants", "draw"), ignore_errors=True)
    header = []
    if os.path.exists(table):
        with open(table) as handle:
            header = [line for line in handle if line.startswith("#")]
    with open(table, "w") as handle:
        handle.writelines(header)
        handle.write("\t".join(COLUMNS) + "\n")
        handle.writelines("\t".join(row[column] for column in COLUMNS) + "\n" for row in rows)
    print("%d rows in %s" % (len(rows), os.path.relpath(table, ROOT)))


if __name__ == "__main__":
    sys.exit(main())
