#!/usr/bin/env python3
import argparse
import os
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "result"]
WORK = "build/mutants"
RUN_LIMIT = 200  # below the 300 s limit inside the fragments, so a hang is never read as a kill
LINK_LIMIT = 300  # DV_TIMEOUT of the link testbench
LINK_BUDGET = 150  # clean seconds of link runs for a unit that has its own test
BUILD_LIMIT = 1200

# unit: test target, testbench variable, list variables
UNIT_TESTS = {
    "lane": ("test-lane", "TB_LANE", "LANE_RUNS"),
    "bond": ("test-bond", "TB_BOND", "BOND_SEEDS"),
    "txfrm": ("test-txfrm", "TB_TXFRM", "TXFRM_TESTS"),
    "rxchk": ("test-rxchk", "RXCHK_TB", "RXCHK_DIRECTED RXCHK_RANDOM RXCHK_SEEDS"),
    "retry": ("test-retry", "TB_RETRY", "RETRY_TESTS"),
    "vcbuf": ("test-vcbuf", "TB_VCBUF", "VCBUF_TESTS"),
}
LINK = ("test-link", "TB_LINK", "")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def read_table():
    header, rows = [], []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#"):
                header.append(line)
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] != "id" and line.strip():
                rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return header, rows


def write_table(header, rows):
    with open(TABLE, "w") as handle:
        handle.writelines(header)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def make_variables(repo, names):
    command = ["make", "-s", "--no-print-directory", "-C", repo, "--eval", "print-%: ; @echo '$($*)'"]
    output = subprocess.run(command + ["print-" + name for name in names], capture_output=True,
                            text=True, check=True).stdout.split("\n")
    return dict(zip(names, output))


def entries(repo, suite):
    # every run of a suite as (label, make overrides or link arguments)
    target, _, lists = suite
    if target == "test-link":
        runs = []
        with open(os.path.join(repo, "dv/tb/tests.list")) as handle:
            for line in handle:
                fields = line.split()
                if fields and not fields[0].startswith("#"):
                    runs.append((f"{fields[0]}:{fields[1]}", ["--test", fields[0], "--seed", fields[1]]))
        return runs
    values = make_variables(repo, lists.split())
    if target == "test-rxchk":
        runs = [(f"{name}:1", {"RXCHK_DIRECTED": name, "RXCHK_RANDOM": ""})
                for name in values["RXCHK_DIRECTED"].split()]
        for name in values["RXCHK_RANDOM"].split():
            for seed in values["RXCHK_SEEDS"].split():
                runs.append((f"{name}:{seed}", {"RXCHK_DIRECTED": "", "RXCHK_RANDOM": name, "RXCHK_SEEDS": seed}))
        return runs
    return [(entry, {lists: entry}) for entry in values[lists].split()]


def timed(command, cwd, limit, log):
    start = time.time()
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        code = subprocess.run(["timeout", "-k", "10", str(limit)] + command, cwd=cwd, stdout=handle,
                              stderr=subprocess.STDOUT).returncode
        handle.write(f"exit {code} after {time.time() - start:.0f} s\n")
    return code, time.time() - start


