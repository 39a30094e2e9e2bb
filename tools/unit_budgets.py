#!/usr/bin/env python3
# Unit port budgets from the cross-unit paths of the block's synthesis

import math
import pathlib
import re
import sys

PERIOD = 3000.0
UNCERTAINTY = 100.0
BLOCK_BUDGET = 900.0
MIN_PATHS = 12
STEP = 10.0
PIN = re.compile(r"^\s*(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+[\^v]\s+(\S+)\s+\((\S+)\)")
SLACK = re.compile(r"^\s*(-?\d+\.\d+)\s+slack")


def unit_of(pin):
    """Name the unit instance of a cell pin, or None for the top level."""
    parts = pin.split("/")
    return parts[0] if len(parts) >= 3 else None


def read_paths(path):
    paths = []
    pins = []
    arrival_done = False
    for line in path.read_text().splitlines():
        if line.startswith("Startpoint:"):
            pins = []
            arrival_done = False
        elif "data arrival time" in line:
            arrival_done = True
        elif not arrival_done and (match := PIN.match(line)):
            pins.append((float(match.group(2)), match.group(3)))
        elif arrival_done and (match := SLACK.match(line)):
            paths.append((pins, float(match.group(1))))
    return paths


def crossings(pins):
    """Yield (from unit, to unit, time) where a path leaves one unit for another.

    Logic that synthesis moved between the units sits at the top level. Its
    delay is split evenly between the two units.
    """
    last_unit, last_time = None, None
    for time, pin in pins:
        unit = unit_of(pin)
        if unit is None:
            continue
        if last_unit is not None and unit != last_unit:
            yield last_unit, unit, (last_time + time) / 2.0
        last_unit, last_time = unit, time


def budget(figure, paths):
    """Round a figure up to the step, keeping the block's budget as the floor."""
    if paths < MIN_PATHS:
        return BLOCK_BUDGET
    return max(BLOCK_BUDGET, math.ceil(figure / STEP) * STEP)


def main():
    if len(sys.argv) < 2:
        print("usage: unit_budgets.py REPORT...")
        return 2
    inputs, outputs, counts_in, counts_out = {}, {}, {}, {}
    links, counts_link = {}, {}
    for name in sys.argv[1:]:
        for pins, slack in read_paths(pathlib.Path(name)):
            for source, sink, time in crossings(pins):
                inputs[sink] = max(inputs.get(sink, 0.0), time)
                outputs[source] = max(outputs.get(source, 0.0), PERIOD - UNCERTAINTY - slack - time)
                counts_in[sink] = counts_in.get(sink, 0) + 1
                counts_out[source] = counts_out.get(source, 0) + 1
                arrival, after = links.get((source, sink), (0.0, 0.0))
                links[(source, sink)] = (max(arrival, time), max(after, PERIOD - UNCERTAINTY - slack - time))
                counts_link[(source, sink)] = counts_link.get((source, sink), 0) + 1

    # Print the measured figures, then the budgets that they give
    print(f"{'unit':<16}{'input max':>10}{'paths in':>9}{'output max':>11}{'paths out':>10}"
          f"{'input budget':>13}{'output budget':>14}")
    for unit in sorted(set(inputs) | set(outputs)):
        paths_in = counts_in.get(unit, 0)
        paths_out = counts_out.get(unit, 0)
        print(f"{unit:<16}{inputs.get(unit, 0.0):>10.1f}{paths_in:>9}{outputs.get(unit, 0.0):>11.1f}"
              f"{paths_out:>10}{budget(inputs.get(unit, 0.0), paths_in):>13.0f}"
              f"{budget(outputs.get(unit, 0.0), paths_out):>14.0f}")

    # Print the same figures for each pair of units, the budgets of a family of ports
    print()
    print(f"{'from unit':<16}{'to unit':<16}{'paths':>6}{'arrival':>9}{'after':>9}"
          f"{'input budget':>13}{'output budget':>14}")
    for source, sink in sorted(links):
        arrival, after = links[(source, sink)]
        paths = counts_link[(source, sink)]
        print(f"{source:<16}{sink:<16}{paths:>6}{arrival:>9.1f}{after:>9.1f}"
              f"{budget(arrival, paths):>13.0f}{budget(after, paths):>14.0f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
