#!/usr/bin/env python3
import argparse
import re
import sys


def fail(message):
    print(f"error: {message}")
    sys.exit(1)


def read_stat(path):
    text = open(path).read()
    cells = re.findall(r"^\s*(\d+)\s+\S+\s+cells\s*$", text, re.M)
    area = re.search(r"Chip area for (?:top )?module.*?:\s*([\d.]+)", text)
    if not cells or not area:
        fail(f"no cell count or area in {path}")
    buffers = re.search(r"^\s*(\d+)\s+\S+\s+sg13g2_buf_1\s*$", text, re.M)
    macros = {}
    for count, name in re.findall(r"^\s*(\d+)\s+\S+\s+(RM_IHPSG13_\S+)\s*$", text, re.M):
        macros[name] = macros.get(name, 0) + int(count)
    return int(cells[-1]), int(buffers.group(1)) if buffers else 0, float(area.group(1)), macros


def read_slack(path):
    groups = {}
    for line in open(path):
        fields = line.split()
        if not fields or fields[0] in ("Group", "-", "") or set(fields[0]) == {"-"}:
            continue
        if len(fields) != 2:
            fail(f"unexpected line in {path}: {line.rstrip()}")
        groups[fields[0]] = float(fields[1])
    if not groups:
        fail(f"no path groups in {path}")
    return groups


def read_violators(path):
    units = {}
    for line in open(path):
        if "VIOLATED" not in line:
            continue
        fields = line.split()
        unit = fields[0].split(".")[0]
        if "." not in fields[0]:
            unit = "ports"
        slack = float(fields[-2])
        worst, count = units.get(unit, (0.0, 0))
        units[unit] = (min(worst, slack), count + 1)
    return units


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stat", required=True)
    parser.add_argument("--setup", required=True)
    parser.add_argument("--hold", required=True)
    parser.add_argument("--check", required=True)
    parser.add_argument("--violators", required=True)
    args = parser.parse_args()

    cells, buffers, area, macros = read_stat(args.stat)
    setup = read_slack(args.setup)
    hold = read_slack(args.hold)

    print(f"cells {cells}, of which sg13g2_buf_1 {buffers}")
    print(f"area {area:.0f} um2")
    for name, count in sorted(macros.items()):
        print(f"macro {name} x {count}")
    for group, slack in setup.items():
        print(f"setup slow {group} {slack:.3f}")
    for unit, (worst, count) in sorted(read_violators(args.violators).items()):
        print(f"setup slow failing endpoints {unit} {count} worst {worst:.3f}")
    for group, slack in hold.items():
        print(f"hold fast {group} {slack:.3f}")

    status = 0
    check = open(args.check).read().strip()
    if check:
        print("check_setup reports problems:")
        print(check)
        status = 1
    if any(slack < 0 for slack in setup.values()):
        print("setup FAILS at the slow corner")
        status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
