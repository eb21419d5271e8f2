#!/usr/bin/env python3
"""Build and run the unit and top-level testbenches.

Every dv/unit/<name>/ holds files.f and tests.txt, and its top module is <name>_tb. The
top-level testbench is dv/tb/files.f with top module irz_tb. A test line is '<name>
<plusargs...>'. A test passes when the simulation exits 0 and the last non-empty line of its
output, not counting Verilator's own '- ...' trailer lines, contains PASS. Tests named in
dv/tests/known_failing.txt are run and reported, and do not fail the run.

The top-level tests are the lines of dv/tests/top_tests.txt and dv/tests/perf_tests.txt. They
are split into three runs that never overlap:

  default    the unit testbenches, the model self-check and the top-level tests named in
             dv/tests/ci_tests.txt (make test)
  --regress  every other line of top_tests.txt, and the tests of dv/tests/top_small_tests.txt
             at irz_pkg::IrzTestCfg (+define+IRZ_TEST_CFG, bench top_small), with the plusargs
             of their top_tests.txt lines, under the names small_<name> (make regress)
  --perf     every other line of perf_tests.txt (make perf)

Every 'PERF' line printed by a test of perf_tests.txt is reported beside its requirement, in
whichever run the test is, and a figure below it fails the test; known failures do not excuse it.
A figure that carries an aim instead of a target is reported beside the aim and never fails.
With --test only the named tests run, from any testbench and list. Only the generated cases
that the selected tests read are written.

Environment: TEST_JOBS (parallel tests, default 2 or make's -j), TEST_TIMEOUT (seconds per
test, default 2400), BUILD_TIMEOUT (seconds per build, default 1800).
"""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

# code that runs once (constructors, coverage point tables) compiles without optimization; the
# coverage table of the top alone is two functions of about 40,000 calls each
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wall", "--x-initial", "unique", "--x-assign",
    "unique", "-Wno-fatal", "-j", "2", "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0"
]


GENERATED_CASES = "+case=build/cases/"
CASES_DIR = GENERATED_CASES


def jobs_from_env():
    if os.environ.get("TEST_JOBS"):
        return max(1, int(os.environ["TEST_JOBS"]))
    match = re.search(r"(?:^|\s)-j\s*(\d+)", os.environ.get("MAKEFLAGS", ""))
    return int(match.group(1)) if match else 2


def expand_filelist(root, path, seen, out):
    """Flatten a .f list (nested -f, +incdir+, +define+), dropping repeated files."""
    with open(os.path.join(root, path)) as handle:
        tokens = []
        for line in handle:
            line = re.split(r"//|#", line, maxsplit=1)[0]
            tokens += line.split()
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-f", "-F"):
            expand_filelist(root, tokens[index + 1], seen, out)
            index += 2
            continue
        if token.startswith("+incdir+"):
            for directory in token[len("+incdir+"):].split("+"):
                if directory:
                    out.append("+incdir+" + os.path.join(root, directory))
        elif token.startswith("+define+") or token.startswith("-"):
            out.append(token)
        else:
            full = os.path.normpath(os.path.join(root, token))
            if full not in seen:
                seen.add(full)
                out.append(full)
        index += 1
    return out


def read_tests(path):
    tests = []
    if not os.path.exists(path):
        return tests
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                fields = shlex.split(line)
                tests.append((fields[0], fields[1:]))
    return tests


