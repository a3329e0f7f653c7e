#!/usr/bin/env python3
import argparse
import glob
import os
import re
import sys



def fail(message):
    print(f"error: {message}")
    sys.exit(1)


def read(path):
    if not os.path.isfile(path):
        fail(f"missing report {path}")
    return open(path).read()


def read_stat(path):
    text = read(path)
    cells = re.findall(r"^\s*(\d+)\s+\S+\s+cells\s*$", text, re.M)
    area = re.search(r"Chip area for (?:top )?module.*?:\s*([\d.]+)", text)
    if not cells or not area:
        fail(f"no cell count or area in {path}")
    macros = {}
    for count, name in re.findall(r"^\s*(\d+)\s+\S+\s+(RM_IHPSG13_\S+)\s*$", text, re.M):
        macros[name] = macros.get(name, 0) + int(count)
    return int(cells[-1]), float(area.group(1)), macros


def read_units(path):
    flops = {}
    totals = {}
    for line in read(path).splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0] == "flops":
            flops[fields[1]] = int(fields[2])
        elif len(fields) == 2 and fields[0] in ("cells", "macros", "area"):
            totals[fields[0]] = float(fields[1])
        elif len(fields) == 3 and fields[0] == "die":
            totals["die"] = (float(fields[1]), float(fields[2]))
        else:
            fail(f"unexpected line in {path}: {line}")
    if not flops or len(totals) != 4:
        fail(f"no flops or totals in {path}")
    return flops, totals


def read_slack(path):
    groups = {}
    for line in read(path).splitlines():
        fields = line.split()
        if not fields or fields[0] == "Group" or set(fields[0]) == {"-"}:
            continue
        if len(fields) != 2:
            fail(f"unexpected line in {path}: {line}")
        groups[fields[0]] = float(fields[1])
    if not groups:
        fail(f"no path groups in {path}")
    return groups


def unit_of(endpoint):
    if "/" not in endpoint:
        return "ports"
    match = re.match(r"(?:u_([a-z]+)|g_lane\\?\[\d+\\?\])\.", endpoint)
    if not match:
        return "top"
    return match.group(1) or "lane"


def read_violators(path):
    text = read(path)
    units = {}
    total = 0.0
    count = 0
    for line in text.splitlines():
        fields = line.split()
        if not fields or fields[-1] != "(VIOLATED)":
            continue
        try:
            slack = float(fields[-2])
        except ValueError:
            fail(f"unexpected line in {path}: {line}")
        unit = unit_of(fields[0])
        worst, number = units.get(unit, (0.0, 0))
        units[unit] = (min(worst, slack), number + 1)
        total += slack
        count += 1
    if count == 0 and "No paths found" not in text:
        fail(f"neither failing endpoints nor 'No paths found' in {path}")
    return count, total, units


def read_worst_path(path):
    text = read(path)
    if "No paths found" in text:
        return None
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", text, re.M)
    if not start or not end or not slack:
        fail(f"no complete path in {path}")
    body = text[:slack.end()]
    stages = []
    for line in body.splitlines():
        match = re.match(r"^\s*(\d+)?\s+[-\d.]+\s+[-\d.]+\s+([-\d.]+)\s+([-\d.]+) [v^] (\S+) \((\S+)\)$",
                         line)
        net = re.match(r"^\s+(\S+) \(net\)$", line)
        if match:
            fanout, delay, time, pin, cell = match.groups()
            stages.append([fanout or "", float(delay), float(time), pin, cell, ""])
        elif net and stages:
            stages[-1][5] = net.group(1)
    return start.group(1), end.group(1), float(slack.group(1)), stages


UNIT_REPORTS = ("vcbuf", "qos", "txfrm", "retry", "rxchk", "bond", "mgmt",
                "lane0", "lane1", "lane2", "lane3")


def write_paths(reports, out):
    for unit in UNIT_REPORTS:
        read(os.path.join(reports, f"setup_slow_{unit}.txt"))
        read(os.path.join(reports, f"setup_slow_{unit}_from_flops.txt"))
    read(os.path.join(reports, "setup_slow_ports.txt"))
    with open(out, "w") as stream:
        for path in sorted(glob.glob(os.path.join(reports, "setup_slow_*.txt"))):
            name = os.path.basename(path)[len("setup_slow_"):-4]
            if name in ("groups",) or name.startswith("violators"):
                continue
            worst = read_worst_path(path)
            if worst is None:
                stream.write(f"{name}: no path\n\n")
                continue
            start, end, slack, stages = worst
            stream.write(f"{name}: slack {slack:.3f} ns\n  from {start}\n  to   {end}\n")
            stream.write(f"  {'fanout':>6} {'delay':>7} {'time':>7}  pin (cell) net\n")
            for fanout, delay, time, pin, cell, net in stages:
                stream.write(f"  {fanout:>6} {delay:7.3f} {time:7.3f}  {pin} ({cell}) {net}\n")
            stream.write("\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stat", required=True)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--fanout", required=True)
    args = parser.parse_args()

    cells, area, macros = read_stat(args.stat)
    flops, totals = read_units(os.path.join(args.reports, "units.txt"))
    setup = read_slack(os.path.join(args.reports, "setup_slow_groups.txt"))
    hold = read_slack(os.path.join(args.reports, "hold_fast_groups.txt"))
    if "LARGEST FANOUT BEFORE REPAIR" not in read(args.fanout):
        fail(f"no fanout table in {args.fanout}")
    write_paths(args.reports, os.path.join(args.reports, "paths.txt"))

    print(f"synthesis: cells {cells}, area {area:.0f} um2")
    for name, count in sorted(macros.items()):
        print(f"macro {name} x {count}")
    print(f"after repair_design: cells {totals['cells']:.0f} (macros {totals['macros']:.0f}), "
          f"area {totals['area']:.0f} um2, die {totals['die'][0]:.0f} x {totals['die'][1]:.0f} um")
    print("flops per unit: " + ", ".join(f"{unit} {count}" for unit, count in sorted(flops.items()))
          + f", all {sum(flops.values())}")

    for corner, check, groups in (("slow", "setup", setup), ("fast", "hold", hold)):
        for clock, wns in groups.items():
            path = os.path.join(args.reports, f"{check}_{corner}_violators_{clock}.txt")
            count, tns, by_unit = read_violators(path)
            print(f"{check} {corner} {clock}: WNS {wns:.3f} TNS {tns:.3f} failing endpoints {count}")
            for unit, (worst, number) in sorted(by_unit.items()):
                print(f"  {unit} {number} worst {worst:.3f}")
    clocks = {os.path.basename(p)[len("setup_slow_violators_"):-4]
              for p in glob.glob(os.path.join(args.reports, "setup_slow_violators_*.txt"))}
    if clocks - set(setup):
        fail(f"clocks without a setup group: {sorted(clocks - set(setup))}")

    status = 0
    check = read(os.path.join(args.reports, "check.txt")).strip()
    if check:
        print("check_setup reports problems:")
        print(check)
        status = 1
    if any(slack < 0 for slack in setup.values()):
        print("setup FAILS at the slow corner")
        status = 1
    if any(slack < 0 for slack in hold.values()):
        print("hold fails at the fast corner before clock tree and hold repair (not counted)")
    sys.exit(status)


if __name__ == "__main__":
    main()
