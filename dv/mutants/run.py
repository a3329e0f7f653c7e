#!/usr/bin/env python3
import argparse
import collections
import os
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "result", "reason"]
WORK = "build/mutants"
RUN_LIMIT = 200  # below the 300 s limit inside the fragments, so a hang is never read as a kill
LINK_LIMIT = 300  # DV_TIMEOUT of the link testbench
LINK_BUDGET = 150  # clean seconds of link runs for a unit that has its own test
BUILD_LIMIT = 1200
PROOF_LIMIT = 1800

LINK = ("test-link", "TB_LINK", "")
PROVED = ("equivalent", "waived")  # results that no run changes

print_lock = threading.Lock()


class Slots:
    # Job slots. Under make -jN the runner takes slots from make's jobserver, so that the rows share
    # the N jobs with everything else make runs; it holds one slot of its own. Alone, it has jobs slots.
    def __init__(self, jobs):
        self.lock = threading.Lock()
        self.own = 1
        self.read_fd = self.write_fd = None
        for flag in os.environ.get("MAKEFLAGS", "").split():
            if flag.startswith("--jobserver-auth=fifo:"):
                self.read_fd = self.write_fd = os.open(flag.split(":", 1)[1], os.O_RDWR)
            elif flag.startswith("--jobserver-auth="):
                read_fd, write_fd = (int(fd) for fd in flag.split("=", 1)[1].split(","))
                try:
                    os.fstat(read_fd)
                    os.fstat(write_fd)
                    self.read_fd, self.write_fd = read_fd, write_fd
                except OSError:
                    pass
        self.shared = threading.Semaphore(max(jobs - 1, 0)) if self.read_fd is None else None

    def take(self):
        with self.lock:
            if self.own:
                self.own = 0
                return None
        if self.shared is not None:
            self.shared.acquire()
            return b""
        return os.read(self.read_fd, 1)

    def give(self, token):
        if token is None:
            with self.lock:
                self.own = 1
        elif self.shared is not None:
            self.shared.release()
        else:
            os.write(self.write_fd, token)


def unit_suites(repo):
    # Each unit fragment adds unit:target:testbench variable:run list variable to UNIT_SUITES, and its
    # test target runs exactly the entries of that list, so one run is the target with the list set to it.
    suites = {}
    for entry in make_variables(repo, ["UNIT_SUITES"])["UNIT_SUITES"].split():
        unit, target, testbench, runs = entry.split(":")
        suites[unit] = (target, testbench, runs)
    return suites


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


def plain_environment():
    # the caller's make flags (jobserver, dry run) are not passed on
    return {name: value for name, value in os.environ.items() if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}


def make_variables(repo, names):
    command = ["make", "-s", "--no-print-directory", "-C", repo, "--eval", "print-%: ; @echo '$($*)'"]
    output = subprocess.run(command + ["print-" + name for name in names], capture_output=True,
                            text=True, check=True, env=plain_environment()).stdout.split("\n")
    return dict(zip(names, output))


def link_seconds(repo):
    # clean wall-clock seconds of each link run from the last make link-seconds, for its order and limit
    seconds = {}
    path = os.path.join(repo, "dv/tb/test_seconds.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#")[0].split()
                if len(fields) >= 2:
                    seconds[fields[0].replace("@", ":")] = float(fields[1])
    return seconds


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
    values = make_variables(repo, [lists])
    return [(entry, {lists: entry}) for entry in values[lists].split()]


