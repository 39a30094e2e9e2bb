#!/usr/bin/env python3
# Layout report check

import pathlib
import sys

SECTIONS = [
    "cells",
    "area",
    "unrouted nets",
    "setup slack WC",
    "hold slack WC",
    "setup slack BC",
    "hold slack BC",
]
FINISH_SECTIONS = ["finish report_worst_slack", "finish report_checks -path_delay max"]


def read_sections(path):
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
        elif name is not None and line.strip() and name not in sections:
            sections[name] = line.strip()
    return sections


def check_unit(work, unit):
    reports = work / "reports" / "asap7" / f"alb_{unit}" / "base"
    signoff = reports / "6_signoff.rpt"
    drc = reports / "5_route_drc.rpt"
    finish = reports / "6_finish.rpt"
    errors = []

    # Require every report and section
    for path in (signoff, drc, finish):
        if not path.is_file():
            errors.append(f"missing report {path}")
    if errors:
        return errors, None
    finish_text = finish.read_text()
    for section in FINISH_SECTIONS:
        if section not in finish_text:
            errors.append(f"{finish.name} has no section '{section}'")
    sections = read_sections(signoff)
    figures = {}
    for section in SECTIONS:
        try:
            figures[section] = float(sections[section])
        except (KeyError, ValueError):
            errors.append(f"{signoff.name}: section '{section}' missing or unreadable")
    if errors:
        return errors, None

    # Count the router's violations, one 'violation type' line each
    drc_lines = [line for line in drc.read_text().splitlines() if line.strip()]
    figures["drc"] = sum(1 for line in drc_lines if line.startswith("violation type"))
    if drc_lines and figures["drc"] == 0:
        errors.append(f"{drc.name} is not empty and names no violation type")
        return errors, None

    # Judge routing and slack
    if figures["unrouted nets"] != 0:
        errors.append(f"{figures['unrouted nets']:.0f} unrouted nets")
    if figures["drc"] != 0:
        errors.append(f"{figures['drc']} router DRC violations")
    for section in SECTIONS[3:]:
        if figures[section] < 0:
            errors.append(f"negative {section}: {figures[section]:.1f} ps")
    return errors, figures


def main():
    if len(sys.argv) < 3:
        print("usage: check_layout.py FLOW_WORK_DIR UNIT...")
        return 2
    work = pathlib.Path(sys.argv[1])
    failed = 0
    print(f"{'unit':<16}{'cells':>8}{'area um2':>10}{'setup WC':>10}{'setup BC':>10}"
          f"{'hold WC':>9}{'hold BC':>9}{'unrouted':>9}{'DRC':>5}  result")
    for unit in sys.argv[2:]:
        errors, figures = check_unit(work, unit)
        if figures is not None:
            print(f"alb_{unit:<12}{figures['cells']:>8.0f}{figures['area']:>10.1f}"
                  f"{figures['setup slack WC']:>10.1f}{figures['setup slack BC']:>10.1f}"
                  f"{figures['hold slack WC']:>9.1f}{figures['hold slack BC']:>9.1f}"
                  f"{figures['unrouted nets']:>9.0f}{figures['drc']:>5}  {'FAIL' if errors else 'PASS'}")
        else:
            print(f"alb_{unit:<12}{'':>70}  FAIL")
        for error in errors:
            print(f"  alb_{unit}: {error}")
        failed += bool(errors)
    print(f"layout check: {len(sys.argv) - 2 - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
