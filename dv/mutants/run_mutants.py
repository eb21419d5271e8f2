#!/usr/bin/env python3
"""Run the rows of mutants.tsv against their catching tests.

Rows of the units listed in units.txt are run. The rows whose tests belong to one testbench share
one copy of the repository, build/mutants/<bench>/, in which all of them are applied at once. Each
mutated line keeps its old and new text behind a select evaluated at run time, so that

    if (drop) begin
becomes
    if ((irz_mutant_pkg::selected == 4) ? (!(drop)) : (drop)) begin

The package irz_mutant_pkg, placed first in the copy's rtl/common.f, reads the plusarg +mutant=m004
and holds 0 without it. The testbench is built once in the copy, the tests named by its rows run
once with no mutant selected and must all pass (the sanity run), and then each row runs its own
test with its own plusarg. A line that cannot take a select (a declaration, a parameter, a generate
condition, or a change outside one expression of the line) is applied alone to a copy of its own,
build/mutants/<id>/.

A mutant is killed only when its test fails on an assertion, a mismatch or the testbench's cycle
watchdog. TEST_TIMEOUT (seconds, default 2400) is kept only as a guard against a hung simulator.
Reaching it, a crash, a simulator error, a build error, a failed sanity run and a line that no
longer holds the old text fail the row and are never kills, as does a survivor without a waiver.

A row whose waiver reads "proved equivalent by eqy: <config>" runs that eqy configuration on a
copy of its own instead of its test, with gold/ linked to the repository and gate/ to the copy.
The row passes only when eqy proves the two equivalent within PROOF_SECONDS (default 600).

TEST_JOBS (default 2) is the number of cores in use. A build holds one of them, or two when
TEST_JOBS is 4 or more and the testbench took HEAVY_SECONDS (default 300) or more to build in the
last run. A test run or a proof holds one. Builds start longest first, by the times kept in
build/mutants/durations.json, else by the last build time of the testbench in make test, else by
the size of its sources. A build may take BUILD_TIMEOUT seconds (default 5400 here).
"""

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.dirname(HERE))
import run_tests  # noqa: E402

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]
SKIP = {"build", ".git", ".venv", "__pycache__"}
PROOF_PREFIX = "proved equivalent by eqy: "
MUTANTS = os.path.join(ROOT, "build", "mutants")
DURATIONS = os.path.join(MUTANTS, "durations.json")
SELECT_PACKAGE = "rtl/common/irz_mutant_pkg.sv"
SELECT_SOURCE = """package irz_mutant_pkg;

  function automatic int unsigned read_select();
    int unsigned value;
    if (!$value$plusargs("mutant=m%d", value)) value = 0;
    return value;
  endfunction

  int unsigned selected = read_select();

endpackage
"""
# messages of the simulator itself, which are never a kill
SIMULATOR_ERRORS = re.compile(r"did not converge|didn't converge|Internal Error|"
                              r"Segmentation fault|bad_alloc")


