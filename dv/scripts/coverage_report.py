#!/usr/bin/env python3
"""Coverage report of rtl/ against the targets"""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
BRANCH_ARMS = {"if", "else", "elsif", "case"}


def fail(message):
    print(f"FAIL  {message}")
    return 1


# Split a point's key into its fields, each key and value joined by \002
def point_fields(raw):
    fields = {}
    for item in raw.split("\001")[1:]:
        key, _, value = item.partition("\002")
        fields[key] = value
    return fields


def read_data(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a coverage data file")
        for number, text in enumerate(handle, start=2):
            match = re.match(r"^C '(.*)' (\d+)\s*$", text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = point_fields(match.group(1))
            for key in ("f", "l", "t", "page"):
                if key not in fields:
                    raise ValueError(f"{path}:{number}: point without field '{key}'")
            points.append((fields, int(match.group(2))))
    return points


# Read the line records of the lcov file that verilator_coverage wrote
def read_info(path):
    lines = collections.defaultdict(dict)
    source = None
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if text.startswith("SF:"):
                source = os.path.relpath(text[3:]) if os.path.isabs(text[3:]) else text[3:]
            elif text.startswith("DA:"):
                if source is None:
                    raise ValueError(f"{path}:{number}: line record outside a file")
                line, count = text[3:].split(",")[:2]
                lines[source][int(line)] = max(lines[source].get(int(line), 0), int(count))
            elif text == "end_of_record":
                source = None
    return lines


# Read the exclusions: FILE:FIRST[-LAST] | text of the first line | reason
def read_exclusions(path):
    excluded = collections.defaultdict(set)
    errors = 0
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            match = re.match(r"^(\S+):(\d+)(?:-(\d+))?$", parts[0])
            if len(parts) != 3 or not match or not parts[2]:
                errors += fail(f"{path}:{number}: expected 'FILE:FIRST[-LAST] | first line | reason'")
                continue
            source, first = match.group(1), int(match.group(2))
            last = int(match.group(3) or first)
            try:
                with open(source, encoding="utf-8") as rtl:
                    body = rtl.read().split("\n")
            except OSError:
                errors += fail(f"{path}:{number}: {source} not found")
                continue
            if first > len(body) or body[first - 1].strip() != parts[1]:
                errors += fail(f"{path}:{number}: {source}:{first} no longer reads '{parts[1]}'")
                continue
            excluded[source].update(range(first, last + 1))
    return excluded, errors


# Read the known misses: NAME | reason
def read_known(path):
    known = {}
    errors = 0
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 2 or not parts[0] or not parts[1]:
                errors += fail(f"{path}:{number}: expected 'NAME | reason'")
                continue
            known[parts[0]] = parts[1]
    return known, errors


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of coverage data files, one per run")
    parser.add_argument("--out", required=True, help="folder for the merged data and annotation")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--known", default="dv/coverage/known_misses.txt")
    parser.add_argument("--misses", action="store_true", help="list each line and branch arm never hit")
    args = parser.parse_args()

    errors = 0
    runs = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not runs:
        return fail(f"no coverage data in {args.data}")
    print(f"merging {len(runs)} coverage files from {args.data}")

    # Refuse a run's file that is not coverage data, which the merge would pass over
    for run in runs:
        with open(run, encoding="utf-8", errors="replace") as handle:
            header = handle.readline()
            body = handle.readline()
        if not header.startswith("# SystemC::Coverage") or (body and not body.startswith("C '")):
            return fail(f"{run}: not a coverage data file")

    # Merge the runs and write the lcov file and the annotated sources
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    annotate = os.path.join(args.out, "annotate")
    for command in (["verilator_coverage", "--write", merged] + runs,
                    ["verilator_coverage", "--write-info", info, merged],
                    ["verilator_coverage", "--annotate", annotate, "--annotate-points", merged]):
        result = subprocess.run(command, capture_output=True, text=True, check=False)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            return fail(f"{command[0]} {command[1]} exited with {result.returncode}")

    try:
        points = read_data(merged)
        lines = read_info(info)
    except (OSError, ValueError) as error:
        return fail(str(error))
    excluded, bad = read_exclusions(args.exclusions)
    errors += bad
    known, bad = read_known(args.known)
    errors += bad

    # Lines of rtl/ per file, less the exclusions
    line_hit = collections.Counter()
    line_all = collections.Counter()
    misses = []
    for source, records in lines.items():
        if not source.startswith("rtl/"):
            continue
        for line, count in records.items():
            if line in excluded[source]:
                continue
            line_all[source] += 1
            line_hit[source] += count > 0
            if count == 0:
                misses.append((source, line, "line"))

    # Branch arms of rtl/ per file, summed over instances, less the exclusions
    arms = collections.Counter()
    covers = collections.Counter()
    cover_where = {}
    for fields, count in points:
        source = fields["f"]
        if fields["t"] == "user":
            # Name the checker without the suffix that Verilator adds per parameter set
            checker = fields["page"].split("/")[-1].split("__")[0]
            name = checker + "." + fields.get("o", "cover")
            covers[name] += count
            cover_where[name] = f"{source}:{fields['l']}"
            continue
        if not source.startswith("rtl/") or int(fields["l"]) in excluded[source]:
            continue
        if fields["t"] == "branch" or fields.get("o") in BRANCH_ARMS:
            arms[(source, fields["l"], fields.get("n", ""), fields.get("o", ""))] += count
    branch_hit = collections.Counter()
    branch_all = collections.Counter()
    for (source, line, column, kind), count in arms.items():
        branch_all[source] += 1
        branch_hit[source] += count > 0
        if count == 0:
            misses.append((source, int(line), f"branch {kind} at column {column}"))

    if not line_all:
        errors += fail("no line of rtl/ in the coverage data")
    if not covers:
        errors += fail("no cover point in the coverage data")

    # Print per file
    print()
    print(f"{'file':34} {'lines':>17} {'branches':>17}")
    for source in sorted(set(line_all) | set(branch_all)):
        print(f"{source:34} {percent(line_hit[source], line_all[source]):6.1f}% "
              f"{line_hit[source]:4}/{line_all[source]:<4} "
              f"{percent(branch_hit[source], branch_all[source]):6.1f}% "
              f"{branch_hit[source]:4}/{branch_all[source]:<4}")
    total_line = percent(sum(line_hit.values()), sum(line_all.values()))
    total_branch = percent(sum(branch_hit.values()), sum(branch_all.values()))
    print(f"{'total':34} {total_line:6.1f}% {sum(line_hit.values()):4}/{sum(line_all.values()):<4} "
          f"{total_branch:6.1f}% {sum(branch_hit.values()):4}/{sum(branch_all.values()):<4}")
    excluded_count = sum(len(lines_) for lines_ in excluded.values())
    print(f"{excluded_count} lines excluded by {args.exclusions}")
    print(f"annotated sources in {annotate}")
    if args.misses:
        print()
        for source, line, what in sorted(misses):
            print(f"not hit: {source}:{line} {what}")

    # Compare every figure with its target
    figures = [("line", total_line >= TARGET, f"{total_line:.1f}% of lines, target {TARGET:.0f}%"),
               ("branch", total_branch >= TARGET, f"{total_branch:.1f}% of branches, target {TARGET:.0f}%")]
    for name in sorted(covers):
        figures.append((name, covers[name] > 0, f"{covers[name]} hits ({cover_where[name]})"))

    print()
    passed = 0
    for name, met, text in figures:
        if met and name in known:
            print(f"PASS  {name}: {text}, listed as a known miss but met, clear it from {args.known}")
            passed += 1
        elif met:
            print(f"PASS  {name}: {text}")
            passed += 1
        elif name in known:
            print(f"KNOWN {name}: {text}, known miss: {known[name]}")
        else:
            print(f"MISS  {name}: {text}")
            errors += 1
    for name in sorted(set(known) - {name for name, _met, _text in figures}):
        errors += fail(f"{args.known} lists {name}, which is no figure of the report")

    listed = sum(1 for name, met, _text in figures if not met and name in known)
    print()
    if listed:
        print(f"{listed} listed known misses")
    print(f"coverage: {passed} passed, {errors} failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
