#!/usr/bin/env python3
import argparse
import collections
import glob
import json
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


def read_hier_stat(path, top):
    # Yosys stat -json -hierarchy: every module instance is a module of its own, named after
    # its path, and its count takes in its submodules.
    try:
        modules = json.loads(read(path))["modules"]
    except (ValueError, KeyError):
        fail(f"no module statistics in {path}")

    def figures(module):
        cells = module["num_cells"]
        return int(cells["count"]), float(cells["area"])

    units = collections.OrderedDict()
    if top != "ysl_top":
        if "\\" + top not in modules:
            fail(f"no module {top} in {path}")
        units[top[len("ysl_"):]] = figures(modules["\\" + top])
        return units
    for unit in UNIT_MODULES:
        pattern = re.compile(r"\\" + unit + r"\$ysl_top\.(u_[a-z]+|g_lane\[\d+\]\.u_lane)$")
        found = [figures(module) for name, module in modules.items() if pattern.match(name)]
        if not found:
            fail(f"no instance of {unit} in {path}")
        units[unit[len("ysl_"):]] = (sum(count for count, _ in found), sum(area for _, area in found))
    if "\\ysl_top" not in modules:
        fail(f"no module ysl_top in {path}")
    local = modules["\\ysl_top"]["num_cells"]
    units["top"] = (int(local["local_count"]), float(local["local_area"]))
    return units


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
        if fields[0].startswith("[WARNING"):
            print(f"{os.path.basename(path)}: {line}")
            continue
        # A group name may hold spaces ("path delay")
        try:
            if len(fields) < 2:
                raise ValueError
            groups[" ".join(fields[:-1])] = float(fields[-1])
        except ValueError:
            fail(f"unexpected line in {path}: {line}")
    if not groups:
        fail(f"no path groups in {path}")
    return groups


def unit_of(endpoint, top):
    if "/" not in endpoint:
        return "ports"
    if top != "ysl_top":
        return top[len("ysl_"):]
    match = re.match(r"(?:u_([a-z]+)|g_lane\\?\[\d+\\?\])\.", endpoint)
    if not match:
        return "top"
    return match.group(1) or "lane"


def read_violators(path, top):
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
        unit = unit_of(fields[0], top)
        worst, number = units.get(unit, (0.0, 0))
        units[unit] = (min(worst, slack), number + 1)
        total += slack
        count += 1
    if count == 0 and "No paths found" not in text:
        fail(f"neither failing endpoints nor 'No paths found' in {path}")
    return count, total, units


def read_crossings(path):
    # Clock periods, then per corner and clock pair the crossing endpoints with
    # their worst setup slack, and every endpoint that no max-delay bound covers.
    clocks = {}
    crossings = []
    unbounded = []
    for line in read(path).splitlines():
        fields = line.split()
        try:
            if len(fields) == 3 and fields[0] == "clock":
                clocks[fields[1]] = float(fields[2])
            elif len(fields) == 6 and fields[0] == "crossing":
                crossings.append((fields[1], fields[2], fields[3], int(fields[4]), float(fields[5])))
            elif len(fields) == 6 and fields[0] == "unbounded":
                unbounded.append((fields[1], fields[2], fields[3], fields[4], float(fields[5])))
            else:
                fail(f"unexpected line in {path}: {line}")
        except ValueError:
            fail(f"unexpected line in {path}: {line}")
    if not clocks:
        fail(f"no clocks in {path}")
    return clocks, crossings, unbounded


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
UNIT_MODULES = ("ysl_vcbuf", "ysl_qos", "ysl_txfrm", "ysl_retry", "ysl_rxchk", "ysl_bond", "ysl_lane",
                "ysl_mgmt")


def read_fanout(path, count):
    text = read(path)
    if "LARGEST FANOUT BEFORE REPAIR" not in text:
        fail(f"no fanout table in {path}")
    table = text.split("LARGEST FANOUT BEFORE REPAIR", 1)[1].split("\n\n", 1)[0]
    rows = []
    for line in table.splitlines()[2:]:
        fields = line.split()
        if len(fields) == 6 and fields[0].isdigit():
            rows.append(fields)
        elif fields and fields[0] not in ("driver", "inputs", "from"):
            fail(f"unexpected line in the fanout table of {path}: {line}")
    if not rows:
        fail(f"no rows in the fanout table of {path}")
    return rows[:count]


def read_limits(path):
    # report_check_types lists every violating pin with its limit, value and
    # slack, and sta.tcl closes the file with a line of its own.
    text = read(path)
    if not text.rstrip().endswith("limits checked"):
        fail(f"unfinished limit report {path}")
    violators = collections.Counter()
    kind = None
    for line in text.splitlines():
        heading = re.match(r"^\s*max (slew|capacitance)", line)
        if heading:
            kind = heading.group(1)
        elif line.rstrip().endswith("(VIOLATED)"):
            if kind is None:
                fail(f"violator before any heading in {path}: {line}")
            violators[kind] += 1
    return violators


def read_routing(path):
    figures = {}
    unrouted = []
    for line in read(path).splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[0] in ("nets", "unrouted"):
            figures[fields[0]] = int(fields[1])
        elif len(fields) == 2 and fields[0] == "unrouted_net":
            unrouted.append(fields[1])
        else:
            fail(f"unexpected line in {path}: {line}")
    if set(figures) != {"nets", "unrouted"} or figures["unrouted"] != len(unrouted):
        fail(f"no net counts in {path}")
    return figures["nets"], unrouted