def read_known_failing(root):
    known = {}
    path = os.path.join(root, "dv", "tests", "known_failing.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


TOP_TESTS = os.path.join("dv", "tests", "top_tests.txt")
PERF_TESTS = os.path.join("dv", "tests", "perf_tests.txt")
CI_TESTS = os.path.join("dv", "tests", "ci_tests.txt")
SMALL_TESTS = os.path.join("dv", "tests", "top_small_tests.txt")
TOP_BENCHES = ("top", "top_small")
SMALL_DEFINES = ["+define+IRZ_TEST_CFG"]


def benches(root, build_root, perf=False, small=False):
    """(bench name, top module, file list, tests file, build dir) for every testbench, and with
    small the top-level bench at the reduced configuration. With perf only the top level."""
    found = []
    unit_root = os.path.join(root, "dv", "unit")
    if os.path.isdir(unit_root) and not perf:
        for name in sorted(os.listdir(unit_root)):
            directory = os.path.join("dv", "unit", name)
            if os.path.isdir(os.path.join(root, directory)):
                found.append((name, name + "_tb", os.path.join(directory, "files.f"),
                              os.path.join(directory, "tests.txt"),
                              os.path.join(build_root, "unit-" + name)))
    top_tests = PERF_TESTS if perf else TOP_TESTS
    if os.path.exists(os.path.join(root, top_tests)):
        found.append(("top", "irz_tb", os.path.join("dv", "tb", "files.f"), top_tests,
                      os.path.join(build_root, "top")))
    if small and not perf and os.path.exists(os.path.join(root, SMALL_TESTS)):
        found.append(("top_small", "irz_tb", os.path.join("dv", "tb", "files.f"), SMALL_TESTS,
                      os.path.join(build_root, "top-small")))
    return found


def small_tests(root):
    """Tests named in top_small_tests.txt, with their top_tests.txt plusargs, as small_<name>."""
    lines = {test[0]: test[1] for test in read_tests(os.path.join(root, TOP_TESTS))}
    tests = []
    for name, _ in read_tests(os.path.join(root, SMALL_TESTS)):
        if name in lines:
            tests.append(("small_" + name, lines[name]))
        else:
            tests.append(("small_" + name, ["+missing_top_test=" + name]))
    return tests


def ci_names(root):
    return [name for name, _ in read_tests(os.path.join(root, CI_TESTS))]


def perf_names(root):
    return {name for name, _ in read_tests(os.path.join(root, PERF_TESTS))}


def top_level_tests(root, mode="test", named=()):
    """Top-level tests of a run (test, regress or perf), or with named every listed test of
    those names. A name of ci_tests.txt that no list holds is returned without plusargs, so
    that it is reported missing."""
    every = read_tests(os.path.join(root, TOP_TESTS))
    listed = {name for name, _ in every}
    every += [test for test in read_tests(os.path.join(root, PERF_TESTS)) if test[0] not in listed]
    if named:
        return [test for test in every if test[0] in named]
    ci = ci_names(root)
    if mode == "test":
        lines = dict(every)
        return [(name, lines[name]) if name in lines else (name, None) for name in ci]
    source = perf_names(root) if mode == "perf" else listed
    return [test for test in every if test[0] in source and test[0] not in ci]


def needed_cases(tests):
    """Names of the generated cases that these tests read."""
    names = []
    for _, plusargs in tests:
        for arg in plusargs or []:
            if arg.startswith(GENERATED_CASES):
                name = arg[len(GENERATED_CASES):].strip("/")
                if name not in names:
                    names.append(name)
    return names


def perf_fields(text):
    """key=value fields of a PERF line, after 'PERF <name>'."""
    fields = {}
    for word in text.split()[2:]:
        key, _, value = word.partition("=")
        if value:
            fields[key] = value
    return fields


def case_args(plusargs):
    """Point the generated cases at this run's own case folder."""
    return [CASES_DIR + arg[len(GENERATED_CASES):] if arg.startswith(GENERATED_CASES) else arg
            for arg in plusargs]


def perf_requirement(root, plusargs, name, fields):
    """Required ratio in percent: the line's own target, else the case script's perf_end."""
    if "target" in fields:
        return float(fields["target"].rstrip("%"))
    for arg in case_args(plusargs):
        if arg.startswith("+case="):
            script = os.path.join(root, arg[len("+case="):], "script.txt")
            if os.path.exists(script):
                with open(script) as handle:
                    for line in handle:
                        words = line.split()
                        if len(words) >= 4 and words[0] == "perf_end" and words[1] == name:
                            return float(words[-1])
    return None


def perf_report(root, test, log_path):
    """Print every PERF line of a test beside its requirement; True when all are met."""
    name, plusargs = test
    lines = []
    if log_path and os.path.exists(log_path):
        with open(log_path, errors="replace") as handle:
            lines = [line.strip() for line in handle if line.startswith("PERF ")]
    if not lines:
        print("MISS        %-40s no PERF line in %s" % (name, os.path.relpath(log_path, root)))
        return False
    met = True
    for line in lines:
        figure = line.split()[1]
        fields = perf_fields(line)
        if "rate" in fields:
            # a rate per cycle (perf_rate) is compared as it stands, and one without a target
            # is reported only
            rate = float(fields["rate"])
            others = " ".join("%s=%s" % (key, value) for key, value in fields.items()
                              if key not in ("rate", "target"))
            if "target" not in fields:
                print("INFO        %-40s %.3f per cycle (no requirement)  %s" % (figure, rate, others))
                continue
            required = float(fields["target"])
            verdict = "MET " if rate >= required else "MISS"
            met = met and rate >= required
            print("%s        %-40s %.3f per cycle (requirement >= %g)  %s" %
                  (verdict, figure, rate, required, others))
            continue
        if "aim" in fields and "target" not in fields and "ratio" in fields:
            # an aim is not a requirement, so a figure below it is reported and passes
            percent = 100.0 * float(fields["ratio"])
            aim = float(fields["aim"])
            others = " ".join("%s=%s" % (key, value) for key, value in fields.items()
                              if key not in ("ratio", "aim"))
            print("INFO        %-40s %.1f%% (aim >= %g%%, %s, no requirement)  %s" %
                  (figure, percent, aim, "met" if percent >= aim else "missed", others))
            continue
        required = perf_requirement(root, plusargs, figure, fields)
        others = " ".join("%s=%s" % (key, value) for key, value in fields.items()
                          if key not in ("ratio", "target"))
        if "ratio" not in fields or required is None:
            print("MISS        %-40s no ratio or requirement: %s" % (figure, line))
            met = False
            continue
        percent = 100.0 * float(fields["ratio"])
        verdict = "MET " if percent >= required else "MISS"
        met = met and percent >= required
        print("%s        %-40s %.1f%% (requirement >= %g%%)  %s" %
              (verdict, figure, percent, required, others))
    return met


def run_group(command, cwd, output, timeout):
    """Run a command in its own process group, so a time-out also stops its make and compilers."""
    with subprocess.Popen(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT,
                          start_new_session=True) as process:
        try:
            stdout, _ = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired as expired:
            os.killpg(process.pid, signal.SIGKILL)
            stdout, _ = process.communicate()
            expired.stdout = stdout
            raise expired
    return subprocess.CompletedProcess(command, process.returncode, stdout)


def relative_source(root, token):
    prefix = "+incdir+" if token.startswith("+incdir+") else ""
    path = token[len(prefix):]
    if os.path.isabs(path) and path.startswith(root + os.sep):
        return prefix + os.path.relpath(path, root)
    return token


def use_compiler_cache(root):
    """Let Verilator's makefiles compile through ccache, shared by every build and mutant copy."""
    if not shutil.which("ccache"):
        return
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", os.path.join(root, "build", "ccache"))
    os.environ.setdefault("CCACHE_MAXSIZE", "20G")
    os.environ["CCACHE_BASEDIR"] = root
    os.environ["CCACHE_NOHASHDIR"] = "1"


COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


def build(root, bench, coverage=False, make_jobs=2):
    name, top, filelist, _, build_dir = bench
    os.makedirs(build_dir, exist_ok=True)
    log_path = os.path.join(build_dir, "build.log")
    for needed in (filelist, "rtl/common.f"):
        if not os.path.exists(os.path.join(root, needed)):
            with open(log_path, "w") as log:
                log.write("missing %s\n" % needed)
            return False
    files = []
    seen = set()
    expand_filelist(root, "rtl/common.f", seen, files)
    expand_filelist(root, filelist, seen, files)
    # sources are named relative to the root, so that the generated C++ of a mutant copy matches
    # the original's and the compiler cache hits
    files = [relative_source(root, token) for token in files]
    waivers = [
        path for path in ("rtl/lint/verilator.vlt", "dv/lint/tb.vlt")
        if os.path.exists(os.path.join(root, path))
    ]
    # the top verilates the block unit once for its four instances (hier_block in its source)
    hierarchical = ["--hierarchical"] if name in TOP_BENCHES else []
    # the reduced top is built without coverage, which it does not report
    coverage = coverage and name != "top_small"
    flags = VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else [])
    if name == "top_small":
        flags = flags + SMALL_DEFINES
    # smaller C++ functions cut the compile time of a unit bench by about a fifth, at the same
    # simulation speed; the top keeps Verilator's default split
    if name not in TOP_BENCHES:
        flags = flags + ["--output-split-cfuncs", "1000"]
    flags[flags.index("-j") + 1] = str(make_jobs)
    command = (["verilator"] + flags + hierarchical +
               ["--top-module", top, "-Mdir", build_dir, "-o", "V" + top] + waivers + files)
    stamp_path = os.path.join(build_dir, "build-stamp.txt")
    stamp = build_stamp(root, command)
    binary = os.path.join(build_dir, "V" + top)
    if os.path.exists(binary) and os.path.exists(stamp_path):
        with open(stamp_path) as handle:
            if handle.read().strip() == stamp:
                with open(log_path, "a") as log:
                    log.write("up to date, build skipped\n")
                return True
    if os.path.exists(stamp_path):
        os.remove(stamp_path)
    timeout = int(os.environ.get("BUILD_TIMEOUT", "1800"))
    start = time.time()
    # Verilator's hierarchical build sometimes links the top before the block unit's library is
    # complete, so a failed hierarchical build is run once more from an empty folder
    attempts = 2 if hierarchical else 1
    with open(log_path, "w") as log:
        for attempt in range(attempts):
            if attempt:
                log.write("build failed, building again from an empty folder\n")
                for entry in os.listdir(build_dir):
                    if entry != "build.log":
                        path = os.path.join(build_dir, entry)
                        if os.path.isdir(path):
                            shutil.rmtree(path)
                        else:
                            os.remove(path)
            log.write(" ".join(shlex.quote(part) for part in command) + "\n")
            log.flush()
            try:
                result = run_group(command, root, log, timeout)
            except subprocess.TimeoutExpired:
                log.write("build timed out after %d s\n" % timeout)
                return False
            if result.returncode == 0:
                break
    # the mutant runner starts the rows of slow builds first
    with open(os.path.join(build_dir, "build-seconds.txt"), "w") as handle:
        handle.write("%.0f\n" % (time.time() - start))
    if result.returncode == 0:
        with open(stamp_path, "w") as handle:
            handle.write(stamp + "\n")
    return result.returncode == 0