def read_table(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle):
            line = line.rstrip("\n")
            if number == 0 or not line.strip():
                continue
            fields = line.split("\t")
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_units(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [line.split("#", 1)[0].strip() for line in handle
                if line.split("#", 1)[0].strip()]


def proof_config(row):
    if row["waiver"].startswith(PROOF_PREFIX):
        return row["waiver"][len(PROOF_PREFIX):].split()[0]
    return ""


# guarded lines

DECLARATION = re.compile(r"^(module|endmodule|input|output|inout|parameter|localparam|logic|wire|"
                         r"reg|bit|byte|int|integer|longint|shortint|typedef|import|package|"
                         r"function|task|genvar|for|generate|always\w*|initial|case\w*|unique|"
                         r"priority)\b|^[.#`)]")
STATEMENT = re.compile(r"^(?:assign\s+)?[A-Za-z_]\w*(?:\s*\[[^;]*?\]|\.\w+)*\s*(<=|=)(?!=)")
IF_LINE = re.compile(r"^(end\s+)?(else\s+)?if\b")
BLOCK_WORDS = re.compile(r"\b(always\w*|initial|final|function|endfunction|task|endtask|begin|end|"
                         r"fork|join\w*)\b")
STATEMENT_BEFORE = re.compile(r"(;|\bbegin|\bend|\bendcase|\belse|\bbegin\s*:\s*\w+)$")


def groups(text):
    """(open, close) index pairs of the parentheses of a line, or None when unbalanced."""
    pairs = []
    stack = []
    closers = {")": "(", "]": "[", "}": "{"}
    for index, char in enumerate(text):
        if char in "([{":
            stack.append((char, index))
        elif char in closers:
            if not stack or stack[-1][0] != closers[char]:
                return None
            opener, start = stack.pop()
            if char == ")":
                pairs.append((start, index, any(kind == "[" for kind, _ in stack)))
    return None if stack else pairs


def top_level(text, marks):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char in marks:
            return True
    return False


def is_expression(text):
    return groups(text) is not None and not top_level(text, ",;") and text.strip() != ""


def starts_statement(previous):
    previous = previous.split("//", 1)[0].strip()
    return (not previous or STATEMENT_BEFORE.search(previous) is not None or
            (previous.endswith(":") and "?" not in previous) or
            (previous.endswith(")") and re.match(r"^(end\s+)?(else\s+)?if\b", previous)))


def guarded(old, new, number, previous, procedural):
    """The line with old and new behind the select of row number, or None when it cannot be."""
    if DECLARATION.match(old) or re.search(r"begin\s*:", old) or old == new:
        return None
    # an if outside a procedure is a generate if, whose condition must stay constant
    if IF_LINE.match(old) and not procedural:
        return None
    pairs = groups(old)
    if pairs is None:
        return None
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old), len(new)) - prefix and
           old[len(old) - 1 - suffix] == new[len(new) - 1 - suffix]):
        suffix += 1
    end = len(old) - suffix

    # regions that may hold an expression, innermost first: parenthesized groups, then the right
    # side of a whole assignment statement
    regions = []
    for start, close, in_select in sorted(pairs, key=lambda pair: pair[1] - pair[0]):
        before = old[:start].rstrip()
        if in_select or before.endswith(("@", "#", "for")):
            continue
        if start + 1 <= prefix and close >= end:
            regions.append((start + 1, close))
    match = STATEMENT.match(old)
    if match and old.endswith(";") and starts_statement(previous):
        regions.append((match.end(), len(old) - 1))

    select = "irz_mutant_pkg::selected == %d" % number
    for start, close in regions:
        if not (start <= prefix and close >= end):
            continue
        old_part = old[start:close]
        new_part = new[start:len(new) - (len(old) - close)]
        if old[:start] != new[:start] or old[close:] != new[len(new) - (len(old) - close):]:
            continue
        if not is_expression(old_part) or not is_expression(new_part):
            continue
        space = old_part[:len(old_part) - len(old_part.lstrip())]
        return "%s%s(%s) ? (%s) : (%s)%s" % (old[:start], space, select, new_part.strip(),
                                             old_part.strip(), old[close:])
    return None


def line_problem(root, row):
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return "file is gone"
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index < 0 or index >= len(lines) or lines[index].strip() != row["old"]:
        return "line is gone"
    return ""


def previous_code(lines, index):
    for line in reversed(lines[:index]):
        text = line.split("//", 1)[0].strip()
        if text:
            return text
    return ""


def in_procedure(lines, index):
    """True when line index sits inside an always, initial, function or task body."""
    stack = []
    pending = False
    for raw in lines[:index]:
        text = raw.split("//", 1)[0].strip()
        for word in BLOCK_WORDS.findall(text):
            if word.startswith("always") or word in ("initial", "final"):
                pending = True
            elif word in ("function", "task"):
                stack.append(True)
            elif word in ("begin", "fork"):
                stack.append(pending or bool(stack and stack[-1]))
                pending = False
            elif stack:
                stack.pop()
        if pending and text.endswith(";"):
            pending = False
    return pending or bool(stack and stack[-1])


def guarded_text(row):
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    return guarded(row["old"], row["new"], int(row["id"][1:]), previous_code(lines, index),
                   in_procedure(lines, index))


def edit_lines(copy, path, changes):
    """Replace lines of one file of a copy, keeping each line's indentation."""
    full = os.path.join(copy, path)
    with open(full) as handle:
        lines = handle.readlines()
    for number, text in changes:
        line = lines[number - 1]
        lines[number - 1] = line[:len(line) - len(line.lstrip())] + text + "\n"
    with open(full, "w") as handle:
        handle.writelines(lines)


