#!/usr/bin/env python3
"""Summarize the layout runs of the units and check them against the sign-off criteria."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURE_KEYS = ("design", "cells", "macros", "area", "signal_nets", "unrouted_nets",
               "input_ports", "output_ports")
SLACK_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*$")
VIOLATIONS_LINE = re.compile(r"Number of violations = (\d+)")
ELAPSED_LINE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")
OPEN_PORTS_LINE = re.compile(r"^Warning: There (?:are|is) (\d+) (input|output) ports? missing set_(?:input|output)_delay\.$")
PORT_DELAY_LINE = re.compile(
    r"^set_(input|output)_delay (-?\d+(?:\.\d+)?) -clock \[get_clocks \{clk\}\] -(min|max) -add_delay"
    r"(?: -reference_pin \[get_pins \{[^}]*\}\])? \[get_ports \{([^}]*)\}\]$")

# The ports of a unit that are ports of its block, and the budget that the
# constraints give them at the top: 1,000 ps each side from the clock port,
# 20 ps for hold.
CHIP_PORTS = re.compile(r"^(apb_|m_axi_|irq$)")
CHIP_BUDGET = {"max": 1000.0, "min": 20.0}


class ReportError(Exception):
    pass


def read_figures(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            raise ReportError(f"{path}: cannot parse '{line}'")
        figures[words[0]] = words[1]
    for key in FIGURE_KEYS:
        if key not in figures:
            raise ReportError(f"{path}: no line for {key}")
    try:
        for key in FIGURE_KEYS[1:]:
            figures[key] = float(figures[key])
    except ValueError as error:
        raise ReportError(f"{path}: {error}") from error
    return figures


def read_paths(path, corner):
    """Paths of one report as (slack, start, end), worst first."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    paths = []
    start = end = None
    for line in path.read_text().splitlines():
        if line.startswith("Startpoint:"):
            start = line.split(None, 1)[1].split()[0]
        elif line.startswith("Endpoint:"):
            end = line.split(None, 1)[1].split()[0]
        elif line.startswith("Corner:"):
            if line.split()[1] != corner:
                raise ReportError(f"{path}: path of corner {line.split()[1]}, not {corner}")
        elif "slack (" in line:
            match = SLACK_LINE.match(line)
            if not match or start is None or end is None:
                raise ReportError(f"{path}: cannot parse '{line.strip()}'")
            paths.append((float(match.group(1)), start, end))
            start = end = None
    if not paths:
        raise ReportError(f"{path}: no timed path")
    return sorted(paths)


def count_open_ports(path, figures):
    """Ports without a minimum or a maximum delay, by the constraint check of the routed unit."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    if figures["input_ports"] < 2 or figures["output_ports"] < 1:
        raise ReportError(f"{path}: no ports counted")
    counted = listed = 0
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        match = OPEN_PORTS_LINE.match(line)
        if match:
            counted += int(match.group(1))
        elif line.startswith("  ") and len(line.split()) == 1:
            listed += 1
        else:
            raise ReportError(f"{path}: cannot parse '{line.strip()}'")
    if counted != listed:
        raise ReportError(f"{path}: {counted} ports counted, {listed} listed")
    return counted


def check_chip_ports(path):
    """Budgets applied to the chip ports, by the constraints written after routing.

    Returns the number of chip ports and the ports whose maximum or minimum
    delay differs from the top-level budget or counts from a register's clock
    pin instead of the clock port.
    """
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    delays = {}
    for line in path.read_text().splitlines():
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        match = PORT_DELAY_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line.strip()}'")
        direction, value, bound, names = match.groups()
        referenced = "-reference_pin" in line
        for name in names.split():
            delays.setdefault(name, {})[bound] = (float(value), referenced, direction)
    if not delays:
        raise ReportError(f"{path}: no port delays")
    chip = sorted(name for name in delays if CHIP_PORTS.match(name))
    off_budget = []
    for name in chip:
        for bound, budget in CHIP_BUDGET.items():
            applied = delays[name].get(bound)
            if applied is None:
                off_budget.append(f"{name} has no {bound} delay")
            elif applied[0] != budget or applied[1]:
                source = "a register clock pin" if applied[1] else "the clock port"
                off_budget.append(f"{name} {applied[2]} {bound} {applied[0]:.0f} ps from {source}")
    return len(chip), off_budget


def chip_budget_text(summary):
    """The chip ports' count and the budget they carry, or how many miss it."""
    if summary["chip_ports"] == 0:
        return "none"
    if summary["off_budget"]:
        return f"{summary['chip_ports']}, {len(summary['off_budget'])} off budget"
    return f"{summary['chip_ports']} at {CHIP_BUDGET['max']:.0f}/{CHIP_BUDGET['min']:.0f} ps"


