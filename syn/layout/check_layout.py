#!/usr/bin/env python3
"""Check one unit's layout reports, print the results table of several, or check the assembled timing."""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIGNOFF = re.compile(r"^(setup|hold) (WC|BC) (-?\d+\.\d+)$|^(unrouted|cells) (\d+)$|^area (\d+\.\d+)$")
DRC_ENTRY = re.compile(r"^violation type: ")
DRC_DETAIL = re.compile(r"^\s+(srcs|bbox|comment|type)\b|^\s*$")


def read_signoff(reports):
    path = reports / "6_signoff.rpt"
    if not path.is_file():
        raise ValueError(f"missing report {path}")
    figures = {}
    for line in path.read_text().splitlines():
        match = SIGNOFF.match(line)
        if not match:
            raise ValueError(f"{path}: unparsed line: {line!r}")
        if match.group(1):
            figures[f"{match.group(1)} {match.group(2)}"] = float(match.group(3))
        elif match.group(4):
            figures[match.group(4)] = int(match.group(5))
        else:
            figures["area"] = float(match.group(6))
    wanted = [f"{check} {corner}" for check in ("setup", "hold") for corner in CORNERS]
    for key in wanted + ["unrouted", "cells", "area"]:
        if key not in figures:
            raise ValueError(f"{path}: no line for {key}")
    return figures


def count_drc(reports):
    path = reports / "5_route_drc.rpt"
    if not path.is_file():
        raise ValueError(f"missing report {path}")
    count = 0
    for line in path.read_text().splitlines():
        if DRC_ENTRY.match(line):
            count += 1
        elif not DRC_DETAIL.match(line):
            raise ValueError(f"{path}: unparsed line: {line!r}")
    return count


def check(flow, unit):
    reports = Path(flow) / "reports" / "asap7" / unit / "base"
    figures = read_signoff(reports)
    figures["drc"] = count_drc(reports)
    failures = [f"{key} {value}" for key, value in figures.items()
                if key.startswith(("setup", "hold")) and value < 0]
    if figures["unrouted"]:
        failures.append(f"unrouted nets {figures['unrouted']}")
    if figures["drc"]:
        failures.append(f"router DRC violations {figures['drc']}")
    return figures, failures