class Copy:
    # one RTL tree under build/mutants with at most one fault applied
    def __init__(self, name, base, verilator):
        self.name = name
        self.root = os.path.join(WORK, name)
        self.repo = os.path.join(self.root, "repo")
        self.log = os.path.join(self.root, "build.log")
        shutil.rmtree(self.root, ignore_errors=True)
        shutil.copytree(base, self.repo, symlinks=True)
        self.verilator = verilator
        self.built = {}

    def apply(self, row):
        path = os.path.join(self.repo, row["file"])
        if not os.path.exists(path):
            return None
        with open(path) as handle:
            lines = handle.read().split("\n")
        # the line is found by its text, nearest to the recorded number, so edits above it do no harm
        hits = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
        if not hits:
            return None
        index = min(hits, key=lambda hit: abs(hit + 1 - int(row["line"])))
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
        return index + 1

    def make(self, arguments, limit, log=None):
        command = ["make", "--no-print-directory", f"VERILATOR={self.verilator}"] + arguments
        return timed(command, self.repo, limit, log or self.log)

    def build(self, suite):
        if suite[0] not in self.built:
            testbench = make_variables(self.repo, [suite[1]])[suite[1]]
            code, seconds = self.make([testbench], BUILD_LIMIT)
            self.built[suite[0]] = (code, seconds, testbench)
        return self.built[suite[0]]

    def run(self, suite, entry, limit=RUN_LIMIT):
        # "pass", "fail" or "timeout", and the seconds taken
        label, arguments = entry
        log = os.path.join(self.root, f"{suite[0]}.{label.replace(':', '.')}.log")
        if suite[0] == "test-link":
            testbench = os.path.abspath(os.path.join(self.repo, self.built[suite[0]][2]))
            code, seconds = timed([testbench] + arguments, self.repo, limit, log)
        else:
            overrides = [f"{name}={value}" for name, value in arguments.items()]
            code, seconds = self.make([suite[0]] + overrides, limit, log)
        if code == 0:
            return "pass", seconds
        return ("timeout" if code in (124, 137) else "fail"), seconds


def baseline(base, verilator, suites, jobs):
    # runs of the clean tree that pass, per suite; a run that fails here can kill nothing
    copies = {suite[0]: Copy("clean-" + suite[0], base, verilator) for suite in suites}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        builds = dict(zip([suite[0] for suite in suites], pool.map(lambda suite: copies[suite[0]].build(suite), suites)))
        work = [(suite, entry) for suite in suites if builds[suite[0]][0] == 0
                for entry in entries(copies[suite[0]].repo, suite)]
        outcomes = list(pool.map(lambda item: copies[item[0][0]].run(
            *item, limit=LINK_LIMIT if item[0] == LINK else RUN_LIMIT), work))
    usable = {}
    for suite in suites:
        runs = [(entry, outcome) for (owner, entry), outcome in zip(work, outcomes) if owner == suite]
        # a run keeps its clean time, fastest first, to set its own limit under a fault
        passing = sorted([(entry[0], entry[1], seconds) for entry, (verdict, seconds) in runs if verdict == "pass"],
                         key=lambda item: item[2] if suite == LINK else 0)
        failing = [f"{entry[0]} ({verdict})" for entry, (verdict, _) in runs if verdict != "pass"]
        usable[suite[0]] = passing
        code, seconds, _ = builds[suite[0]]
        say(f"clean tree: {suite[0]} built in {seconds:.0f} s, {len(passing)} of {len(runs)} runs pass"
            + (f", not used: {' '.join(failing)}" if failing else "") + ("" if code == 0 else ", build failed"))
    return usable