def build_stamp(root, command):
    """Digest of a build command, the Verilator version and every file in the folders of its
    sources and include paths, so that an unchanged build is not run again."""
    words = list(command)
    # the number of compile jobs does not change what is built
    words[words.index("-j") + 1] = ""
    digest = hashlib.sha1(" ".join(words).encode())
    version = subprocess.run(["verilator", "--version"], stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT)
    digest.update(version.stdout)
    folders = set()
    for token in command:
        if token.startswith("+incdir+"):
            folders.add(os.path.join(root, token[len("+incdir+"):]))
        elif not token.startswith(("-", "+")) and os.path.isfile(os.path.join(root, token)):
            folders.add(os.path.dirname(os.path.join(root, token)))
    for folder in sorted(folders):
        for entry in sorted(os.listdir(folder)):
            path = os.path.join(folder, entry)
            if os.path.isfile(path):
                digest.update(entry.encode())
                with open(path, "rb") as handle:
                    digest.update(handle.read())
    return digest.hexdigest()


def last_line(text):
    for line in reversed(text.splitlines()):
        if line.strip() and not line.startswith("- "):
            return line
    return ""


def run_test(root, bench, test, coverage=False):
    bench_name, top, _, _, build_dir = bench
    name, plusargs = test
    if plusargs is None:
        return "missing", 0.0, ""
    coverage = coverage and bench_name != "top_small"
    plusargs = case_args(plusargs)
    if coverage:
        coverage_dir = os.path.join(os.path.abspath(build_dir), "coverage")
        os.makedirs(coverage_dir, exist_ok=True)
        # a test that stops early writes no file, so the one of an earlier run must not stay
        coverage_file = os.path.join(coverage_dir, name + ".dat")
        if os.path.exists(coverage_file):
            os.remove(coverage_file)
        plusargs = plusargs + ["+verilator+coverage+file+" + coverage_file]
    seed = "1"
    for arg in plusargs:
        if arg.startswith("+seed="):
            seed = arg[len("+seed="):]
    command = [os.path.join(os.path.abspath(build_dir), "V" + top),
               "+verilator+rand+reset+2", "+verilator+seed+" + seed] + plusargs
    log_dir = os.path.join(build_dir, "logs")
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, name + ".log")
    timeout = int(os.environ.get("TEST_TIMEOUT", "2400"))
    start = time.time()
    try:
        result = run_group(command, root, subprocess.PIPE, timeout)
        output = result.stdout.decode(errors="replace")
        if result.returncode < 0:
            status = "crash"
        elif result.returncode == 0 and "PASS" in last_line(output):
            status = "pass"
        else:
            status = "fail"
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace")
        output += "\ntimed out after %d s\n" % timeout
        status = "timeout"
    with open(log_path, "w") as log:
        log.write(" ".join(shlex.quote(part) for part in command) + "\n" + output)
    return status, time.time() - start, log_path