def known_issues(repo):
    # link runs listed as known failures fail on the clean tree, so they can kill nothing
    names = set()
    path = os.path.join(repo, "dv/tb/known_issues.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if fields and not fields[0].startswith("#"):
                    names.add(fields[0])
    return names


def recorded_first(row, plan):
    # the suite and run that killed the row when it was recorded go first, the rest keep their order
    fields = row["test"].split()
    if len(fields) < 2:
        return plan
    ordered = []
    for suite, runs in plan:
        if suite[0] == fields[0]:
            runs = [run for run in runs if run[0] == fields[1]] + [run for run in runs if run[0] != fields[1]]
            ordered.insert(0, (suite, runs))
        else:
            ordered.append((suite, runs))
    return ordered


running = set()  # timeout processes of the builds and runs in progress
running_lock = threading.Lock()


def stop_running(signal_number, frame):
    # timeout runs each command in a process group of its own and passes the signal on to it
    with running_lock:
        for process in running:
            process.send_signal(signal.SIGTERM)
    sys.exit(128 + signal_number)


def timed(command, cwd, limit, log):
    start = time.time()
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(["timeout", "-k", "10", str(limit)] + command, cwd=cwd, stdout=handle,
                                   stderr=subprocess.STDOUT, env=plain_environment())
        with running_lock:
            running.add(process)
        code = process.wait()
        with running_lock:
            running.discard(process)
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
        # The line is found by its text, nearest to the recorded number, so edits above it do no
        # harm. Spaces are ignored, because the formatter realigns declarations.
        bare = "".join(row["old"].split())
        hits = [index for index, line in enumerate(lines) if "".join(line.split()) == bare]
        if not hits:
            return None
        index = min(hits, key=lambda hit: abs(hit + 1 - int(row["line"])))
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
        return index + 1

    def make(self, arguments, limit, log=None):
        # Each row compiles with one job and holds one slot, so the rows never take more slots
        # than --jobs. The jobserver is kept from the sub-make for that reason.
        command = ["make", "--no-print-directory", f"VERILATOR={self.verilator}", "JOBS=1"] + arguments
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


def with_slot(slots, function, *arguments):
    token = slots.take()
    try:
        return function(*arguments)
    finally:
        slots.give(token)


def baseline(base, verilator, suites, jobs, slots):
    # runs of the clean tree that pass, per unit suite; a run that fails here can kill nothing
    copies = {suite[0]: Copy("clean-" + suite[0], base, verilator) for suite in suites}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        builds = dict(zip([suite[0] for suite in suites],
                          pool.map(lambda suite: with_slot(slots, copies[suite[0]].build, suite), suites)))
        work = [(suite, entry) for suite in suites if builds[suite[0]][0] == 0
                for entry in entries(copies[suite[0]].repo, suite)]
        outcomes = list(pool.map(lambda item: with_slot(slots, copies[item[0][0]].run, *item), work))
    usable = {}
    for suite in suites:
        runs = [(entry, outcome) for (owner, entry), outcome in zip(work, outcomes) if owner == suite]
        # a run keeps its clean time, fastest first
        passing = sorted([(entry[0], entry[1], seconds) for entry, (verdict, seconds) in runs if verdict == "pass"],
                         key=lambda item: item[2])
        failing = [f"{entry[0]} ({verdict})" for entry, (verdict, _) in runs if verdict != "pass"]
        usable[suite[0]] = passing
        code, seconds, _ = builds[suite[0]]
        say(f"clean tree: {suite[0]} built in {seconds:.0f} s, {len(passing)} of {len(runs)} runs pass"
            + (f", not used: {' '.join(failing)}" if failing else "") + ("" if code == 0 else ", build failed"))
    return usable


class CleanLink:
    # Link runs are not all run on the clean tree up front, because together they take close to an
    # hour. A link run that fails under a fault is run once on the clean tree, and counts as a kill
    # only if it passes there.
    def __init__(self, base, verilator):
        self.base = base
        self.verilator = verilator
        self.lock = threading.Lock()
        self.copy = None
        self.verdicts = {}

    def passes(self, entry, limit):
        with self.lock:
            if self.copy is None:
                self.copy = Copy("clean-test-link", self.base, self.verilator)
                if self.copy.build(LINK)[0] != 0:
                    say("clean tree: test-link does not build")
            if self.copy.built[LINK[0]][0] != 0:
                return False
            if entry[0] not in self.verdicts:
                verdict, seconds = self.copy.run(LINK, entry, limit)
                self.verdicts[entry[0]] = verdict == "pass"
                say(f"clean tree: test-link {entry[0]} {verdict} in {seconds:.0f} s")
            return self.verdicts[entry[0]]


def try_row(row, base, verilator, plan, clean_link):
    # plan: list of (suite, runs); stops at the first run that fails and, for a link run, passes clean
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
            if outcome == "fail" and (suite != LINK or clean_link is None or clean_link.passes(entry, limit)):
                return "killed", f"{suite[0]} {entry[0]}"
            if outcome == "timeout":
                timeouts.append(f"{suite[0]} {entry[0]}")
        tried.append(suite[0] if suite[0] != "test-link" else f"test-link ({len(runs)} runs)")
    if timeouts:
        return "timeout", ", ".join(timeouts)
    return "survived", ", ".join(tried)


def prove(row, base, verilator):
    # An equivalent row names its eqy script, which reads the clean RTL under gold/ and the
    # copy with the fault under repo/.
    copy = Copy(row["id"], base, verilator)
    if not copy.apply(row):
        return "line gone"
    script = row["test"].split()[1]
    os.symlink(os.path.abspath(base), os.path.join(copy.root, "gold"))
    shutil.copy(os.path.join(base, script), os.path.join(copy.root, "proof.eqy"))
    code, seconds = timed(["eqy", "-j", "1", "-f", "proof.eqy"], copy.root, PROOF_LIMIT, copy.log)
    if code == 0:
        return "equivalent"
    return "timeout" if code in (124, 137) else "not proved"


def link_plan(repo, budget):
    # link runs that are not known failures, fastest first by their clean seconds, up to budget seconds
    known = known_issues(repo)
    seconds = link_seconds(repo)
    runs = [entry + (seconds.get(entry[0], LINK_LIMIT / 4),) for entry in entries(repo, LINK)
            if entry[0].split(":")[0] not in known and entry[0].replace(":", "@") not in known]
    runs.sort(key=lambda run: run[2])
    chosen, total = [], 0
    for run in runs:
        total += run[2]
        if budget is not None and total > budget:
            break
        chosen.append(run)
    return chosen


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", help="only rows of these units")
    parser.add_argument("--rows", help="only these rows")
    parser.add_argument("--ci", action="store_true",
                        help="rows recorded as killed, each against its recorded run first, with no clean runs")
    parser.add_argument("--record", action="store_true", help="write the results into the table")
    parser.add_argument("--fresh", action="store_true",
                        help="ignore the recorded run, so the unit's own runs go first")
    parser.add_argument("--rev", default="HEAD", help="revision whose RTL and tests are copied")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--no-reuse", action="store_true",
                        help="build every copy in full at -O0 instead of reusing the objects of this tree")
    options = parser.parse_args()
    signal.signal(signal.SIGTERM, stop_running)
    signal.signal(signal.SIGINT, stop_running)

    header, rows = read_table()
    selected = rows
    if options.units:
        selected = [row for row in selected if row["unit"] in options.units.replace(",", " ").split()]
    if options.rows:
        selected = [row for row in selected if row["id"] in options.rows.replace(",", " ").split()]

    global WORK
    if options.ci:
        WORK = os.path.join(WORK, "ci")
    os.makedirs(WORK, exist_ok=True)
    base = os.path.join(WORK, "base")
    shutil.rmtree(base, ignore_errors=True)
    os.makedirs(base)
    subprocess.run(f"git archive {options.rev} | tar -x -C {base}", shell=True, check=True)
    verilator = os.path.abspath("dv/mutants/verilate.py")
    # Copies reuse the objects of this tree's own testbench builds (make mutants builds them first).
    if options.no_reuse:
        os.environ.pop("MUTANT_CLEAN_ROOT", None)
    else:
        os.environ["MUTANT_CLEAN_ROOT"] = os.getcwd()

    suites = unit_suites(base)
    slots = Slots(options.jobs)
    plans = {}
    clean_link = None
    if options.ci:
        # The unit tests and test-link of the same CI run show that these runs pass on the clean tree,
        # so no clean runs are made here.
        usable = {suite[0]: [entry + (RUN_LIMIT / 4,) for entry in entries(base, suite)]
                  for suite in suites.values()}
    else:
        usable = baseline(base, verilator, sorted({suites[row["unit"]] for row in selected
                                                    if row["unit"] in suites and row["result"] != "equivalent"}),
                          options.jobs, slots)
        clean_link = CleanLink(base, verilator)
    seconds = link_seconds(base)
    for row in selected:
        # the unit's own runs, then the fastest link runs (all of them for a unit without its own test)
        plan = []
        if row["unit"] in suites and suites[row["unit"]][0] in usable:
            suite = suites[row["unit"]]
            plan.append((suite, usable[suite[0]]))
        link = link_plan(base, LINK_BUDGET if plan else None)
        recorded = row["test"].split()[1] if row["test"].startswith(LINK[0] + " ") else None
        if recorded and recorded not in [run[0] for run in link]:
            link += [run + (seconds.get(run[0], LINK_LIMIT / 4),) for run in entries(base, LINK) if run[0] == recorded]
        plan.append((LINK, link))
        plans[row["id"]] = plan if options.fresh else recorded_first(row, plan)

    def work(row):
        token = slots.take()
        try:
            return attempt(row)
        finally:
            slots.give(token)

    def attempt(row):
        start = time.time()
        recorded = row["result"]
        if options.ci and recorded != "killed":
            # A proved or waived row has no run that kills it. CI checks only that its line is still
            # there, and make mutants runs the rest. Any other row fails here.
            found = Copy(row["id"], base, verilator).apply(row)
            verdict = "PASS" if found and recorded in PROVED else "FAIL"
            note = "" if found else ": line gone"
            note = note if recorded in PROVED else ": neither killed, proved nor waived"
            say(f"{verdict} {row['id']} {row['unit']} {row['file']}:{row['line']} {recorded or 'no result'}"
                + (f" ({row['test']})" if row["test"] else "") + note)
            return row, recorded, row["test"], verdict
        if recorded == "equivalent":
            result, test = prove(row, base, verilator), row["test"]
        elif not any(runs for _, runs in plans[row["id"]]):
            result, test = "no usable test", ""
        else:
            result, test = try_row(row, base, verilator, plans[row["id"]], clean_link)
        if not recorded:
            verdict = "FAIL"
            note = "no recorded result"
        elif recorded == "killed" and result != "killed":
            verdict = "FAIL"
            note = f"recorded killed by {row['test']}"
        elif recorded == "equivalent" and result != "equivalent":
            verdict = "FAIL"
            note = f"{row['test']} does not prove it"
        elif recorded in PROVED and result == "killed":
            verdict = "FAIL"
            note = f"recorded {recorded}, update the table"
        elif result != "killed" and not (recorded == "waived" and result == "survived") and result != "equivalent":
            # a survivor needs a new test, a proof or a waiver, and a timeout or build error is no result
            verdict = "FAIL"
            note = "neither killed, proved nor waived"
        else:
            verdict = "PASS"
            note = ""
            if result == "killed" and (recorded != "killed" or test != row["test"]):
                note = "now killed by another run, update the table"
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
            # a proof or waiver stays unless a run now kills the row
            if row["result"] in PROVED and result != "killed":
                continue
            row["result"] = result
            row["test"] = test or row["test"]
        write_table(header, rows)
    passed = sum(1 for outcome in outcomes if outcome[3] == "PASS")
    counts = collections.Counter(outcome[1] for outcome in outcomes)
    print(f"{passed} passed, {len(outcomes) - passed} failed; "
          + ", ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    return 0 if passed == len(outcomes) else 1


if __name__ == "__main__":
    sys.exit(main())
