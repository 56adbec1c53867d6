#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
ASYNC_CHECKS = ("recovery", "removal")
NO_ASYNC_PIN = "no asynchronous pin"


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
# report_checks prints them, and the worst of those counts. Recovery and removal sections hold only
# paths of the asynchronous group that end in a check of their own kind, and a unit without
# asynchronous pins says so in place of a path. Such a section has no slack and is shown as none.
def worst_paths(text, async_pins, path):
    paths = {}
    sections = re.split(r"^== corner ", text, flags=re.M)[1:]
    for section in sections:
        corner, check = section.split("\n", 1)[0].split()
        found = []
        for report in re.split(r"^(?=Startpoint: )", section, flags=re.M)[1:]:
            slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", report, re.M)
            start = re.search(r"^Startpoint: (\S+)", report, re.M)
            end = re.search(r"^Endpoint: (\S+)", report, re.M)
            group = re.search(r"^Path Group: (.+)$", report, re.M)
            where = f"{path} has a {check} path at {corner}"
            if not (slack and end and group):
                raise Missing(f"{where} without a slack, end point or path group")
            asynchronous = group.group(1).strip() == "asynchronous"
            if asynchronous != (check in ASYNC_CHECKS):
                raise Missing(f"{where} in the path group {group.group(1).strip()}")
            if asynchronous and not re.search(rf"library {check} time$", report, re.M):
                raise Missing(f"{where} that ends in no {check} check")
            found.append((float(slack.group(1)), start.group(1), end.group(1)))
        said_none = re.search(rf"^{NO_ASYNC_PIN}$", section, re.M)
        counted = f"{path} counts {async_pins} asynchronous pins"
        if check in ASYNC_CHECKS and async_pins == 0:
            if found or not said_none:
                raise Missing(f"{counted}, unlike its {check} section at {corner}")
            paths[corner, check] = None
            continue
        if said_none:
            raise Missing(f"{counted}, and none for {check} at {corner}")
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
    async_pins = figure(signoff, "async_pins", signoff_path)
    route_drc = drc_count(reports / "5_route_drc.rpt")
    final_drc = drc_count(reports / "6_drc.rpt")
    paths = worst_paths(signoff, async_pins, signoff_path)
    equiv_path = base / "equiv" / "exit_code"
    equiv = read(equiv_path).strip() if equiv_path.is_file() else "none"

    problems = []
    if nets == 0:
        problems.append("no signal nets")
    if unrouted:
        problems.append(f"{unrouted} nets unrouted")
    if route_drc or final_drc:
        problems.append("DRC violations")
    for (corner, check), worst in paths.items():
        if worst is not None and worst[0] < 0:
            problems.append(f"{corner} {check} negative")
    if equiv != "0":
        problems.append(f"equivalence exit {equiv}")

    named = {f"{corner} {check}": paths[corner, check] for corner in CORNERS for check in CHECKS}
    slacks = " ".join(
        f"{name} {'none' if worst is None else f'{worst[0]:.1f}'}" for name, worst in named.items()
    )
    line = (
        f"{'PASS' if not problems else 'FAIL':<5} {unit:<14} cells {cells} nets {nets} "
        f"unrouted {unrouted} drc {max(route_drc, final_drc)} async_pins {async_pins} "
        f"{slacks} (ps) eq {equiv}"
    )
    if problems:
        name, (_, start, end) = min(
            ((name, worst) for name, worst in named.items() if worst), key=lambda item: item[1][0]
        )
        line += f"; {', '.join(problems)}; worst {name} from {start} to {end}"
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
