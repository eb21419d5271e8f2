#!/usr/bin/env python3
"""Apply each row of mutants.tsv to a copy of the repository and run its catching test.

Rows of the units listed in units.txt are run. A mutant is killed when its test fails (a
failing assertion, a mismatch or the testbench watchdog). A build error, a simulator crash,
a time-out or a line that no longer holds the old text is not a kill and fails the run, as
does a survivor without a waiver reason. Copies live in build/mutants/<id>/.

TEST_JOBS rows run at once (default 2). Rows start longest first, so a slow testbench build does
not finish last: by the durations of the last run kept in build/mutants/durations.json, else by
the last build time of the testbench that runs the row's test. A row whose testbench took
HEAVY_SECONDS (default 300) or more to build is heavy: at most a quarter of the rows that run at
once are heavy, and each compiles with HEAVY_COMPILE_JOBS (default 3) jobs.

A row whose waiver reads "proved equivalent by eqy: <config>" runs that eqy configuration on the
mutated copy instead of its test, with gold/ linked to the repository and gate/ to the copy. The
row passes only when eqy proves the two equivalent within PROOF_SECONDS (default 600).
"""

import argparse
import json
import os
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


def apply(row, copy):
    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return "file is gone"
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line is gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return ""


DURATIONS = os.path.join(ROOT, "build", "mutants", "durations.json")


def read_durations():
    if os.path.exists(DURATIONS):
        with open(DURATIONS) as handle:
            return json.load(handle)
    return {}


def build_seconds():
    """Build time of the testbench that runs each test, from the last build in build/."""
    seconds = {}
    for bench in run_tests.benches(ROOT, os.path.join(ROOT, "build")):
        path = os.path.join(bench[4], "build-seconds.txt")
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            value = float(handle.read().strip() or 0)
        tests = run_tests.read_tests(os.path.join(ROOT, bench[3]))
        if bench[0] == "top":
            tests += run_tests.read_tests(os.path.join(ROOT, run_tests.PERF_TESTS))
        for test in tests:
            seconds[test[0]] = value
    return seconds


def run_row(row, compile_jobs):
    start = time.time()
    outcome = run_copy(row, compile_jobs)
    return outcome + (time.time() - start,)


def run_rows(order, jobs, heavy):
    """Run the rows in order on jobs workers, with at most a quarter of them on heavy rows.

    Eight copies of the largest testbenches compiling at once ran out of memory, and each took
    more than half an hour on one compile job, so heavy rows are few and compile in parallel.
    """
    heavy_limit = max(1, jobs // 4)
    heavy_jobs = int(os.environ.get("HEAVY_COMPILE_JOBS", "3"))
    pending = list(order)
    results = {}
    state = {"heavy": 0}
    ready = threading.Condition()

    def worker():
        while True:
            with ready:
                while True:
                    if not pending:
                        return
                    row = next((row for row in pending
                                if row["id"] not in heavy or state["heavy"] < heavy_limit), None)
                    if row:
                        break
                    ready.wait()
                pending.remove(row)
                is_heavy = row["id"] in heavy
                if is_heavy:
                    state["heavy"] += 1
            outcome = run_row(row, heavy_jobs if is_heavy else 1)
            with ready:
                results[row["id"]] = outcome
                if is_heavy:
                    state["heavy"] -= 1
                ready.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return results


def proof_config(row):
    if row["waiver"].startswith(PROOF_PREFIX):
        return row["waiver"][len(PROOF_PREFIX):].split()[0]
    return ""


def run_proof(copy, config):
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


def run_copy(row, compile_jobs):
    copy = os.path.join(ROOT, "build", "mutants", row["id"])
    if os.path.exists(copy):
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=lambda _, names: [n for n in names if n in SKIP])
    problem = apply(row, copy)
    if problem:
        return "error", problem
    config = proof_config(row)
    if config:
        return run_proof(copy, config)
    results = os.path.join(copy, "build", "results.json")
    # the copies share the compiler cache of the repository; they build without coverage, whose
    # larger compiles do not fit eight copies into the machine's memory
    env = dict(os.environ, TEST_JOBS=str(compile_jobs))
    env.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    with open(os.path.join(copy, "build-run.log"), "w") as log:
        subprocess.run([sys.executable, os.path.join(copy, "dv", "run_tests.py"), "--root", copy,
                        "--test", row["test"], "--results", results],
                       cwd=copy, stdout=log, stderr=subprocess.STDOUT, env=env)
    if not os.path.exists(results):
        return "error", "runner gave no result"
    with open(results) as handle:
        status = json.load(handle).get(row["test"], "missing")
    if status == "fail":
        return "killed", ""
    if status == "pass":
        return "survived", ""
    return "error", status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--units", default=os.path.join(HERE, "units.txt"))
    parser.add_argument("--id", action="append", default=[], help="run only these rows")
    args = parser.parse_args()

    units = read_units(args.units)
    rows = [row for row in read_table(args.table) if row["unit"] in units]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    jobs = int(os.environ.get("TEST_JOBS", "2"))
    durations = read_durations()
    builds = build_seconds()
    order = sorted(rows, key=lambda row: -durations.get(row["id"], builds.get(row["test"], 0.0)))
    heavy_seconds = float(os.environ.get("HEAVY_SECONDS", "300"))
    heavy = {row["id"] for row in rows if builds.get(row["test"], 0.0) >= heavy_seconds}
    results = run_rows(order, jobs, heavy)
    outcomes = [results[row["id"]] for row in rows]
    durations.update({row["id"]: outcome[2] for row, outcome in zip(rows, outcomes)})
    os.makedirs(os.path.dirname(DURATIONS), exist_ok=True)
    with open(DURATIONS, "w") as handle:
        json.dump(durations, handle, indent=1)

    passed = failed = 0
    for row, (outcome, detail, _) in zip(rows, outcomes):
        if outcome in ("killed", "proved"):
            passed += 1
            verdict = "PASS"
        elif outcome == "survived" and row["waiver"]:
            passed += 1
            verdict = "PASS"
            detail = "waived: " + row["waiver"]
        else:
            failed += 1
            verdict = "FAIL"
        print("%-5s %-8s %-12s %-8s %s:%s %s %s" % (verdict, row["id"], row["unit"], outcome,
                                                row["file"], row["line"], row["test"], detail))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
