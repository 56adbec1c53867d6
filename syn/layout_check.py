#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def figure(text, name, path):
    match = re.search(rf"^{name} (\d+)$", text, re.M)
    if not match:
        raise Missing(f"{path} gives no {name}")
    return int(match.group(1))


# Each section holds the worst path of every path group for one corner and check, as
# report_checks prints them, and the worst of those counts.
def worst_paths(text, path):
    paths = {}
    sections = re.split(r"^== corner ", text, flags=re.M)[1:]
    for section in sections:
        corner, check = section.split("\n", 1)[0].split()
        found = []
        for report in re.split(r"^(?=Startpoint: )", section, flags=re.M)[1:]:
            slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", report, re.M)
            start = re.search(r"^Startpoint: (\S+)", report, re.M)
            end = re.search(r"^Endpoint: (\S+)", report, re.M)
            if not (slack and end):
                raise Missing(f"{path} has a {check} path at {corner} without a slack or an end point")
            found.append((float(slack.group(1)), start.group(1), end.group(1)))
        if not found:
            raise Missing(f"{path} has no {check} path at {corner}")
        paths[corner, check] = min(found)
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in paths:
                raise Missing(f"{path} has no {check} section for {corner}")
    return paths


# The router writes one entry per violation, each beginning with its type.
def drc_count(path):
    return len(re.findall(r"^\s*violation type:", read(path), re.M))


def judge(build, unit):
    base = build / unit
    module = unit.split(".")[0]
    reports = base / "flow" / "reports" / "asap7" / module / "base"
    signoff_path = reports / "6_signoff.rpt"
    signoff = read(signoff_path)
    cells = figure(signoff, "cells", signoff_path)
    nets = figure(signoff, "signal_nets", signoff_path)
    unrouted = figure(signoff, "unrouted_nets", signoff_path)
    route_drc = drc_count(reports / "5_route_drc.rpt")
    final_drc = drc_count(reports / "6_drc.rpt")
    paths = worst_paths(signoff, signoff_path)
    equiv_path = base / "equiv" / "exit_code"
    equiv = read(equiv_path).strip() if equiv_path.is_file() else "none"

    problems = []
    if nets == 0:
        problems.append("no signal nets")
    if unrouted:
        problems.append(f"{unrouted} nets unrouted")
    if route_drc or final_drc:
        problems.append("DRC violations")
    for (corner, check), (slack, _, _) in paths.items():
        if slack < 0:
            problems.append(f"{corner} {check} negative")
    if equiv != "0":
        problems.append(f"equivalence exit {equiv}")

    slacks = " ".join(
        f"{corner} {check} {paths[corner, check][0]:.1f}" for corner in CORNERS for check in CHECKS
    )
    slack, start, end = paths["WC", "setup"]
    line = (
        f"{'PASS' if not problems else 'FAIL':<5} {unit:<14} cells {cells} nets {nets} "
        f"unrouted {unrouted} drc {max(route_drc, final_drc)} {slacks} (ps) eq {equiv}"
    )
    if problems:
        line += f"; {', '.join(problems)}; worst WC setup from {start} to {end}"
    return not problems, line


# A unit that never reached the flow is told apart by its cell count from synthesis.
def synthesized(build, unit):
    summary = build / unit / "synth" / "summary.txt"
    if not summary.is_file():
        return " (not synthesized)"
    match = re.search(r"^cells\s+(\d+)$", summary.read_text(), re.M)
    return f" (synthesis gave {match.group(1)} cells)" if match else " (no cell count from synthesis)"


def main():
    if len(sys.argv) < 3:
        print("usage: layout_check.py BUILD-PNR-DIR UNIT ..", file=sys.stderr)
        return 2
    build = Path(sys.argv[1])
    passed = 0
    for unit in sys.argv[2:]:
        try:
            ok, line = judge(build, unit)
        except (Missing, ValueError) as error:
            ok, line = False, f"{'FAIL':<5} {unit:<14} {error}{synthesized(build, unit)}"
        passed += ok
        print(line)
    units = len(sys.argv) - 2
    print(f"layout: {passed} of {units} units pass")
    return 0 if passed == units else 1


if __name__ == "__main__":
    sys.exit(main())
