#!/usr/bin/env python3
import argparse
import collections
import json
import os
import re
import sys

FLOP_TYPE = re.compile(r"^\$_?(a|s|al)?dff")
PASS_THROUGH = ("$buf", "$pos")


def read_exceptions(path):
    rows = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "unit":
                continue
            if len(fields) != 3 or not all(field.strip() for field in fields):
                sys.exit(f"error: {path}:{number}: unparsed row: {line.rstrip()}")
            rows[(fields[0], fields[1])] = fields[2]
    return rows


def check_unit(path):
    with open(path) as handle:
        modules = json.load(handle)["modules"]
    unit = os.path.basename(path)[:-len(".json")]
    if unit not in modules:
        sys.exit(f"error: {path} holds no module {unit}")
    module = modules[unit]

    inputs = {}
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            for bit in port["bits"]:
                inputs[bit] = name
    drivers = {}
    for name, cell in module["cells"].items():
        for pin, direction in cell.get("port_directions", {}).items():
            if direction == "output":
                for bit in cell["connections"][pin]:
                    drivers[bit] = cell

    def source_of(bit):
        # the cell type behind a bit, through buffers
        for _ in range(64):
            if isinstance(bit, str):
                return "constant" if bit in ("0", "1") else "undriven"
            if bit in inputs:
                return f"input {inputs[bit]}"
            cell = drivers.get(bit)
            if cell is None:
                return "undriven"
            if cell["type"] in PASS_THROUGH:
                bit = cell["connections"]["A"][0] if len(cell["connections"]["A"]) == 1 else None
                if bit is None:
                    return cell["type"]
                continue
            return "flop" if FLOP_TYPE.match(cell["type"]) else cell["type"]
        return "buffer chain"

    offenders = {}
    ports = 0
    for name, port in module["ports"].items():
        if port["direction"] != "output":
            continue
        ports += 1
        kinds = collections.Counter(source_of(bit) for bit in port["bits"])
        bad = {kind: count for kind, count in kinds.items() if kind not in ("flop", "constant")}
        if bad:
            offenders[name] = (len(port["bits"]), bad)
    return unit, ports, offenders


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlists", nargs="+", help="JSON written by syn/boundary.tcl, one per unit")
    parser.add_argument("--exceptions", default="syn/boundary_exceptions.tsv")
    options = parser.parse_args()

    exceptions = read_exceptions(options.exceptions)
    used = set()
    failures = 0
    total_ports = 0
    for path in options.netlists:
        if not os.path.isfile(path):
            sys.exit(f"error: missing netlist {path}")
        unit, ports, offenders = check_unit(path)
        total_ports += ports
        for name, (width, bad) in sorted(offenders.items()):
            drivers = ", ".join(f"{kind} {count}" for kind, count in sorted(bad.items()))
            if (unit, name) in exceptions:
                used.add((unit, name))
                print(f"excepted {unit}.{name}: {sum(bad.values())} of {width} bits not from a flop "
                      f"({drivers}): {exceptions[(unit, name)]}")
            else:
                failures += 1
                print(f"error: {unit}.{name}: {sum(bad.values())} of {width} bits not from a flop ({drivers})")
    for unit, name in sorted(set(exceptions) - used):
        print(f"note: exception {unit}.{name} matches no output that needs it")

    print(f"boundary: {len(options.netlists)} modules, {total_ports} output ports, "
          f"{failures} ports not from a flop or a constant")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
