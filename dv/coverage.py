#!/usr/bin/env python3
"""Merge the coverage files of a regression and compare its figures with the requirements.

dv/run_tests.py --coverage (make test) leaves one Verilator coverage file per test in
<build dir>/coverage. The files of every test of make test, the unit tests and the top-level tests
of dv/tests/ci_tests.txt, are merged with verilator_coverage, and only the points of rtl/ are
counted. A point of a module counts once, with its counts summed over every instance
and every test.

Verilator gives every block of procedural statements a line point (label block). The arms of
an if-else-if chain (labels if, elsif and else) and the items of a case (label case) are also line
points, while a lone if (its else too, when the source has none) and a ?: operator get branch
points (labels if, else, cond_then and cond_else). Each point names the source lines of the
statements that belong to it directly. A line is any source line named by a point, hit when one of
the points that name it has a nonzero count. A branch is a branch point or a line point of an arm,
hit when its count is nonzero. Cover points are the user points (cover property) whose label
starts with cp_.

Points are dropped by the exclusion file (dv/coverage_exclusions.txt). A line total or branch
total under 90%, a cover point that was never hit, a missing coverage file, an exclusion that
matches nothing and a line that cannot be read fail, unless the name (coverage_line,
coverage_branch, the cover point or the test) is listed in dv/tests/known_failing.txt.
"""

import argparse
import fnmatch
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import run_tests  # noqa: E402

REQUIRED = 90.0
EXCLUSIONS = os.path.join("dv", "coverage_exclusions.txt")
ARMS = ("if", "elsif", "else", "case")


class Report:

    def __init__(self, known):
        self.known = known
        self.passed = 0
        self.failed = 0
        self.known_failing = 0

    def check(self, name, ok, text):
        if ok:
            self.passed += 1
            print("PASS        %-40s %s" % (name, text))
        elif name in self.known:
            self.known_failing += 1
            print("KNOWN-FAIL  %-40s %s  %s" % (name, text, self.known[name]))
        else:
            self.failed += 1
            print("FAIL        %-40s %s" % (name, text))


def regression_files(root, build_root):
    """(test, coverage file) of every test that make test runs."""
    files = []
    for bench in run_tests.benches(root, build_root):
        if bench[0] == "top":
            tests = run_tests.top_level_tests(root, "test")
        else:
            tests = run_tests.read_tests(os.path.join(root, bench[3]))
        for name, _ in tests:
            files.append((name, os.path.join(bench[4], "coverage", name + ".dat")))
    return files


def line_set(text):
    """Line numbers of an S field such as '117,119,126-131'."""
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path, root):
    """Merged points as {(file, line, column, type, label): [count, lines]} and unread lines."""
    points = {}
    unread = []
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text)
            if not match:
                unread.append(number)
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            try:
                source = fields["f"]
                if os.path.isabs(source):
                    source = os.path.relpath(source, root)
                key = (source, int(fields["l"]), int(fields.get("n", 0)), fields["t"],
                       fields.get("o", "") + fields.get("bin", ""))
                lines = line_set(fields["S"]) if "S" in fields else {key[1]}
            except (KeyError, ValueError):
                unread.append(number)
                continue
            entry = points.setdefault(key, [0, set()])
            entry[0] += int(match.group(2))
            entry[1] |= lines
    return points, unread


def synthesis_off_lines(path):
    """Lines inside `ifndef SYNTHESIS regions, which hold the assertions."""
    lines = set()
    depth = 0
    stack = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            words = text.split()
            directive = words[0] if words else ""
            if directive in ("`ifdef", "`ifndef"):
                stack.append(directive == "`ifndef" and words[1:2] == ["SYNTHESIS"])
                depth += stack[-1]
            elif directive == "`else" and stack:
                depth -= stack[-1]
                stack[-1] = False
            elif directive == "`endif" and stack:
                depth -= stack.pop()
            if depth:
                lines.add(number)
    return lines


