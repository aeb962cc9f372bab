#!/usr/bin/env python3
# usage: strip_params.py NETLIST_IN NETLIST_OUT UNIT...
#
# Yosys writes every parameter, localparam and genvar of a black-boxed instance
# as an override, which the OpenSTA Verilog reader rejects, so they are removed.
# Each name must first equal the value slang gives the unit elaborated alone,
# as in its own synthesis run. A genvar and a localparam inside a generate loop
# carry the value of the loop's last block in the netlist, so they are
# compared with that block, and a name that the unit does not define fails.

import json
import os
import re
import subprocess
import sys
import tempfile


def literal_value(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'s?([bodh])([0-9a-fA-F]+)", text)
    if match:
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(1)]
        return int(match.group(2), base)
    return int(text)


def unit_defaults(unit, root):
    files = [os.path.join(root, line.strip())
             for line in open(os.path.join(root, "rtl/bmx.f")) if line.strip()]
    with tempfile.TemporaryDirectory() as scratch:
        dump = os.path.join(scratch, "unit.json")
        subprocess.run(
            ["slang", "-q", "-D", "SYNTHESIS", "-D", "BMX_ASAP7_MACROS",
             "-I", os.path.join(root, "rtl/include"), "--ignore-unknown-modules",
             "--top", unit,
             "--ast-json", dump, "--ast-json-scope", unit] + files,
            check=True)
        body = json.load(open(dump))["body"]
    values = {}
    collect_values(body, values)
    return values


def collect_values(scope, values):
    for member in scope["members"]:
        if member["kind"] == "Parameter":
            values[member["name"]] = literal_value(member["value"])
        elif member["kind"] == "GenerateBlockArray":
            collect_values(member, values)
        elif member["kind"] == "GenerateBlock" and not member["isUninstantiated"]:
            collect_values(member, values)


def main():
    source, target, units = sys.argv[1], sys.argv[2], sys.argv[3:]
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    defaults = {unit: unit_defaults(unit, root) for unit in units}

    header = re.compile(r"^\s*(\S+) #\($")
    setting = re.compile(r"^\s*\.(\S+)\((.*)\),?$")
    counts = dict.fromkeys(units, 0)
    errors = []
    with open(source) as netlist, open(target, "w") as out:
        lines = iter(netlist)
        for line in lines:
            match = header.match(line)
            if not match:
                out.write(line)
                continue
            unit = match.group(1)
            if unit not in defaults:
                errors.append(f"parameters on an instance of {unit}")
            for line in lines:
                item = setting.match(line)
                if not item:
                    break
                name, value = item.groups()
                expected = defaults.get(unit, {}).get(name)
                if expected is None:
                    errors.append(f"{unit} {name} is not defined in the unit")
                elif literal_value(value) != expected:
                    errors.append(f"{unit} {name} is {value}, {expected} in its own run")
            closing = re.match(r"^\s*\) (.+)$", line)
            if not closing:
                errors.append(f"unparsed line after parameters of {unit}: {line.strip()}")
                continue
            counts[unit] = counts.get(unit, 0) + 1
            out.write(f"  {unit} {closing.group(1)}\n")

    for unit, count in counts.items():
        print(f"{unit}: {count} instances")
        if count == 0:
            errors.append(f"no instance of {unit}")
    if errors:
        sys.exit("strip_params: " + "\n".join(sorted(set(errors))))


if __name__ == "__main__":
    main()