def make_copy(copy):
    if os.path.exists(copy):
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=lambda _, names: [n for n in names if n in SKIP])


def make_shared_copy(copy, rows):
    make_copy(copy)
    with open(os.path.join(copy, SELECT_PACKAGE), "w") as handle:
        handle.write(SELECT_SOURCE)
    common = os.path.join(copy, "rtl", "common.f")
    with open(common) as handle:
        listing = handle.read()
    with open(common, "w") as handle:
        handle.write(SELECT_PACKAGE + "\n" + listing)
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append((int(row["line"]), row["guarded"]))
    for path, changes in by_file.items():
        edit_lines(copy, path, changes)


# runs

def copy_env():
    # the copies share the compiler cache of the repository; a build on two busy cores can take
    # longer than the usual limit of run_tests.py, which here only guards against a hang
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    env.setdefault("BUILD_TIMEOUT", "5400")
    return env


def run_runner(copy, bench, tests, jobs, results):
    env = dict(copy_env(), TEST_JOBS=str(jobs))
    command = [sys.executable, os.path.join(copy, "dv", "run_tests.py"), "--root", copy,
               "--unit", bench, "--results", results]
    for test in tests:
        command += ["--test", test]
    with open(os.path.join(copy, "build-run.log"), "w") as log:
        subprocess.run(command, cwd=copy, stdout=log, stderr=subprocess.STDOUT, env=env)
    if not os.path.exists(results):
        return {}
    with open(results) as handle:
        return json.load(handle)


def verdict(status, log_path):
    """Outcome of one test run of a mutant."""
    if status == "pass":
        return "survived", ""
    if status == "fail":
        text = ""
        if log_path and os.path.exists(log_path):
            with open(log_path, errors="replace") as handle:
                text = handle.read()
        found = SIMULATOR_ERRORS.search(text)
        if found:
            return "error", "simulator error '%s' (%s)" % (found.group(0), log_path)
        return "killed", ""
    if status == "timeout":
        return "error", "wall-clock guard of %s s reached (%s)" % (
            os.environ.get("TEST_TIMEOUT", "2400"), log_path)
    return "error", "%s (%s)" % (status, log_path) if log_path else status


def run_shared(bench, rows, jobs):
    """Build one shared copy and run its sanity tests; returns (problem, copy, bench tuple)."""
    copy = os.path.join(MUTANTS, bench)
    make_shared_copy(copy, rows)
    tests = sorted({row["test"] for row in rows})
    results = run_runner(copy, bench, tests, jobs, os.path.join(copy, "build", "sanity.json"))
    found = [item for item in run_tests.benches(copy, os.path.join(copy, "build"))
             if item[0] == bench]
    if not results:
        return "sanity run gave no result (%s)" % os.path.join(copy, "build-run.log"), copy, None
    failing = ["%s %s" % (test, results.get(test, "missing")) for test in tests
               if results.get(test) != "pass"]
    if failing:
        log = os.path.join(found[0][4], "build.log") if found else copy
        if not any(result == "build_error" for result in results.values()):
            log = os.path.join(found[0][4], "logs") if found else copy
        return "sanity run failed: %s (%s)%s" % (", ".join(failing), log, first_error(log)), copy, None
    return "", copy, found[0]


def first_error(log):
    """The first error line of a build log, so that a report read without the log gives the cause."""
    if not os.path.isfile(log):
        return ""
    with open(log, errors="replace") as handle:
        for line in handle:
            if re.search(r"%Error|error:|No space left|Killed|Cannot allocate", line):
                return ": " + line.strip()[:200]
    return ""


def run_guarded(row, copy, bench):
    tests = run_tests.read_tests(os.path.join(copy, bench[3]))
    if bench[0] == "top":
        tests = run_tests.top_level_tests(copy, [row["test"]])
    plusargs = next((test[1] for test in tests if test[0] == row["test"]), None)
    if plusargs is None:
        return "error", "no test %s in %s" % (row["test"], bench[3])
    status, _, log_path = run_tests.run_test(copy, bench, (row["id"],
                                                           plusargs + ["+mutant=" + row["id"]]))
    return verdict(status, log_path)