def read_exclusions(root):
    """[(line number, file pattern, lines or None, column or None, reason)] and unread lines."""
    rules = []
    unread = []
    path = os.path.join(root, EXCLUSIONS)
    if not os.path.exists(path):
        return rules, unread
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split(None, 2)
            if len(words) < 3:
                unread.append(number)
                continue
            pattern, where, reason = words
            match = re.match(r"^(\d+)(?:-(\d+)|:(\d+))?$", where)
            if where == "synthesis-off":
                rules.append((number, pattern, None, None, reason))
            elif match:
                first = int(match.group(1))
                last = int(match.group(2) or first)
                column = int(match.group(3)) if match.group(3) else None
                rules.append((number, pattern, set(range(first, last + 1)), column, reason))
            else:
                unread.append(number)
    return rules, unread


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--root", default=".", help="repository root (default .)")
    parser.add_argument("--build-root", help="build folder of the regression (default ROOT/build)")
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    build_root = os.path.abspath(args.build_root or os.path.join(root, "build"))
    report = Report(run_tests.read_known_failing(root))
    out_dir = os.path.join(build_root, "coverage")
    os.makedirs(out_dir, exist_ok=True)

    # coverage files
    present = []
    missing = 0
    for test, path in regression_files(root, build_root):
        if os.path.exists(path):
            present.append(path)
        else:
            missing += 1
            report.check(test, False, "no coverage file %s" % os.path.relpath(path, root))
    if not missing:
        report.check("coverage files", bool(present), "%d files" % len(present))
    if not present:
        print("%d passed, %d failed" % (report.passed, report.failed + 1))
        return 1

    # merge
    merged = os.path.join(out_dir, "merged.dat")
    command = ["verilator_coverage", "--write", merged] + present
    result = subprocess.run(command, cwd=root, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not os.path.exists(merged):
        print(result.stdout.decode(errors="replace"))
        report.check("merge", False, "verilator_coverage failed")
        print("%d passed, %d failed" % (report.passed, report.failed))
        return 1
    points, unread = read_points(merged, root)
    for number in unread:
        report.check("merged.dat:%d" % number, False, "line not understood")

    # exclusions
    rules, unread = read_exclusions(root)
    for number in unread:
        report.check("%s:%d" % (EXCLUSIONS, number), False, "needs file, lines and reason")
    code = {key: value for key, value in points.items()
            if key[0].startswith("rtl/") and key[3] in ("line", "branch")}
    off_lines = {}
    used = set()
    excluded_lines = {}
    for key in list(code):
        source, line, column = key[0], key[1], key[2]
        for number, pattern, lines, rule_column, _ in rules:
            if not fnmatch.fnmatch(source, pattern):
                continue
            if lines is None:
                if source not in off_lines:
                    off_lines[source] = synthesis_off_lines(os.path.join(root, source))
                lines = off_lines[source]
            if line in lines and rule_column in (None, column):
                used.add(number)
                del code[key]
                if rule_column is None:
                    excluded_lines.setdefault(source, set()).update(lines)
                break
    for number, pattern, lines, column, _ in rules:
        if number not in used:
            report.check("%s:%d" % (EXCLUSIONS, number), False,
                         "matches no point of %s" % pattern)

    # lines and branches per file
    files = {}
    for (source, line, column, kind, label), (count, lines) in code.items():
        entry = files.setdefault(source, {"lines": {}, "branches": [0, 0], "misses": []})
        for number in lines - excluded_lines.get(source, set()):
            entry["lines"][number] = entry["lines"].get(number, False) or count > 0
        if kind == "branch" or label in ARMS:
            entry["branches"][0] += count > 0
            entry["branches"][1] += 1
        if count == 0:
            entry["misses"].append((line, column, kind, label))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    totals = [0, 0, 0, 0]
    with open(os.path.join(out_dir, "misses.txt"), "w") as misses:
        for source in sorted(files):
            entry = files[source]
            line_hit = sum(entry["lines"].values())
            line_total = len(entry["lines"])
            branch_hit, branch_total = entry["branches"]
            totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit,
                                                     branch_total))]
            print("INFO        %-40s lines %5d/%-5d %5.1f%%  branches %5d/%-5d %5.1f%%" %
                  (source, line_hit, line_total, percent(line_hit, line_total), branch_hit,
                   branch_total, percent(branch_hit, branch_total)))
            for line, column, kind, label in sorted(entry["misses"]):
                misses.write("%s:%d:%d %s %s\n" % (source, line, column, kind, label))
    report.check("coverage_line", percent(totals[0], totals[1]) >= REQUIRED,
                 "%.1f%% of %d lines (requirement >= %g%%)" %
                 (percent(totals[0], totals[1]), totals[1], REQUIRED))
    report.check("coverage_branch", percent(totals[2], totals[3]) >= REQUIRED,
                 "%.1f%% of %d branches (requirement >= %g%%)" %
                 (percent(totals[2], totals[3]), totals[3], REQUIRED))

    # cover points
    covers = {}
    for (source, line, _, kind, label), (count, _) in points.items():
        if kind == "user" and label.startswith("cp_"):
            name = label if label not in covers else "%s (%s:%d)" % (label, source, line)
            covers[name] = covers.get(name, 0) + count
    if not covers:
        report.check("cover points", False, "none in the coverage files")
    for name in sorted(covers):
        report.check(name, covers[name] > 0, "hit %d times" % covers[name])

    print("missed points in %s" % os.path.relpath(os.path.join(out_dir, "misses.txt"), root))
    if report.known_failing:
        print("%d known failing" % report.known_failing)
    print("%d passed, %d failed" % (report.passed, report.failed))
    return 1 if report.failed else 0


if __name__ == "__main__":
    sys.exit(main())
