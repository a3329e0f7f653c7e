#!/usr/bin/env python3
"""Line, branch, toggle and cover-point figures from a merged Verilator coverage file."""
import argparse
import collections
import fnmatch
import sys

UNITS = ["vcbuf", "qos", "txfrm", "retry", "rxchk", "bond", "lane", "mgmt", "top", "lib"]
KINDS = ("line", "branch", "toggle")


def unit_of(path):
    name = path.rsplit("/", 1)[-1]
    if not path.startswith("rtl/"):
        return None
    if path.startswith("rtl/lib/"):
        return "lib"
    for unit in UNITS:
        if name.startswith("ysl_" + unit):
            return unit
    return None


def span_lines(span, first):
    # S holds the lines of a block as "12-14,17"
    lines = set()
    for part in (span or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    # Each record is C '<key>' <count>, and the key holds \x01name\x02value fields. Verilator
    # writes one record per module and point, with the instances summed.
    blocks = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    toggles = collections.defaultdict(int)
    user = collections.defaultdict(int)
    records = 0
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            if not line.startswith("C '"):
                sys.exit(f"{path}:{number}: line not understood")
            key, _, count = line[3:].rstrip("\n").rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            page = fields.get("page", "").split("/")[0]
            source = fields.get("f", "")
            first = int(fields.get("l", "0"))
            comment = fields.get("o", "")
            records += 1
            if page == "v_user":
                user[comment] += int(count)
            elif page == "v_line":
                blocks[(source, first, fields.get("n", ""), fields.get("S", ""))] += int(count)
            elif page == "v_branch":
                branches[(source, first, fields.get("n", ""), comment)] += int(count)
            elif page == "v_toggle":
                toggles[(source, first, comment)] += int(count)
            else:
                sys.exit(f"{path}:{number}: unknown coverage page {page!r}")
    if not records:
        sys.exit(f"{path}: no coverage records")
    return blocks, branches, toggles, user


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            parts = line.rstrip("\n").split("\t")
            if len(parts) != 4 or parts[1] not in ("line", "branch", "all") or not parts[3].strip():
                sys.exit(f"{path}:{number}: expected file pattern, kind (line, branch or all), "
                         "line range and reason separated by tabs")
            first, _, last = parts[2].partition("-")
            rules.append((parts[0], parts[1], int(first), int(last or first), parts[3]))
    return rules


def read_covers(path):
    names = []
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words:
                names.append(words[0])
    return names


def read_known(path):
    known = {}
    with open(path) as handle:
        for line in handle:
            words = line.split(None, 1)
            if words and not words[0].startswith("#"):
                known[words[0]] = words[1].strip() if len(words) > 1 else ""
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--missed", help="file for the points never hit")
    parser.add_argument("--known", help="cover points listed as known misses, each with its reason")
    args = parser.parse_args()

    blocks, branches, toggles, user = read_points(args.data)
    rules = read_exclusions(args.exclusions)
    used = set()

    def excluded(kind, source, line):
        found = False
        for rule in rules:
            if rule[1] in (kind, "all") and fnmatch.fnmatch(source, rule[0]) and rule[2] <= line <= rule[3]:
                used.add(rule)
                found = True
        return found

    # A line counts as hit only when every block that holds it was run.
    lines = {}
    for (source, first, _, span), count in blocks.items():
        if unit_of(source) is None:
            continue
        for line in span_lines(span, first):
            lines[(source, line)] = lines.get((source, line), True) and count > 0

    totals = {kind: collections.Counter() for kind in KINDS}
    hits = {kind: collections.Counter() for kind in KINDS}
    missed = []

    def tally(kind, source, line, hit, what):
        unit = unit_of(source)
        if unit is None:
            return
        if kind != "toggle" and excluded(kind, source, line):
            return
        totals[kind][unit] += 1
        hits[kind][unit] += hit
        if not hit and kind != "toggle":
            missed.append(f"{source}:{line} {kind} {what}".rstrip())

    for (source, line), hit in sorted(lines.items()):
        tally("line", source, line, hit, "")
    for (source, line, column, comment), count in sorted(branches.items()):
        tally("branch", source, line, count > 0, f"column {column} {comment}")
    for (source, line, comment), count in toggles.items():
        tally("toggle", source, line, count > 0, comment)

    failed = False
    print(f"{'unit':8} {'lines':>22} {'branches':>22} {'toggles':>24}")
    for unit in UNITS + ["design"]:
        row = []
        for kind in KINDS:
            total = sum(totals[kind].values()) if unit == "design" else totals[kind][unit]
            hit = sum(hits[kind].values()) if unit == "design" else hits[kind][unit]
            share = 100.0 * hit / total if total else 0.0
            if kind == "toggle" and not sum(totals[kind].values()):
                row.append(f"{'not measured':>22}")
            elif not total:
                row.append(f"{'none':>22}")
            else:
                row.append(f"{hit:7}/{total:<7} {share:5.1f}%")
            if unit == "design" and kind != "toggle" and (not total or share < args.min):
                print(f"FAIL design {kind} coverage {share:.1f}% is below {args.min:.0f}%")
                failed = True
        print(f"{unit:8} " + " ".join(row))

    for rule in rules:
        if rule not in used:
            print(f"FAIL exclusion matches no {rule[1]} point: {rule[0]} {rule[2]}-{rule[3]}")
            failed = True

    wanted = read_covers(args.covers)
    known = read_known(args.known) if args.known else {}
    for name in known:
        if name not in wanted:
            print(f"FAIL known miss is not a cover point: {name}")
            failed = True
    for name in wanted:
        if name not in user:
            print(f"FAIL cover point not in the coverage data: {name}")
            failed = True
        elif user[name] == 0 and name in known:
            print(f"KNOWN-MISS cover point never hit: {name}: {known[name]}")
        elif user[name] == 0:
            print(f"FAIL cover point never hit: {name}")
            failed = True
        elif name in known:
            print(f"HIT {name} (listed as a known miss: {known[name]})")
    print(f"cover points: {sum(1 for name in wanted if user.get(name, 0) > 0)} of {len(wanted)} hit")

    if args.missed:
        with open(args.missed, "w") as handle:
            handle.write("\n".join(missed) + "\n")
            for name in sorted(user):
                handle.write(f"cover {name} {user[name]}\n")

    print(f"{'FAIL' if failed else 'PASS'} coverage: design lines and branches at least {args.min:.0f}% each, "
          f"{len(rules)} exclusions, {len(wanted)} cover points")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