def run_alone(row, bench, jobs):
    copy = os.path.join(MUTANTS, row["id"])
    make_copy(copy)
    edit_lines(copy, row["file"], [(int(row["line"]), row["new"])])
    results = run_runner(copy, bench, [row["test"]], jobs,
                         os.path.join(copy, "build", "results.json"))
    status = results.get(row["test"], "runner gave no result")
    found = [item for item in run_tests.benches(copy, os.path.join(copy, "build"))
             if item[0] == bench]
    if status == "build_error":
        return "error", "build error (%s)" % os.path.join(found[0][4], "build.log")
    log_path = os.path.join(found[0][4], "logs", row["test"] + ".log") if found else ""
    return verdict(status, log_path)


def run_proof(row, config):
    copy = os.path.join(MUTANTS, row["id"])
    make_copy(copy)
    edit_lines(copy, row["file"], [(int(row["line"]), row["new"])])
    work = os.path.join(copy, "build", "eqy")
    os.makedirs(work)
    os.symlink(ROOT, os.path.join(work, "gold"))
    os.symlink(copy, os.path.join(work, "gate"))
    seconds = int(os.environ.get("PROOF_SECONDS", "600"))
    with open(os.path.join(copy, "build-run.log"), "w") as log:
        try:
            # a new session, so that a time-out also stops the solvers that eqy started
            process = subprocess.Popen(["eqy", "-f", "-j", "1", "-d", "run",
                                        os.path.join(ROOT, config)],
                                       cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except OSError as error:
            return "error", "eqy did not start: %s" % error
        try:
            code = process.wait(timeout=seconds)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "error", "proof timed out after %d s" % seconds
    if code == 0 and os.path.exists(os.path.join(work, "run", "PASS")):
        return "proved", ""
    return "error", "eqy did not prove equivalence (%s)" % os.path.join(work, "run", "logfile.txt")


# scheduling

class Pool:
    """Tasks that each hold some of the cores; the longest waiting task that fits starts first."""

    def __init__(self, cores):
        self.cores = cores
        self.free = cores
        self.waiting = []
        self.running = 0
        self.lock = threading.Condition()

    def add(self, weight, length, action):
        with self.lock:
            self.waiting.append((min(weight, self.cores), length, action))
            self.waiting.sort(key=lambda task: -task[1])
            self.lock.notify_all()

    def worker(self):
        while True:
            with self.lock:
                while True:
                    task = next((task for task in self.waiting if task[0] <= self.free), None)
                    if task or (not self.waiting and not self.running):
                        break
                    self.lock.wait()
                if not task:
                    self.lock.notify_all()
                    return
                self.waiting.remove(task)
                self.free -= task[0]
                self.running += 1
            try:
                task[2]()
            finally:
                with self.lock:
                    self.free += task[0]
                    self.running -= 1
                    self.lock.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.worker) for _ in range(self.cores)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def read_durations():
    if os.path.exists(DURATIONS):
        with open(DURATIONS) as handle:
            return json.load(handle)
    return {}


def first_guess(bench):
    """Seconds that order the builds when no run has been timed: the last build of the testbench in
    make test, else a thousandth of the size of its sources in bytes."""
    path = os.path.join(bench[4], "build-seconds.txt")
    try:
        with open(path) as handle:
            return float(handle.read().strip())
    except (OSError, ValueError):
        pass
    files = []
    run_tests.expand_filelist(ROOT, "rtl/common.f", set(), files)
    run_tests.expand_filelist(ROOT, bench[2], set(), files)
    return sum(os.path.getsize(path) for path in files if os.path.isfile(path)) / 1000.0


