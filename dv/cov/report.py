#!/usr/bin/env python3
"""Line, branch and cover-point figures from a merged Verilator coverage file."""
import argparse
import collections
import fnmatch
import sys

UNITS = ["vcbuf", "qos", "txfrm", "retry", "rxchk", "bond", "lane", "mgmt", "top", "lib"]


def unit_of(path):
    name = path.rsplit("/", 1)[-1]
    if path.startswith("rtl/lib/"):
        return "lib"
    for unit in UNITS:
        if name.startswith("ysl_" + unit):
            return unit
    return None


def read_points(path):
    # each line: C '<key>' <count>, the key holds fields as \x01name\x02value
    points = collections.defaultdict(int)
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            page = fields.get("page", "").split("/")[0]
            ident = (page, fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""),
                     fields.get("o", ""), fields.get("h", "") if page == "v_user" else "")
            points[ident] += int(count)
    return points


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].rstrip()
            if not line.strip():
                continue
            parts = line.split("\t")
            if len(parts) != 3 or not parts[2].strip():
                sys.exit(f"{path}:{number}: expected file, line range and reason separated by tabs")
            first, _, last = parts[1].partition("-")
            rules.append((parts[0], int(first), int(last or first), parts[2]))
    return rules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()

    points = read_points(args.data)
    rules = read_exclusions(args.exclusions)
    used = set()
    totals = {kind: collections.Counter() for kind in ("v_line", "v_branch")}
    hits = {kind: collections.Counter() for kind in ("v_line", "v_branch")}
    missed = collections.defaultdict(list)
    user = collections.Counter()
    for (page, path, line, _, comment, hier), count in points.items():
        if page == "v_user":
            user[comment] += count
            continue
        unit = unit_of(path)
        if page not in totals or unit is None:
            continue
        excluded = [rule for rule in rules if fnmatch.fnmatch(path, rule[0]) and rule[1] <= line <= rule[2]]
        if excluded:
            used.update(excluded)
            continue
        totals[page][unit] += 1
        hits[page][unit] += count > 0
        if count == 0:
            missed[path].append(f"{line} {comment}")

    failed = False
    print(f"{'unit':8} {'lines':>16} {'branches':>16}")
    for unit in UNITS + ["design"]:
        row = []
        for page in ("v_line", "v_branch"):
            total = sum(totals[page].values()) if unit == "design" else totals[page][unit]
            hit = sum(hits[page].values()) if unit == "design" else hits[page][unit]
            share = 100.0 * hit / total if total else 100.0
            row.append(f"{hit:6}/{total:<6} {share:5.1f}%")
            if unit == "design" and share < args.min:
                failed = True
        print(f"{unit:8} " + " ".join(row))

    unused = [rule for rule in rules if rule not in used]
    for rule in unused:
        print(f"FAIL exclusion matches no coverage point: {rule[0]} {rule[1]}-{rule[2]}")
        failed = True

    wanted = [line.split("#", 1)[0].split() for line in open(args.covers)]
    wanted = [words[0] for words in wanted if words]
    for name in wanted:
        if name not in user:
            print(f"FAIL cover point not in the coverage data: {name}")
            failed = True
        elif user[name] == 0:
            print(f"FAIL cover point never hit: {name}")
            failed = True
    print(f"cover points: {sum(1 for name in wanted if user.get(name, 0) > 0)} of {len(wanted)} hit")

    with open(args.data + ".missed.txt", "w") as handle:
        for path in sorted(missed):
            for item in missed[path]:
                handle.write(f"{path} {item}\n")

    print(f"{'FAIL' if failed else 'PASS'} coverage: design lines and branches at least {args.min:.0f}% each")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
