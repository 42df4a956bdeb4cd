#!/usr/bin/env python3

import argparse
import re
import sys

FIGURE = re.compile(r"^power (\S+) (\S+) (\S+)$")
JOB = re.compile(r"doorbell to completion (\d+) cycles")
PASS = re.compile(r"pass-(\d) read beats on [0-9.]+% of (\d+) cycles")


# JOB CYCLES
# The rest of the job outside the two passes is counted at the idle window's
# power, which is a lower bound for it.
def read_cycles(log_path):
    with open(log_path) as log:
        text = log.read()
    job = JOB.search(text)
    passes = {number: int(cycles) for number, cycles in PASS.findall(text)}
    if not job or set(passes) != {"1", "2"}:
        raise SystemExit(f"no cycle counts in {log_path}")
    cycles = {"pass1": passes["1"], "pass2": passes["2"]}
    cycles["idle"] = int(job.group(1)) - cycles["pass1"] - cycles["pass2"]
    if cycles["idle"] < 0:
        raise SystemExit("passes longer than the job")
    return int(job.group(1)), cycles


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--job-log", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--windows", required=True)
    parser.add_argument("reports", nargs="+")
    arguments = parser.parse_args()

    units = arguments.units.split()
    windows = arguments.windows.split()
    job_cycles, cycles = read_cycles(arguments.job_log)
    if set(windows) != set(cycles):
        raise SystemExit(f"windows {' '.join(windows)} do not cover the job")

    power = {}
    for path in arguments.reports:
        with open(path) as report:
            for line in report:
                match = FIGURE.match(line.strip())
                if match:
                    window, unit, figure = match.groups()
                    power[(window, unit)] = float(figure)

    missing = [f"{window} {unit}" for unit in units for window in windows if (window, unit) not in power]
    if missing:
        print("no figure for: " + ", ".join(missing), file=sys.stderr)
        return 1

    # UNIT SUM
    # The top level holds wiring only, so the units make up the design.
    print(" ".join(f"{name} {count}" for name, count in [("cycles job", job_cycles)] + list(cycles.items())))
    for window in windows:
        power[(window, "total")] = sum(power[(window, unit)] for unit in units)
    for group in units + ["total"]:
        energy = sum(power[(window, group)] * cycles[window] for window in windows)
        power[("job", group)] = energy / job_cycles
        for window in windows + ["job"]:
            print(f"power {window} {group} {power[(window, group)]:.6e}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