def test_benches():
    benches = {}
    for bench in run_tests.benches(ROOT, os.path.join(ROOT, "build")):
        tests = run_tests.read_tests(os.path.join(ROOT, bench[3]))
        if bench[0] == "top":
            tests += run_tests.read_tests(os.path.join(ROOT, run_tests.PERF_TESTS))
        for test in tests:
            benches.setdefault(test[0], bench)
    return benches


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--units", default=os.path.join(HERE, "units.txt"))
    parser.add_argument("--id", action="append", default=[], help="run only these rows")
    parser.add_argument("--plan", action="store_true",
                        help="print how each row would run and the guarded lines, and stop")
    args = parser.parse_args()

    units = read_units(args.units)
    rows = [row for row in read_table(args.table) if row["unit"] in units]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    cores = max(1, int(os.environ.get("TEST_JOBS", "2")))
    heavy_seconds = float(os.environ.get("HEAVY_SECONDS", "300"))
    durations = read_durations()
    benches = test_benches()
    results = {}

    # sort every row into a shared build, a copy of its own or a proof
    shared = {}
    alone = []
    proofs = []
    taken = set()
    for row in rows:
        problem = line_problem(ROOT, row)
        bench = benches.get(row["test"])
        if problem:
            results[row["id"]] = ("error", problem)
        elif proof_config(row):
            proofs.append(row)
        elif not bench:
            results[row["id"]] = ("error", "no testbench runs test %s" % row["test"])
        else:
            row["bench"] = bench
            row["guarded"] = guarded_text(row)
            place = (row["file"], row["line"])
            if row["guarded"] and place not in taken:
                taken.add(place)
                shared.setdefault(bench[0], []).append(row)
            else:
                alone.append(row)
    if args.plan:
        for row in rows:
            if row["id"] in results:
                print("%s  %s" % (row["id"], results[row["id"]][1]))
            elif row in proofs:
                print("%s  proof %s" % (row["id"], proof_config(row)))
            elif row in alone:
                print("%s  own copy, bench %s" % (row["id"], row["bench"][0]))
            else:
                print("%s  bench %s: %s" % (row["id"], row["bench"][0], row["guarded"]))
        return 0

    os.makedirs(MUTANTS, exist_ok=True)
    pool = Pool(cores)
    timing = {}

    def build_jobs(bench):
        seconds = durations.get("build:" + bench[0], 0.0)
        heavy = bench[0] in run_tests.TOP_BENCHES or seconds >= heavy_seconds
        return min(2, cores) if heavy and cores >= 4 else 1

    def expected(key, bench=None):
        if key in durations:
            return durations[key]
        return first_guess(bench) if bench else 0.0

    def record(key, action):
        start = time.time()
        results[key] = action()
        timing[key] = time.time() - start

    def start_rows(name, members, jobs):
        start = time.time()
        problem, copy, built = run_shared(name, members, jobs)
        timing["build:" + name] = time.time() - start
        for row in members:
            if problem:
                results[row["id"]] = ("error", problem)
            else:
                pool.add(1, expected(row["id"]),
                         lambda row=row: record(row["id"], lambda: run_guarded(row, copy, built)))

    for name, members in shared.items():
        bench = members[0]["bench"]
        length = expected("build:" + name, bench) + sum(expected(row["id"]) for row in members)
        pool.add(build_jobs(bench), length,
                 lambda name=name, members=members, jobs=build_jobs(bench):
                 start_rows(name, members, jobs))
    for row in alone:
        jobs = build_jobs(row["bench"])
        pool.add(jobs, expected(row["id"], row["bench"]),
                 lambda row=row, jobs=jobs:
                 record(row["id"], lambda: run_alone(row, row["bench"][0], jobs)))
    proof_length = float(os.environ.get("PROOF_SECONDS", "600")) / 2
    for row in proofs:
        pool.add(1, durations.get(row["id"], proof_length),
                 lambda row=row: record(row["id"], lambda: run_proof(row, proof_config(row))))
    pool.run()

    durations.update(timing)
    with open(DURATIONS, "w") as handle:
        json.dump(durations, handle, indent=1, sort_keys=True)

    passed = failed = 0
    for row in rows:
        outcome, detail = results.get(row["id"], ("error", "not run"))
        if outcome in ("killed", "proved"):
            passed += 1
            verdict_text = "PASS"
        elif outcome == "survived" and row["waiver"]:
            passed += 1
            verdict_text = "PASS"
            detail = "waived: " + row["waiver"]
        else:
            failed += 1
            verdict_text = "FAIL"
        print("%-5s %-8s %-12s %-8s %s:%s %s %s" % (verdict_text, row["id"], row["unit"], outcome,
                                                row["file"], row["line"], row["test"], detail))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