def run_python(root, build_root, name, script):
    """Run a model script with the interpreter that runs this file."""
    log_dir = os.path.join(build_root, "model-logs")
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, name + ".log")
    command = [sys.executable] + script
    start = time.time()
    try:
        result = subprocess.run(command, cwd=root, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=1800)
        output = result.stdout.decode(errors="replace")
        ok = result.returncode == 0
        if name == "model_self_check":
            ok = ok and "PASS" in last_line(output)
        status = "pass" if ok else "fail"
    except subprocess.TimeoutExpired:
        output = "timed out\n"
        status = "timeout"
    with open(log_path, "w") as log:
        log.write(" ".join(shlex.quote(part) for part in command) + "\n" + output)
    return status, time.time() - start, log_path


def build_order(selected):
    """Longest builds first, by the last build time, with the top-level bench ahead of all."""
    def seconds(item):
        bench = item[0]
        if bench[0] == "top":
            return float("inf")
        if bench[0] == "top_small":
            return float("1e9")
        path = os.path.join(bench[4], "build-seconds.txt")
        try:
            with open(path) as handle:
                return float(handle.read().strip() or 0)
        except (OSError, ValueError):
            return 0.0
    return sorted(selected, key=seconds, reverse=True)


DURATIONS = "durations.json"


def read_durations(bench):
    try:
        with open(os.path.join(bench[4], DURATIONS)) as handle:
            return json.load(handle)
    except (OSError, ValueError):
        return {}


