#!/usr/bin/env python3
"""Build and run the unit and top-level testbenches.

Every dv/unit/<name>/ holds files.f and tests.txt, and its top module is <name>_tb. The
top-level testbench is dv/tb/files.f with top module irz_tb and its tests in
dv/tests/top_tests.txt. A test line is '<name> <plusargs...>'. A test passes when the
simulation exits 0 and the last non-empty line of its output, not counting Verilator's own
'- ...' trailer lines, contains PASS. Tests named in dv/tests/known_failing.txt are run and
reported, and do not fail the run.

A second top-level build, top_small, compiles the same testbench at irz_pkg::IrzTestCfg
(+define+IRZ_TEST_CFG) without coverage and runs the tests named in
dv/tests/top_small_tests.txt, with the plusargs of their lines in top_tests.txt, under the
names small_<name>.

With --perf only the top-level tests of dv/tests/perf_tests.txt run, every 'PERF' line they
print is reported beside its requirement, and known failures are not excused. A test listed in
perf_tests.txt is left out of the other runs unless it is named with --test.

Environment: TEST_JOBS (parallel tests, default 2 or make's -j), TEST_TIMEOUT (seconds per
test, default 2400), BUILD_TIMEOUT (seconds per build, default 1800).
"""

import argparse
import concurrent.futures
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
SMALL_TESTS = os.path.join("dv", "tests", "top_small_tests.txt")
TOP_BENCHES = ("top", "top_small")
SMALL_DEFINES = ["+define+IRZ_TEST_CFG"]


def benches(root, build_root, perf=False, small=False):
    """(bench name, top module, file list, tests file, build dir) for every testbench, and with
    small the top-level bench at the reduced configuration."""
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


def top_level_tests(root, named):
    """Tests of top_tests.txt less the performance cases, which run only when named."""
    perf = read_tests(os.path.join(root, PERF_TESTS))
    perf_names = {test[0] for test in perf}
    tests = [test for test in read_tests(os.path.join(root, TOP_TESTS))
             if test[0] not in perf_names or test[0] in named]
    listed = {test[0] for test in tests}
    return tests + [test for test in perf if test[0] in named and test[0] not in listed]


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
    return result.returncode == 0


def last_line(text):
    for line in reversed(text.splitlines()):
        if line.strip() and not line.startswith("- "):
            return line
    return ""


def run_test(root, bench, test, coverage=False):
    bench_name, top, _, _, build_dir = bench
    name, plusargs = test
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


def run_all(root, build_root, selected, model_tests, results, jobs, coverage):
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
            for test in tests:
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
    parser.add_argument("--unit", help="run only dv/unit/UNIT (or 'top')")
    parser.add_argument("--test", action="append", default=[],
                        help="run only the named test (repeatable)")
    parser.add_argument("--root", default=".", help="repository root (default .)")
    parser.add_argument("--build-root", help="build folder (default ROOT/build)")
    parser.add_argument("--results", help="write per-test results as JSON")
    parser.add_argument("--perf", action="store_true",
                        help="run the performance cases of dv/tests/perf_tests.txt")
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
    known = {} if args.perf else read_known_failing(root)
    selected = []
    for bench in benches(root, build_root, args.perf, small=True):
        if args.unit and bench[0] != args.unit:
            continue
        if bench[0] == "top" and not args.perf:
            tests = top_level_tests(root, args.test)
        elif bench[0] == "top_small":
            tests = small_tests(root)
        else:
            tests = read_tests(os.path.join(root, bench[3]))
        if args.test:
            tests = [test for test in tests if test[0] in args.test]
        if args.unit or tests:
            selected.append((bench, tests))
    if args.unit and not selected and args.unit != "model":
        print("no testbench named %s" % args.unit)
        print("0 passed, 1 failed")
        return 1
    missing = set(args.test) - {t[0] for _, tests in selected for t in tests}

    results = {}
    model_tests = []
    if not args.test and not args.perf and args.unit in (None, "model"):
        model_tests.append(("model_self_check",
                            ["dv/model/check_model.py", os.path.join(build_rel, "model", "cases")]))
    if any(bench[0] in TOP_BENCHES for bench, _ in selected):
        perf_names = {t[0] for t in read_tests(os.path.join(root, PERF_TESTS))}
        needs_perf = args.perf or bool(perf_names & set(args.test))
        model_tests.append(("model_gen_cases",
                            ["dv/model/gen_cases.py", "--out", os.path.join(build_rel, "cases")] +
                            (["--perf"] if needs_perf else [])))
    run_all(root, build_root, selected, model_tests, results, jobs_from_env(), args.coverage)
    for name in sorted(missing):
        results[name] = ("missing", 0.0, "")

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
    if args.perf:
        for bench, tests in selected:
            for test in tests:
                if not perf_report(root, test, results[test[0]][2]) and \
                        results[test[0]][0] == "pass":
                    passed -= 1
                    failed += 1
    if args.results:
        with open(args.results, "w") as handle:
            json.dump({name: value[0] for name, value in results.items()}, handle, indent=1)
    for bench, tests in selected:
        os.makedirs(bench[4], exist_ok=True)
        summary = "perf-results.json" if args.perf else "results.json"
        with open(os.path.join(bench[4], summary), "w") as handle:
            json.dump({t[0]: results[t[0]][0] for t in tests if t[0] in results}, handle, indent=1)
    if known_failing:
        print("%d known failing" % known_failing)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
