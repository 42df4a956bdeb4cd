#!/usr/bin/env python3

import argparse
import math
import re
import sys

FIGURE = re.compile(r"^power (\S+) (\S+) (\S+)$")
ANNOTATED = re.compile(r"^vcd\s+(\d+)$")

# Lines of the standard job's log: the job from doorbell to completion, and
# the cycles of each busy window's phase.
JOB = {
    "attn": re.compile(r"doorbell to completion (\d+) cycles"),
    "kvq": re.compile(r"^standard: doorbell to completion record (\d+) cycles", re.M),
    "topp": re.compile(r"^standard: doorbell to completion record (\d+) cycles", re.M),
}
PHASES = {
    "attn": {
        "pass1": re.compile(r"pass-1 read beats on [0-9.]+% of (\d+) cycles"),
        "pass2": re.compile(r"pass-2 read beats on [0-9.]+% of (\d+) cycles"),
    },
    "kvq": {
        "stream": re.compile(r"^standard: read beats on [0-9.]+% of (\d+) cycles from the first page beat", re.M),
    },
    "topp": {
        f"pass{number}": re.compile(rf"^standard: pass-{number} read beats on [0-9.]+% of (\d+) cycles", re.M)
        for number in range(1, 5)
    },
}


# JOB CYCLES
# The rest of the job outside the busy phases is counted at the idle window's
# power, which is a lower bound for it.
def read_cycles(log_path, block):
    with open(log_path) as log:
        text = log.read()
    job = JOB[block].findall(text)
    if len(job) != 1:
        raise SystemExit(f"{len(job)} job lengths in {log_path}")
    cycles = {}
    for phase, pattern in PHASES[block].items():
        found = pattern.findall(text)
        if len(found) != 1:
            raise SystemExit(f"{len(found)} cycle counts of {phase} in {log_path}")
        cycles[phase] = int(found[0])
    cycles["idle"] = int(job[0]) - sum(cycles.values())
    if cycles["idle"] < 0:
        raise SystemExit("busy phases longer than the job")
    return int(job[0]), cycles


# UNIT REPORTS
# Each report must hold exactly one figure, a finite power above zero, and a
# count of pins annotated from the window's VCD.
def read_report(path, power, problems):
    figures = []
    annotated = None
    with open(path) as report:
        for line in report:
            line = line.strip()
            match = FIGURE.match(line)
            if match:
                figures.append(match.groups())
            match = ANNOTATED.match(line)
            if match:
                annotated = int(match.group(1))
    if len(figures) != 1:
        problems.append(f"{path}: {len(figures)} figure lines")
        return
    window, unit, text = figures[0]
    try:
        figure = float(text)
    except ValueError:
        problems.append(f"{path}: figure {text} is not a number")
        return
    if not math.isfinite(figure) or figure <= 0.0:
        problems.append(f"{path}: figure {text}")
        return
    if not annotated:
        problems.append(f"{path}: no pin annotated from the VCD")
        return
    if (window, unit) in power:
        problems.append(f"{path}: second figure for {window} {unit}")
        return
    power[(window, unit)] = figure


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(JOB), default="attn")
    parser.add_argument("--job-log", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--windows", required=True)
    parser.add_argument("reports", nargs="+")
    arguments = parser.parse_args()

    units = arguments.units.split()
    windows = arguments.windows.split()
    job_cycles, cycles = read_cycles(arguments.job_log, arguments.block)
    if set(windows) != set(cycles):
        raise SystemExit(f"windows {' '.join(windows)} do not cover the job")

    power = {}
    problems = []
    for path in arguments.reports:
        read_report(path, power, problems)
    problems += [f"no figure for {window} {unit}" for unit in units for window in windows if (window, unit) not in power]
    if problems:
        print("\n".join(problems), file=sys.stderr)
        return 1

    # UNIT SUM
    # The top level holds wiring, clock gates and buffers only, and is left out.
    print(" ".join(f"{name} {count}" for name, count in [("cycles job", job_cycles)] + list(cycles.items())))
    for window in windows:
        power[(window, "total")] = sum(power[(window, unit)] for unit in units)
    for group in units + ["total"]:
        energy = sum(power[(window, group)] * cycles[window] for window in windows)
        power[("job", group)] = energy / job_cycles
        for window in windows + ["job"]:
            print(f"power {window} {group} {power[(window, group)]:.6e}")

    # TABLE IN MW
    columns = windows + ["job"]
    print()
    print(f"{'mW':<14}" + "".join(f"{column:>10}" for column in columns))
    for group in units + ["total"]:
        print(f"{group:<14}" + "".join(f"{power[(column, group)] * 1e3:>10.3f}" for column in columns))
    return 0


if __name__ == "__main__":
    sys.exit(main())