def read_drc(path):
    # The detailed router lists each violation that it leaves, starting with
    # its type.
    text = read(path)
    return len(re.findall(r"^violation type:", text, re.M))


def write_paths(reports, out, top):
    for unit in UNIT_REPORTS if top == "ysl_top" else ():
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
    parser.add_argument("--top", default="ysl_top")
    parser.add_argument("--stat", required=True)
    parser.add_argument("--hier-stat")
    parser.add_argument("--reports", required=True)
    parser.add_argument("--fanout")
    parser.add_argument("--drc", help="router DRC report of a routed layout")
    args = parser.parse_args()

    cells, area, macros = read_stat(args.stat)
    unit_cells = read_hier_stat(args.hier_stat, args.top) if args.hier_stat else None
    flops, totals = read_units(os.path.join(args.reports, "units.txt"))
    checks = collections.OrderedDict()
    for check in ("setup", "hold"):
        for corner in ("slow", "fast"):
            checks[(check, corner)] = read_slack(os.path.join(args.reports, f"{check}_{corner}_groups.txt"))
    clocks, crossings, unbounded = read_crossings(os.path.join(args.reports, "crossings.txt"))
    fanout = read_fanout(args.fanout, 10) if args.fanout else None
    limits = read_limits(os.path.join(args.reports, "limits.txt"))
    if args.drc:
        nets, unrouted = read_routing(os.path.join(args.reports, "routing.txt"))
        drc = read_drc(args.drc)
    write_paths(args.reports, os.path.join(args.reports, "paths.txt"), args.top)

    print(f"synthesis: cells {cells}, area {area:.0f} um2")
    for name, count in sorted(macros.items()):
        print(f"macro {name} x {count}")
    if unit_cells:
        print("cells per unit, hierarchical synthesis without buffers: "
              + ", ".join(f"{unit} {count} ({unit_area:.0f} um2)"
                          for unit, (count, unit_area) in unit_cells.items()))
    stage = "routed" if args.drc else "after clock tree and repair_timing"
    print(f"{stage}: cells {totals['cells']:.0f} (macros {totals['macros']:.0f}), "
          f"area {totals['area']:.0f} um2, die {totals['die'][0]:.0f} x {totals['die'][1]:.0f} um")
    if args.drc:
        print(f"routing: nets {nets}, unrouted {len(unrouted)}, router DRC violations {drc}")
    print("flops per unit: " + ", ".join(f"{unit} {count}" for unit, count in sorted(flops.items()))
          + f", all {sum(flops.values())}")

    # Crossing endpoints form the "path delay" group and are also listed
    # among the violators of their capture clock.
    failing = set()
    for (check, corner), groups in checks.items():
        for group, wns in groups.items():
            if group == "path delay":
                print(f"{check} {corner} clock crossings: WNS {wns:.3f}")
                continue
            if group not in clocks:
                fail(f"group {group} of the {check} {corner} report is not a clock")
            path = os.path.join(args.reports, f"{check}_{corner}_violators_{group}.txt")
            count, tns, by_unit = read_violators(path, args.top)
            if count:
                failing.add((check, corner))
            print(f"{check} {corner} {group}: WNS {wns:.3f} TNS {tns:.3f} failing endpoints {count}")
            for unit, (worst, number) in sorted(by_unit.items()):
                print(f"  {unit} {number} worst {worst:.3f}")
        missing = sorted(set(clocks) - set(groups))
        if missing:
            fail(f"clocks without a {check} group at the {corner} corner: {missing}")
    for corner, launch, capture, count, worst in crossings:
        print(f"crossing {corner} {launch} to {capture}: endpoints {count}, worst setup slack {worst:.3f}")

    print(f"pins over their max slew {limits['slew']}, over their max capacitance {limits['capacitance']}")
    if fanout:
        print("largest fanout before repair (loads, unit, domain, driver, net):")
        for loads, _, unit, domain, driver, net in fanout:
            print(f"  {loads} {unit} {domain} {driver} {net}")

    status = 0
    # The flow repairs slew and capacitance once more after global routing, so
    # only a routed layout fails on them.
    if limits and args.drc:
        print("slew or capacitance limits FAIL, see limits.txt")
        status = 1
    if args.drc and (unrouted or drc):
        print(f"routing FAILS: {len(unrouted)} unrouted nets, {drc} router DRC violations")
        status = 1
    check = read(os.path.join(args.reports, "check.txt")).strip()
    if check:
        print("check_setup reports problems:")
        print(check)
        status = 1
    # A slack that rounds to 0.000 in the group report still fails where its
    # endpoint is listed among the violators.
    for (check, corner), groups in checks.items():
        if (check, corner) in failing or any(slack < 0 for slack in groups.values()):
            print(f"{check} FAILS at the {corner} corner")
            status = 1
    if unbounded:
        print(f"{len(unbounded)} clock crossing endpoints have no max-delay bound:")
        for corner, launch, capture, pin, slack in unbounded:
            print(f"  {corner} {launch} to {capture}: {pin} slack {slack:.3f}")
        status = 1
    if len(clocks) > 1 and not crossings:
        print(f"no clock crossing found between {len(clocks)} clocks")
        status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