def try_row(row, base, verilator, plan):
    # plan: list of (suite, runs); stops at the first run that fails
    copy = Copy(row["id"], base, verilator)
    found = copy.apply(row)
    if not found:
        return "line gone", ""
    row["line"] = str(found)
    tried = []
    timeouts = []
    for suite, runs in plan:
        if not runs:
            continue
        code, seconds, _ = copy.build(suite)
        if code != 0:
            if suite == plan[0][0]:
                return ("timeout" if code in (124, 137) else "not built"), suite[0]
            continue
        for label, arguments, clean in runs:
            entry = (label, arguments)
            limit = RUN_LIMIT if suite != LINK else int(4 * clean + 30)
            outcome, _ = copy.run(suite, entry, limit)
            if outcome == "fail":
                return "killed", f"{suite[0]} {entry[0]}"
            if outcome == "timeout":
                timeouts.append(f"{suite[0]} {entry[0]}")
        tried.append(suite[0] if suite[0] != "test-link" else f"test-link ({len(runs)} runs)")
    if timeouts:
        return "timeout", ", ".join(timeouts)
    return "survived", ", ".join(tried)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", help="only rows of these units")
    parser.add_argument("--rows", help="only these rows")
    parser.add_argument("--killed-only", action="store_true",
                        help="only rows recorded as killed, each against its recorded run alone")
    parser.add_argument("--own-tests", action="store_true",
                        help="with --killed-only, leave out rows that only the top-level test kills")
    parser.add_argument("--record", action="store_true", help="write the results into the table")
    parser.add_argument("--rev", default="HEAD", help="revision whose RTL and tests are copied")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    options = parser.parse_args()

    header, rows = read_table()
    selected = rows
    if options.units:
        selected = [row for row in selected if row["unit"] in options.units.replace(",", " ").split()]
    if options.rows:
        selected = [row for row in selected if row["id"] in options.rows.replace(",", " ").split()]
    if options.killed_only:
        selected = [row for row in selected if row["result"] == "killed"]
        if options.own_tests:
            selected = [row for row in selected if not row["test"].startswith(LINK[0])]

    global WORK
    if options.killed_only:
        WORK = os.path.join(WORK, "ci")
    os.makedirs(WORK, exist_ok=True)
    base = os.path.join(WORK, "base")
    shutil.rmtree(base, ignore_errors=True)
    os.makedirs(base)
    subprocess.run(f"git archive {options.rev} | tar -x -C {base}", shell=True, check=True)
    verilator = os.path.abspath("dv/mutants/verilator-o0")

    plans = {}
    if options.killed_only:
        # the recorded run alone; the unit's own tests show in CI that it passes on the clean tree
        probe = Copy("probe", base, verilator)
        for row in selected:
            target, label = row["test"].split()[:2]
            suite = LINK if target == "test-link" else UNIT_TESTS[row["unit"]]
            runs = [entry + (RUN_LIMIT / 4,) for entry in entries(probe.repo, suite) if entry[0] == label]
            plans[row["id"]] = [(suite, runs)]
    else:
        suites = sorted({UNIT_TESTS[row["unit"]] for row in selected if row["unit"] in UNIT_TESTS}) + [LINK]
        usable = baseline(base, verilator, suites, options.jobs)
        for row in selected:
            plan = []
            if row["unit"] in UNIT_TESTS:
                suite = UNIT_TESTS[row["unit"]]
                plan.append((suite, usable[suite[0]]))
            link = usable["test-link"]
            if row["unit"] in UNIT_TESTS:
                # a unit with its own test is tried on the fastest link runs alone
                total = 0
                quick = []
                for run in link:
                    total += run[2]
                    if total > LINK_BUDGET:
                        break
                    quick.append(run)
                link = quick
            plan.append((LINK, link))
            plans[row["id"]] = plan

    def work(row):
        start = time.time()
        if not any(runs for _, runs in plans[row["id"]]):
            result, test = "no usable test", ""
        else:
            result, test = try_row(row, base, verilator, plans[row["id"]])
        recorded = row["result"]
        if not recorded:
            verdict = "FAIL"
            note = "no recorded result"
        elif recorded == "killed" and result != "killed":
            verdict = "FAIL"
            note = f"recorded killed by {row['test']}"
        else:
            verdict = "PASS"
            note = "now killed, update the table" if recorded != "killed" and result == "killed" else ""
        if options.record:
            verdict, note = "PASS", ""
        say(f"{verdict} {row['id']} {row['unit']} {row['file']}:{row['line']} {result}"
            + (f" ({test})" if test else "") + (f": {note}" if note else "")
            + f" [{time.time() - start:.0f} s]")
        return row, result, test, verdict

    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        outcomes = list(pool.map(work, selected))

    if options.record:
        for row, result, test, _ in outcomes:
            row["result"] = result
            row["test"] = test or row["test"]
        write_table(header, rows)
    passed = sum(1 for outcome in outcomes if outcome[3] == "PASS")
    print(f"{passed} passed, {len(outcomes) - passed} failed")
    return 0 if passed == len(outcomes) else 1


if __name__ == "__main__":
    sys.exit(main())
