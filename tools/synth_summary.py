#!/usr/bin/env python3
"""Summary of one gatesyn run from the reports that tools/synth.tcl writes."""

import argparse
import re
import sys
from pathlib import Path

RESULT_FIELDS = ("cells", "registers", "area", "worst slack", "total negative slack")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?")
STARTPOINT = re.compile(r"^Startpoint (\S+),")
ESTIMATE = re.compile(r"\[FLOW-040\] .* clock of [\d.]+ ps is (met with|missed by) ([\d.]+) ps")
INDEX = re.compile(r"\[\d+\]")


class ReportError(Exception):
    pass


def read_report(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def read_results(folder):
    values = {}
    for line in read_report(folder, "results.txt"):
        for field in RESULT_FIELDS:
            if line.startswith(field + " "):
                values[field] = line[len(field) + 1:].strip()
    missing = [field for field in RESULT_FIELDS if field not in values]
    if missing:
        raise ReportError(f"results.txt: no {', '.join(missing)}")
    return values


def read_worst_path(folder):
    endpoint = startpoint = None
    for line in read_report(folder, "paths.txt"):
        if endpoint is None:
            match = ENDPOINT.match(line)
            if match:
                endpoint = match.group(1)
        elif startpoint is None:
            match = STARTPOINT.match(line)
            if match:
                startpoint = match.group(1)
                break
    if endpoint is None or startpoint is None:
        raise ReportError("paths.txt: no worst path")
    return startpoint, endpoint


def read_estimate(folder):
    for line in read_report(folder, "synth.log"):
        match = ESTIMATE.search(line)
        if match:
            slack = float(match.group(2))
            return slack if match.group(1) == "met with" else -slack
    raise ReportError("synth.log: no layout estimate (FLOW-040)")


# Pins and register suffixes go, bit and lane indices become [*]
def pattern(name):
    name = re.sub(r"\$_\w+?_(/\w+)?$", "", name)
    name = re.sub(r"/(D|CLK|QN?)$", "", name)
    return INDEX.sub("[*]", name)


# The reduced build wraps the core as u_core
def unit_of(name):
    for part in re.split(r"[./]", name):
        if part.startswith("u_") and part != "u_core":
            return part[2:]
    return "port"


def read_groups(folder):
    groups = {}
    for line in read_report(folder, "failing.txt"):
        match = ENDPOINT.match(line)
        if not match or match.group(3) is None:
            continue
        end, slack, start = match.group(1), float(match.group(2)), match.group(3)
        key = (unit_of(end), pattern(start), pattern(end))
        if key not in groups or slack < groups[key]:
            groups[key] = slack
    return sorted(groups.items(), key=lambda item: item[1])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path, help="results folder of one run, such as build/synth/gsc_core")
    parser.add_argument("--groups", type=int, default=0, help="also list this many worst path groups")
    parser.add_argument("--per-unit", type=int, default=0, help="also list this many worst groups of each unit")
    args = parser.parse_args()

    try:
        results = read_results(args.folder)
        startpoint, endpoint = read_worst_path(args.folder)
        estimate = read_estimate(args.folder)
        groups = read_groups(args.folder) if args.groups or args.per_unit else []
    except ReportError as error:
        print(f"synth_summary: {error}", file=sys.stderr)
        return 1

    print(f"run                  {args.folder.name}")
    print(f"cells                {results['cells']}")
    print(f"flops                {results['registers']}")
    print(f"area                 {results['area']} um2")
    print(f"worst setup slack    {float(results['worst slack']):.0f} ps (path report, before repair)")
    print(f"  from               {startpoint}")
    print(f"  to                 {endpoint}")
    print(f"total negative slack {float(results['total negative slack']):.0f} ps")
    print(f"layout estimate      {estimate:.0f} ps (worst setup slack with buffers and clock tree)")
    if args.groups:
        print()
        print(f"{'slack':>8}  {'unit':<10} start -> end")
        for (unit, start, end), slack in groups[:args.groups]:
            print(f"{slack:8.0f}  {unit:<10} {start} -> {end}")
    if args.per_unit:
        units = []
        for (unit, _, _), _ in groups:
            if unit not in units:
                units.append(unit)
        for unit in units:
            print()
            print(f"{unit}:")
            rows = [(key, slack) for key, slack in groups if key[0] == unit]
            for (_, start, end), slack in rows[:args.per_unit]:
                print(f"{slack:8.0f}  {start} -> {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
