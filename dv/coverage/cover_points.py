#!/usr/bin/env python3
"""Sums the cover-point hits of a suite's test logs and checks each bin against its goal.

A testbench prints its bins as "cover NAME HITS GOAL". A bound monitor that
counts events inside the design prints "bound cover NAME HITS GOAL", which a
netlist run does not have; both kinds are summed alike.
"""

import argparse
import re
import sys

COVER_LINE = re.compile(r"^(?:bound )?cover (\S+) (\d+) (\d+)$")


def read_log(path):
    bins = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith(("cover ", "bound cover ")):
                continue
            match = COVER_LINE.match(line.rstrip("\n"))
            if not match:
                raise ValueError(f"{path}: cannot read {line.strip()!r}")
            name, hits, goal = match.group(1), int(match.group(2)), int(match.group(3))
            if name in bins:
                raise ValueError(f"{path}: bin {name} printed twice")
            bins[name] = (hits, goal)
    return bins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", help="file for the whole table of bins")
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()

    failures = []
    hits = {}
    goals = {}
    order = []
    for path in args.logs:
        try:
            bins = read_log(path)
        except (OSError, ValueError) as error:
            failures.append(str(error))
            continue
        if not bins:
            failures.append(f"{path}: no cover points")
            continue
        if order and set(bins) != set(order):
            failures.append(f"{path}: bins differ from {args.logs[0]}")
            continue
        if not order:
            order = list(bins)
        for name, (count, goal) in bins.items():
            if goals.setdefault(name, goal) != goal:
                failures.append(f"{path}: goal of {name} is {goal}, elsewhere {goals[name]}")
            hits[name] = hits.get(name, 0) + count

    points = {}
    for name in order:
        point = name.split(".", 1)[0]
        met, total = points.get(point, (0, 0))
        points[point] = (met + (hits[name] >= goals[name]), total + 1)

    width = max([12] + [len(point) for point in points])
    print(f"{'cover point':<{width}} {'bins met':>9}")
    for point, (met, total) in points.items():
        print(f"{point:<{width}} {met:>4} of {total:<4}")
    for name in order:
        if hits[name] < goals[name]:
            failures.append(f"bin {name}: {hits[name]} hits, goal {goals[name]}")

    if args.table:
        with open(args.table, "w", encoding="utf-8") as handle:
            for name in order:
                handle.write(f"{name} {hits[name]} {goals[name]}\n")

    for failure in failures:
        print(f"cover points: {failure}")
    print(f"cover points: {len(args.logs)} logs, {len(order)} bins, {len(failures)} failures")
    return 1 if failures or not order else 0


if __name__ == "__main__":
    sys.exit(main())