def table(build, units):
    header = ["Unit", "Cells", "Area (um2)", "Setup WC (ps)", "Setup BC (ps)",
              "Hold WC (ps)", "Hold BC (ps)", "DRC", "Equivalence"]
    rows = []
    for unit in units:
        reports = Path(build) / unit / "flow" / "reports" / "asap7" / unit / "base"
        rc_file = Path(build) / unit / "eq" / "equivalence.rc"
        rc = rc_file.read_text().strip() if rc_file.is_file() else ""
        equal = {"0": "equal", "1": "not equal", "": "not run"}.get(rc, f"no answer ({rc})")
        try:
            drc = f"{count_drc(reports):,}"
        except ValueError:
            drc = "no report"
        try:
            figures = read_signoff(reports)
        except ValueError:
            rows.append([unit] + ["no report"] * 6 + [drc, equal])
            continue
        rows.append([unit, f"{figures['cells']:,}", f"{figures['area']:,.0f}"]
                    + [f"{figures[f'{check} {corner}']:,.0f}"
                       for check in ("setup", "hold") for corner in CORNERS]
                    + [drc, equal])
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    rule = " ".join("=" * width for width in widths)
    lines = [rule, " ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    lines += [" ".join(c.ljust(w) for c, w in zip(row, widths)).rstrip() for row in rows]
    print("\n".join(lines + [rule]))


ASSEMBLY_SUMMARY = re.compile(r"^(setup|hold) (WC|BC) (all|boundary) (-?\d+\.\d+) failing (\d+)$")
ASSEMBLY_PATH = re.compile(r"^path (setup|hold) (WC|BC) (all|boundary) (-?\d+\.\d+) (\S+) (\S+)$")
ASSEMBLY_COUNT = re.compile(r"^(units|boundary_pins|unit_drivers_without_parasitics) (\d+)$")
ASSEMBLY_TARGET = re.compile(r"^target (WC|BC) (-?\d+\.\d+)$")
ASSEMBLY_INSERTION = re.compile(r"^insertion (WC|BC) (\S+) (-?\d+\.\d+) (-?\d+\.\d+) (-?\d+\.\d+)$")
INDEX = re.compile(r"\[\d+\]")


def register_group(pin, units):
    """Unit and register of a path's start or end, with indices folded."""
    if "/" not in pin:
        return "port", INDEX.sub("[*]", pin)
    owner, _, rest = pin.partition("/")
    unit = owner if owner in units else "glue"
    cell = (rest if unit != "glue" else pin).rsplit("/", 1)[0]
    return unit, INDEX.sub("[*]", cell.split("$")[0])


def read_assembly(path, corner, units):
    """Summary, counts, clock balance and failing paths of one corner's report."""
    if not path.is_file():
        raise ValueError(f"missing report {path}")
    summary, counts, paths, balance = {}, {}, [], {}
    for line in path.read_text().splitlines():
        if match := ASSEMBLY_SUMMARY.match(line):
            summary[match.group(1, 2, 3)] = (float(match.group(4)), int(match.group(5)))
        elif match := ASSEMBLY_PATH.match(line):
            paths.append((match.group(1, 2, 3), float(match.group(4)), match.group(5), match.group(6)))
        elif match := ASSEMBLY_COUNT.match(line):
            counts[match.group(1)] = int(match.group(2))
        elif match := ASSEMBLY_TARGET.match(line):
            balance["target"] = float(match.group(2))
        elif match := ASSEMBLY_INSERTION.match(line):
            balance[match.group(2)] = tuple(float(value) for value in match.group(3, 4, 5))
        else:
            raise ValueError(f"{path}: unparsed line: {line!r}")
    if counts.get("units") != len(units):
        raise ValueError(f"{path}: {counts.get('units')} units timed, {len(units)} listed")
    if not counts.get("boundary_pins"):
        raise ValueError(f"{path}: no boundary pins")
    if "unit_drivers_without_parasitics" not in counts:
        raise ValueError(f"{path}: no count of drivers without parasitics")
    missing = [unit for unit in ["target"] + list(units) if unit not in balance]
    if missing:
        raise ValueError(f"{path}: no clock balance for {' '.join(missing)}")
    if any(key[1] != corner for key in summary) or any(key[1] != corner for key, *_ in paths):
        raise ValueError(f"{path}: lines of another corner")
    return summary, counts, paths, balance


def assembly(folder, units, groups=8):
    """Check the assembled timing reports and print their summary and worst path groups."""
    summary, paths, failures = {}, [], []
    for corner in CORNERS:
        path = Path(folder) / f"assembly_{corner}.rpt"
        corner_summary, counts, corner_paths, balance = read_assembly(path, corner, units)
        summary.update(corner_summary)
        paths += corner_paths
        added = sorted((values[2], unit) for unit, values in balance.items() if unit != "target")
        print(f"clock target {corner}: {balance['target']:,.1f} ps, added at the unit roots from "
              f"{added[0][0]:,.1f} ps ({added[0][1]}) to {added[-1][0]:,.1f} ps ({added[-1][1]})")
        bare = counts["unit_drivers_without_parasitics"]
        print(f"drivers inside units with loads and no parasitics at {corner}: {bare:,}")
        if bare:
            failures.append(f"{bare} drivers inside units without parasitics at {corner}")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            for scope in ("all", "boundary"):
                if (check, corner, scope) not in summary:
                    raise ValueError(f"{folder}: no line for {check} {corner} {scope}")
                slack, failing = summary[check, corner, scope]
                print(f"{check} {corner} {scope}: worst {slack:,.0f} ps, {failing:,} failing endpoints")
                if slack < 0:
                    failures.append(f"{check} {corner} {scope} {slack:.2f}")
    limits = Path(folder) / "glue_limits.rpt"
    if not limits.is_file():
        raise ValueError(f"missing report {limits}")
    violations = sum("VIOLATED" in line for line in limits.read_text().splitlines())
    if violations:
        failures.append(f"glue limits violated at {violations} pins")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            worst, kinds = {}, {}
            for key, slack, start, end in paths:
                if key != (check, corner, "boundary"):
                    continue
                group = register_group(start, units) + register_group(end, units)
                count, least = worst.get(group, (0, slack))
                worst[group] = (count + 1, min(least, slack))
                if slack < 0:
                    kind = next((k for k in ("port", "glue") if k in (group[0], group[2])), "units")
                    count, least = kinds.get(kind, (0, slack))
                    kinds[kind] = (count + 1, min(least, slack))
            for kind, label in (("units", "unit to unit"), ("glue", "from or to a glue register"),
                                ("port", "from or to a core port")):
                count, least = kinds.get(kind, (0, 0.0))
                if count:
                    print(f"{check} {corner} failing endpoints, {label}: {count:,}, worst {least:,.0f} ps")
            pairs = {}
            for (start_unit, _, end_unit, _), (count, slack) in worst.items():
                if slack < 0:
                    total, least = pairs.get((start_unit, end_unit), (0, slack))
                    pairs[start_unit, end_unit] = (total + count, min(least, slack))
            for (start_unit, end_unit), (count, slack) in sorted(pairs.items(), key=lambda item: item[1][1]):
                print(f"  {slack:9,.0f} ps {count:6,} failing endpoints  {start_unit} -> {end_unit}")
            ranked = sorted(worst.items(), key=lambda item: item[1][1])[:groups]
            print(f"worst {check} {corner} boundary groups (start unit, register, end unit, register):")
            for (start_unit, start, end_unit, end), (count, slack) in ranked:
                print(f"  {slack:9,.0f} ps {count:6,} paths  {start_unit} {start} -> {end_unit} {end}")
    return failures


def main():
    if len(sys.argv) > 2 and sys.argv[1] == "--table":
        table(sys.argv[2], sys.argv[3:])
        return 0
    if len(sys.argv) > 3 and sys.argv[1] == "--assembly":
        try:
            failures = assembly(sys.argv[2], sys.argv[3:])
        except ValueError as error:
            print(f"assembly: FAIL: {error}")
            return 1
        for failure in failures:
            print(f"assembly: FAIL: {failure}")
        return 1 if failures else 0
    if len(sys.argv) != 3:
        print("usage: check_layout.py FLOW_DIR UNIT | --table BUILD_DIR UNIT... | --assembly DIR UNIT...",
              file=sys.stderr)
        return 2
    try:
        figures, failures = check(sys.argv[1], sys.argv[2])
    except ValueError as error:
        print(f"{sys.argv[2]}: FAIL: {error}")
        return 1
    print(f"{sys.argv[2]}: " + ", ".join(f"{key} {value}" for key, value in figures.items()))
    for failure in failures:
        print(f"{sys.argv[2]}: FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
