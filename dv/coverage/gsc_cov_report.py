#!/usr/bin/env python3
"""Line, branch and cover-point figures from a merged Verilator coverage file."""

import argparse
import collections
import fnmatch
import os
import re
import sys

# Verilator gives a lone if both arms, the implicit else included, and both
# sides of every ?: as branch points. The arms of an if-else-if chain and the
# case items come as line points, and we count them as branches as well.
CHAIN_ARMS = {"if", "elsif", "else", "case"}


def is_branch(fields):
    return fields.get("t") == "branch" or (fields.get("t") == "line" and fields.get("o") in CHAIN_ARMS)


def parse_points(path):
    """Yield (fields, count) for every point of a coverage file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            yield fields, int(match.group(2))


def source_lines(fields):
    """Lines a point stands for: its own line and its statement span."""
    lines = {int(fields["l"])}
    span = fields.get("S", "")
    for part in span.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            if first.isdigit() and last.isdigit():
                lines.update(range(int(first), int(last) + 1))
        elif part.isdigit():
            lines.add(int(part))
    return lines


def read_exclusions(path):
    """Rules of FILE_GLOB LINES REASON. LINES is 'all', FIRST-LAST, or
    match:REGEX for points whose first source line matches REGEX."""
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3:
                sys.exit(f"{path}:{number}: an exclusion needs a file, a line range and a reason")
            glob, span, reason = parts
            pattern = None
            if span == "all":
                first, last = 1, sys.maxsize
            elif span.startswith("match:"):
                first, last = 1, sys.maxsize
                pattern = re.compile(span[len("match:"):])
            else:
                match = re.fullmatch(r"(\d+)-(\d+)", span)
                if not match:
                    sys.exit(f"{path}:{number}: line range must be 'all' or FIRST-LAST")
                first, last = int(match.group(1)), int(match.group(2))
            rules.append((glob, first, last, pattern, reason))
    return rules


_source_cache = {}


def source_line(root, source, number):
    if source not in _source_cache:
        try:
            with open(os.path.join(root, source), encoding="utf-8", errors="replace") as handle:
                _source_cache[source] = handle.read().splitlines()
        except OSError:
            _source_cache[source] = []
    lines = _source_cache[source]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def excludes(rule, source, number, root):
    glob, first, last, pattern, _ = rule
    if not fnmatch.fnmatch(source, glob) or not first <= number <= last:
        return False
    return pattern is None or bool(pattern.search(source_line(root, source, number)))


def read_cover_points(path):
    points = collections.OrderedDict()
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            label, _, row = line.partition(" ")
            points[label] = row.strip()
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("coverage", help="merged coverage.dat")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--rtl", default="rtl", help="folder whose files are reported")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--known-missed", help="cover points reported but not failed, each with a reason")
    parser.add_argument("--min-lines", type=float, default=90.0)
    parser.add_argument("--min-branches", type=float, default=90.0)
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    rules = read_exclusions(args.exclusions)
    wanted = read_cover_points(args.cover_points)
    known = read_cover_points(args.known_missed) if args.known_missed else {}

    # Points are merged over instances: a point counts once hit in any of them
    line_hits = collections.defaultdict(dict)
    branch_hits = collections.defaultdict(dict)
    user_hits = collections.defaultdict(int)
    excluded = collections.Counter()

    for fields, count in parse_points(args.coverage):
        kind = fields.get("t", "")
        if kind == "user":
            user_hits[fields.get("o", "")] += count
            continue
        source = os.path.relpath(os.path.join(root, fields["f"]), root)
        if not source.startswith(args.rtl.rstrip("/") + "/"):
            continue
        first_line = int(fields["l"])
        rule = next((r for r in rules if excludes(r, source, first_line, root)), None)
        if rule:
            excluded[rule[4]] += 1
            continue
        for number in source_lines(fields):
            line_hits[source][number] = line_hits[source].get(number, 0) + count
        if is_branch(fields):
            key = (first_line, fields.get("n", ""), fields.get("o"))
            branch_hits[source][key] = branch_hits[source].get(key, 0) + count

    rows = []
    total = [0, 0, 0, 0]
    for source in sorted(set(line_hits) | set(branch_hits)):
        lines = line_hits[source]
        branches = branch_hits[source]
        figures = [
            sum(1 for c in lines.values() if c), len(lines),
            sum(1 for c in branches.values() if c), len(branches),
        ]
        total = [a + b for a, b in zip(total, figures)]
        rows.append((source, figures))

    print(f"{'file':<40} {'lines':>15} {'branches':>15}")
    for source, (lh, lt, bh, bt) in rows:
        print(f"{source:<40} {lh:>5}/{lt:<5} {percent(lh, lt):5.1f}% {bh:>5}/{bt:<5} {percent(bh, bt):5.1f}%")
    lh, lt, bh, bt = total
    line_percent = percent(lh, lt)
    branch_percent = percent(bh, bt)
    print(f"{'total ' + args.rtl:<40} {lh:>5}/{lt:<5} {line_percent:5.1f}% {bh:>5}/{bt:<5} {branch_percent:5.1f}%")

    print()
    print("least covered files (lines, then branches):")
    for source, (lh_, lt_, bh_, bt_) in sorted(rows, key=lambda r: (percent(r[1][0], r[1][1]),
                                                                     percent(r[1][2], r[1][3])))[:8]:
        print(f"  {source:<40} {percent(lh_, lt_):5.1f}% {percent(bh_, bt_):5.1f}%")
    for glob, first, last, pattern, reason in rules:
        where = pattern.pattern if pattern else ("all" if last == sys.maxsize else f"{first}-{last}")
        print(f"excluded {glob} {where}: {excluded[reason]} points")

    print()
    missed = []
    for label, row in wanted.items():
        if label not in user_hits:
            state = "NOT BUILT"
            missed.append(label)
        elif user_hits[label] == 0:
            state = "MISSED"
            missed.append(label)
        else:
            state = f"hit {user_hits[label]}"
        print(f"cover {label:<32} {state:<12} {row}")
    unknown = sorted(set(user_hits) - set(wanted))
    for label in unknown:
        print(f"cover {label:<32} not in {args.cover_points}")
    hit = len(wanted) - len(missed)
    for label in known:
        if label not in wanted:
            print(f"cover {label:<32} listed as known missed but not in {args.cover_points}")
        elif label not in missed:
            print(f"cover {label:<32} now hit: take it off {args.known_missed}")
    known_missed = [label for label in missed if label in known]
    missed = [label for label in missed if label not in known]
    print(f"cover points: {hit} of {len(wanted)} hit, {len(known_missed)} missed as listed")

    failures = []
    if lt == 0:
        failures.append(f"no line points found under {args.rtl}")
    if line_percent < args.min_lines:
        failures.append(f"line coverage {line_percent:.1f}% is under {args.min_lines:.0f}%")
    if branch_percent < args.min_branches:
        failures.append(f"branch coverage {branch_percent:.1f}% is under {args.min_branches:.0f}%")
    if missed:
        failures.append(f"{len(missed)} cover points not hit: {' '.join(missed)}")
    if unknown:
        failures.append(f"cover points missing from the list: {' '.join(unknown)}")
    for failure in failures:
        print(f"FAIL {failure}")
    if not failures:
        print("PASS coverage")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