def start_order(bench, tests, long_tests):
    """Longest tests first, by their last run time, so that no long test ends alone. A test
    without a time starts first when it is a performance case, else in list order."""
    seconds = read_durations(bench)
    return sorted(tests, key=lambda test: -seconds.get(test[0], 1e9 if test[0] in long_tests
                                                       else 0.0))


def run_all(root, build_root, selected, model_tests, results, jobs, coverage, long_tests=()):
    """Run the model scripts and the builds side by side. The tests of a bench start as soon as
    its build is done, and the top-level tests also wait for the generated cases."""
    # the top build is on the critical path and ends last, so it may use every core
    top_jobs = max(2, jobs)
    gate = {"cases": not any(name == "model_gen_cases" for name, _ in model_tests),
            "cases_ok": True, "held": []}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = {}
        for name, script in model_tests:
            pending[pool.submit(run_python, root, build_root, name, script)] = ("model", name)
        for bench, tests in build_order(selected):
            if not tests:
                results[bench[0] + ":(none)"] = ("missing", 0.0, bench[3])
                print("FAIL        %-40s no tests in %s" % (bench[0], bench[3]))
                continue
            # a mutant copy runs with one job, so its build compiles one file at a time and eight
            # copies side by side stay within the machine's memory
            make_jobs = top_jobs if bench[0] in TOP_BENCHES else min(2, jobs)
            pending[pool.submit(build, root, bench, coverage, make_jobs)] = ("build", bench,
                                                                           tests)

        def start_tests(bench, tests):
            for test in start_order(bench, tests, long_tests):
                pending[pool.submit(run_test, root, bench, test, coverage)] = ("test", test[0])

        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind = pending.pop(future)
                if kind[0] == "model":
                    results[kind[1]] = future.result()
                    if kind[1] == "model_gen_cases":
                        gate["cases"] = True
                        gate["cases_ok"] = results[kind[1]][0] == "pass"
                        for bench, tests in gate["held"]:
                            if gate["cases_ok"]:
                                start_tests(bench, tests)
                            else:
                                for test in tests:
                                    results[test[0]] = ("no_cases", 0.0, "")
                        gate["held"] = []
                elif kind[0] == "build":
                    bench, tests = kind[1], kind[2]
                    if not future.result():
                        for test in tests:
                            results[test[0]] = ("build_error", 0.0,
                                                os.path.join(bench[4], "build.log"))
                    elif bench[0] in TOP_BENCHES and not gate["cases"]:
                        gate["held"].append((bench, tests))
                    elif bench[0] in TOP_BENCHES and not gate["cases_ok"]:
                        for test in tests:
                            results[test[0]] = ("no_cases", 0.0, "")
                    else:
                        start_tests(bench, tests)
                else:
                    results[kind[1]] = future.result()


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--unit", help="run only dv/unit/UNIT (or 'top', 'top_small', 'model')")
    parser.add_argument("--test", action="append", default=[],
                        help="run only the named test (repeatable)")
    parser.add_argument("--root", default=".", help="repository root (default .)")
    parser.add_argument("--build-root", help="build folder (default ROOT/build)")
    parser.add_argument("--results", help="write per-test results as JSON")
    mode = parser.add_mutually_exclusive_group()
    mode.add_argument("--regress", action="store_true",
                      help="run the top-level tests outside dv/tests/ci_tests.txt and top_small")
    mode.add_argument("--perf", action="store_true",
                      help="run the performance cases outside dv/tests/ci_tests.txt")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage and keep a coverage file per "
                             "test in <build dir>/coverage")
    parser.add_argument("--list-files", nargs="+", metavar="LIST",
                        help="print the flattened source files of these .f lists and exit")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    if args.list_files:
        files = []
        seen = set()
        for filelist in args.list_files:
            expand_filelist(root, filelist, seen, files)
        print(" ".join(files))
        return 0
    build_root = os.path.abspath(args.build_root or os.path.join(root, "build"))
    # generated cases live in the build folder of the run, so runs in other folders never share
    global CASES_DIR
    build_rel = os.path.relpath(build_root, root)
    CASES_DIR = "+case=" + os.path.join(build_rel, "cases") + "/"
    use_compiler_cache(root)
    run_mode = "regress" if args.regress else "perf" if args.perf else "test"
    known = {} if args.perf else read_known_failing(root)
    small = bool(args.test) or args.regress or args.unit == "top_small"
    selected = []
    for bench in benches(root, build_root, small=small):
        if args.unit and bench[0] != args.unit:
            continue
        if not args.unit and not args.test and run_mode != "test" and bench[0] not in TOP_BENCHES:
            continue
        if bench[0] == "top":
            tests = top_level_tests(root, run_mode, args.test)
        elif bench[0] == "top_small":
            tests = small_tests(root)
        else:
            tests = read_tests(os.path.join(root, bench[3]))
        if args.test:
            tests = [test for test in tests if test[0] in args.test]
        if args.unit or tests or (bench[0] == "top" and not args.test):
            selected.append((bench, tests))
    if args.unit and not selected and args.unit != "model":
        print("no testbench named %s" % args.unit)
        print("0 passed, 1 failed")
        return 1
    missing = set(args.test) - {t[0] for _, tests in selected for t in tests}

    results = {}
    model_tests = []
    if not args.test and run_mode == "test" and args.unit in (None, "model"):
        model_tests.append(("model_self_check",
                            ["dv/model/check_model.py", os.path.join(build_rel, "model", "cases")]))
    long_tests = perf_names(root)
    top_tests = [test for bench, tests in selected if bench[0] in TOP_BENCHES for test in tests]
    cases = needed_cases(top_tests)
    if cases:
        model_tests.append(("model_gen_cases",
                            ["dv/model/gen_cases.py", "--out", os.path.join(build_rel, "cases"),
                             "--only", ",".join(cases)]))
    run_all(root, build_root, selected, model_tests, results, jobs_from_env(), args.coverage,
            long_tests)
    for name in sorted(missing):
        results[name] = ("missing", 0.0, "")

    # a passing test of the performance list also needs every figure at its requirement
    for bench, tests in selected:
        for test in tests:
            if test[0] in long_tests and results[test[0]][0] == "pass" and \
                    not perf_report(root, test, results[test[0]][2]):
                results[test[0]] = ("perf_miss",) + tuple(results[test[0]][1:])
                known.pop(test[0], None)

    passed = failed = known_failing = 0
    names = [name for name, _ in model_tests]
    names += [t[0] for _, tests in selected for t in tests] + sorted(missing)
    for name in names:
        status, seconds, log_path = results[name]
        if name in known and status != "pass":
            known_failing += 1
            print("KNOWN-FAIL  %-40s %-11s %6.1f s  %s" % (name, status, seconds, known[name]))
        elif status == "pass":
            passed += 1
            print("PASS        %-40s %6.1f s" % (name, seconds))
        else:
            failed += 1
            print("FAIL        %-40s %-11s %6.1f s  %s" %
                  (name, status, seconds, os.path.relpath(log_path, root) if log_path else ""))
    failed += sum(1 for key in results if key.endswith(":(none)"))
    if args.results:
        with open(args.results, "w") as handle:
            json.dump({name: value[0] for name, value in results.items()}, handle, indent=1)
    for bench, tests in selected:
        os.makedirs(bench[4], exist_ok=True)
        summary = "%s-results.json" % run_mode if bench[0] == "top" else "results.json"
        with open(os.path.join(bench[4], summary), "w") as handle:
            json.dump({t[0]: results[t[0]][0] for t in tests if t[0] in results}, handle, indent=1)
        seconds = read_durations(bench)
        seconds.update({t[0]: round(results[t[0]][1], 1) for t in tests
                        if t[0] in results and results[t[0]][0] == "pass"})
        with open(os.path.join(bench[4], DURATIONS), "w") as handle:
            json.dump(seconds, handle, indent=1, sort_keys=True)
    if known_failing:
        print("%d known failing" % known_failing)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