def count_drc(report, log):
    """Violations left by the router, by its report and by the last count in its log."""
    if not report.is_file():
        raise ReportError(f"missing report {report}")
    listed = sum(1 for line in report.read_text().splitlines() if line.startswith("violation type:"))
    if not log.is_file():
        raise ReportError(f"missing log {log}")
    counts = VIOLATIONS_LINE.findall(log.read_text(errors="replace"))
    if not counts:
        raise ReportError(f"{log}: no violation count")
    return max(listed, int(counts[-1]))


def run_time(log_dir):
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise ReportError(f"no logs in {log_dir}")
    seconds = 0.0
    for log in logs:
        for match in ELAPSED_LINE.finditer(log.read_text(errors="replace")):
            hours, minutes, secs = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    if seconds == 0.0:
        raise ReportError(f"no run times in {log_dir}")
    return seconds


def summarize(build, unit):
    run = Path(build) / unit
    reports = run / "reports" / "asap7" / unit / "base"
    results = run / "results" / "asap7" / unit / "base"
    summary = read_figures(reports / "6_unit_figures.txt")
    logs = run / "logs" / "asap7" / unit / "base"
    summary["drc"] = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    summary["open_ports"] = count_open_ports(reports / "6_unit_ports.rpt", summary)
    summary["chip_ports"], summary["off_budget"] = check_chip_ports(reports / "6_unit_ports.sdc")
    summary["minutes"] = run_time(logs) / 60
    netlist = results / "6_final.v"
    if not netlist.is_file():
        raise ReportError(f"missing netlist {netlist}")
    summary["netlist"] = netlist
    for corner in CORNERS:
        for check in ("setup", "hold"):
            summary[check, corner] = read_paths(reports / f"6_unit_{check}_{corner}.rpt", corner)
    return summary


def failures(summary):
    found = []
    if summary["unrouted_nets"] > 0:
        found.append(f"{summary['unrouted_nets']:.0f} unrouted nets")
    if summary["drc"] > 0:
        found.append(f"{summary['drc']} router DRC violations")
    if summary["open_ports"] > 0:
        found.append(f"{summary['open_ports']} ports without a minimum or maximum delay")
    if summary["off_budget"]:
        found.append(f"{len(summary['off_budget'])} chip ports off the top-level budget, first "
                     f"{summary['off_budget'][0]}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            for slack, start, end in summary[check, corner]:
                if slack < 0:
                    found.append(f"{check} {corner} {slack:.1f} ps from {start} to {end}")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="folder that holds one layout run per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ("unit", "cells", "area_um2", "nets", "unrouted", "drc", "open_ports", "chip_ports",
              "setup_WC", "hold_WC", "setup_BC", "hold_BC", "minutes", "result")
    rows = []
    problems = []
    missing = False
    for unit in args.units:
        try:
            summary = summarize(args.build, unit)
        except ReportError as error:
            rows.append((unit,) + ("-",) * (len(header) - 2) + ("no report",))
            problems.append(f"{unit}: {error}")
            missing = True
            continue
        found = failures(summary)
        problems.extend(f"{unit}: {text}" for text in found)
        rows.append((
            unit,
            f"{summary['cells']:.0f}",
            f"{summary['area']:.1f}",
            f"{summary['signal_nets']:.0f}",
            f"{summary['unrouted_nets']:.0f}",
            str(summary["drc"]),
            str(summary["open_ports"]),
            chip_budget_text(summary),
            *(f"{summary[check, corner][0][0]:.1f}" for corner in CORNERS for check in ("setup", "hold")),
            f"{summary['minutes']:.1f}",
            "fail" if found else "pass",
        ))

    widths = [max(len(str(row[column])) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).rjust(width) for cell, width in zip(row, widths)))
    for text in problems:
        print(text)
    if missing:
        return 2
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
