#!/usr/bin/env python3
"""Draw mutant lines for one unit and append them to mutants.tsv.

usage: draw.py --unit UNIT --count N [--test NAME] [--list FILE.f]

The unit's RTL comes from rtl/**/UNIT.f or rtl/**/irz_UNIT.f (for 'common', rtl/common.f
without irz_pkg.sv). Its own tests must have passed: build/unit-UNIT/results.json, written by
make test-unit UNIT=UNIT, must list only passing tests.

Candidates are RTL lines outside the assertion blocks, declarations and comments that hold
one of the operators below. Lines already in the table are left out. The candidates, as
'file:line' in file-list order, go through
    shuf -n N --random-source=dv/mutants/random-source.bin
so a draw is reproducible. Each drawn line gets the first operator of this list that applies:
    == to !=        != to ==        < to <=         > to >=
    ' + ' to ' - '  ' - ' to ' + '  && to ||        || to &&
    1'b0 to 1'b1    1'b1 to 1'b0    ~ removed
    if (c) to if (!(c))             c ? a : b to c ? b : a

Class: a line is 'control' when it is an if, else-if or case condition, or when the signal it
assigns has valid, ready, state, busy, idle, grant, req, ptr, count, full, empty, stall, kill,
flush, done, last, advance, run, push or pop in its name. Every other line is 'data'.
Generate blocks and loop headers are not drawn, because a fault there is an elaboration change.

The catching test defaults to the first line of dv/unit/UNIT/tests.txt.
"""

import argparse
import glob
import json
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\twaiver\n"

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"(?<![<=!])<(?![<=])", "<="),
    (r"(?<![-=>])>(?![>=])", ">="),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b0", "1'b1"),
    (r"1'b1", "1'b0"),
    (r"~(?=[\w(])", ""),
]
IF_PATTERN = re.compile(r"^((?:end )?(?:else )?if )\((.*)\)(\s*begin)?$")
TERNARY_PATTERN = re.compile(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;")
SKIP_PATTERN = re.compile(
    r"^(module|endmodule|input|output|inout|parameter|localparam|logic|wire|reg|typedef|import|"
    r"package|endpackage|function|endfunction|int|genvar|\$error|\$info|\$warning|\)|\.)\b")
GENERATE_PATTERN = re.compile(r"begin\s*:\s*gen_|^for \(")
CONTROL_NAMES = re.compile(r"valid|ready|state|busy|idle|grant|req|ptr|count|full|empty|stall|"
                           r"kill|flush|done|last|advance|run|push|pop", re.IGNORECASE)


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    match = IF_PATTERN.match(text)
    if match:
        return "%s(!(%s))%s" % (match.group(1), match.group(2), match.group(3) or "")
    match = TERNARY_PATTERN.search(text)
    if match:
        return (text[:match.start()] + "? %s : %s;" % (match.group(2), match.group(1)) +
                text[match.end():])
    return None


def line_class(text):
    if re.match(r"^(end )?(else )?(if|unique case|case|priority case)\b", text):
        return "control"
    target = re.match(r"^(?:assign\s+)?([\w.\[\]:]+)\s*<?=", text)
    if target and CONTROL_NAMES.search(target.group(1)):
        return "control"
    return "data"


def unit_files(unit, filelist):
    if unit == "common" and not filelist:
        filelist = "rtl/common.f"
    if not filelist:
        found = []
        for name in (unit, "irz_" + unit):
            found += glob.glob(os.path.join(ROOT, "rtl", "**", name + ".f"), recursive=True)
        if not found:
            sys.exit("no file list for unit %s" % unit)
        filelist = os.path.relpath(found[0], ROOT)
    files = []
    with open(os.path.join(ROOT, filelist)) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if line.endswith(".sv") and not line.endswith("_pkg.sv"):
                files.append(line)
    return files


def candidates(files, taken):
    found = []
    for path in files:
        guards = []
        in_declaration = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, raw in enumerate(handle, start=1):
                text = raw.split("//", 1)[0].strip()
                if in_declaration:
                    in_declaration = not text.endswith(";")
                    continue
                # assertion blocks and macro-only code are not simulated as drawn
                if text.startswith("`ifndef SYNTHESIS") or text.startswith("`ifdef"):
                    guards.append(True)
                    continue
                if text.startswith("`ifndef"):
                    guards.append(False)
                    continue
                if guards and text.startswith("`else"):
                    guards[-1] = not guards[-1]
                    continue
                if guards and text.startswith("`endif"):
                    guards.pop()
                    continue
                in_checks = any(guards)
                if in_checks or not text or text.startswith("`"):
                    continue
                if SKIP_PATTERN.match(text):
                    in_declaration = re.match(r"^(localparam|parameter)\b", text) is not None and \
                        not text.endswith(";")
                    continue
                if GENERATE_PATTERN.search(text):
                    continue
                if text != raw.strip():
                    continue
                if (path, number) in taken or mutate(text) is None:
                    continue
                found.append((path, number, text))
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test")
    parser.add_argument("--list", help="RTL file list, if not found from the unit name")
    parser.add_argument("--bench", help="unit testbench whose tests cover the unit (default: the unit)")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    args = parser.parse_args()

    bench = args.bench or args.unit
    results_path = os.path.join(ROOT, "build", "unit-" + bench, "results.json")
    if not os.path.exists(results_path):
        sys.exit("no test results for %s: run make test-unit UNIT=%s first" % (bench, bench))
    with open(results_path) as handle:
        results = json.load(handle)
    if not results or any(status != "pass" for status in results.values()):
        sys.exit("the tests of %s do not all pass, so no rows are drawn" % args.unit)

    test = args.test
    if not test:
        with open(os.path.join(ROOT, "dv", "unit", bench, "tests.txt")) as handle:
            test = next(line.split()[0] for line in handle if line.strip())

    if not os.path.exists(args.table):
        with open(args.table, "w") as handle:
            handle.write(HEADER)
    with open(args.table) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle][1:]
    taken = {(row[2], int(row[3])) for row in rows if len(row) > 3}
    numbers = [int(row[0][1:]) for row in rows if row and row[0][1:].isdigit()]
    next_number = max(numbers, default=0) + 1

    pool = candidates(unit_files(args.unit, args.list), taken)
    listing = "".join("%s:%d\n" % (path, number) for path, number, _ in pool)
    drawn = subprocess.run(
        ["shuf", "-n", str(args.count), "--random-source=" + os.path.join(HERE, "random-source.bin")],
        input=listing, capture_output=True, text=True, check=True).stdout.split()
    by_key = {"%s:%d" % (path, number): text for path, number, text in pool}

    with open(args.table, "a") as handle:
        for key in drawn:
            path, number = key.rsplit(":", 1)
            old = by_key[key]
            row = ["m%03d" % next_number, args.unit, path, number, line_class(old), old,
                   mutate(old), test, ""]
            handle.write("\t".join(row) + "\n")
            print("\t".join(row))
            next_number += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
