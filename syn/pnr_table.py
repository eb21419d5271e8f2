#!/usr/bin/env python3

import glob
import math
import os
import re
import subprocess
import sys

CORNERS = ("WC", "BC")
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def unit_figures(folder):
    figures = {}
    with open(os.path.join(folder, "pnr.rpt")) as report:
        for line in report:
            if not line.startswith("pnr "):
                continue
            fields = line.split()
            if fields[1] in ("setup", "hold") and len(fields) == 4:
                name = f"{fields[1]} {fields[2]}"
            elif fields[1] in ("cells", "area", "unrouted") and len(fields) == 3:
                name = fields[1]
            else:
                raise ValueError(f"unparsed line: {line.strip()}")

            # a corner without constrained paths reports OpenSTA's infinity (1e30) as its slack, which
            # must not pass
            value = float(fields[-1])
            if not math.isfinite(value) or abs(value) >= 1e29 or name in figures:
                raise ValueError(f"unparsed line: {line.strip()}")
            figures[name] = value

    # the last iteration of the detailed router gives the remaining violations
    logs = glob.glob(os.path.join(folder, "logs/asap7/*/base/5_2_route.log"))
    if len(logs) != 1:
        raise ValueError("no detailed route log")
    counts = re.findall(r"Number of violations = (\d+)", open(logs[0]).read())
    if not counts:
        raise ValueError("no violation count in the detailed route log")
    figures["drc"] = float(counts[-1])

    wanted = ["cells", "area", "unrouted"] + [f"{c} {k}" for k in CORNERS for c in ("setup", "hold")]
    missing = [name for name in wanted if name not in figures]
    if missing:
        raise ValueError("missing " + ", ".join(missing))
    return figures


def inputs_state(folder, unit):
    try:
        recorded = open(os.path.join(folder, "inputs.sha256")).read().strip()
    except OSError:
        return "no digest"
    command = ["make", "-s", "--no-print-directory", "-C", ROOT, f"pnr-digest-{unit}"]
    present = subprocess.run(command, capture_output=True, text=True).stdout.strip()
    return "same" if recorded == present else "changed"


def main():
    header = ["unit", "cells", "area um2"]
    header += [f"{check} {corner} ps" for corner in CORNERS for check in ("setup", "hold")]
    header += ["unrouted", "drc", "result", "inputs"]
    print(" | ".join(header))
    errors = 0
    misses = 0
    for folder in sys.argv[1:]:
        unit = os.path.basename(os.path.normpath(folder)).removeprefix("pnr-")
        try:
            figures = unit_figures(folder)
        except (OSError, ValueError) as error:
            print(f"{unit} | ERROR {error} | {inputs_state(folder, unit)}")
            errors += 1
            continue
        slacks = [figures[f"{check} {corner}"] for corner in CORNERS for check in ("setup", "hold")]
        met = min(slacks) >= 0 and figures["unrouted"] == 0 and figures["drc"] == 0
        misses += not met
        row = [unit, f"{figures['cells']:,.0f}", f"{figures['area']:,.1f}"]
        row += [f"{slack:+,.1f}" for slack in slacks]
        row += [f"{figures['unrouted']:.0f}", f"{figures['drc']:.0f}", "MET" if met else "MISS"]
        row += [inputs_state(folder, unit)]
        print(" | ".join(row))
    print(f"{len(sys.argv) - 1 - errors - misses} met, {misses} missed, {errors} failed to report")
    return 1 if errors or misses or len(sys.argv) < 2 else 0


if __name__ == "__main__":
    sys.exit(main())
