#!/usr/bin/env python3
"""Draws, applies and runs the one-line RTL mutants of dv/mutants/mutants.tsv."""

import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from pathlib import Path

TABLE_COLUMNS = ["id", "draw", "seed", "unit", "file", "line", "class", "operator", "test", "result",
                 "old", "new"]
TABLE_HEADER = [
    "# Greta-SC mutants. Every row is a deliberate test bug that make mutants applies to a copy of",
    "# the tree in the build folder. None of them is ever a switch or option of the product.",
    "# Written by dv/mutants/mutants.py draw; the result column is filled in from make mutants.",
]

# Units and the unit testbench that runs their RTL
UNIT_TESTS = {
    "collector": "unit-collector",
    "regfile": "unit-collector",
    "cta": "unit-cta",
    "decode": "unit-fe",
    "ifetch": "unit-fe",
    "sched": "unit-fe",
    "diverge": "unit-diverge",
    "exec": "unit-exec",
    "gang": "unit-gang",
    "lsu": "unit-lsu",
    "ras": "unit-ras",
}

# Generated constant table, never a candidate
EXCLUDED_FILES = {"rtl/exec/gsc_sfu_table.sv"}

# Binaries that a unit target leaves once its build has succeeded
UNIT_BINARIES = {
    "unit-collector": ["unit/collector/tb_collector"],
    "unit-cta": ["unit/cta/full/Vtb_cta", "unit/cta/reduced/Vtb_cta"],
    "unit-diverge": ["unit/diverge/obj/Vtb_diverge"],
    "unit-exec": ["unit/exec/Vtb_exec"],
    "unit-fe": ["unit/fe/tb_decode_instr/tb_decode_instr", "unit/fe/tb_ifetch/tb_ifetch",
                "unit/fe/tb_issue/tb_issue"],
    "unit-gang": ["unit/gang/obj/Vtb_gang"],
    "unit-lsu": ["unit/lsu/obj/Vtb_gsc_lsu"],
    "unit-ras": ["unit/ras/Vtb_ras"],
}

CONTROL_WORDS = re.compile(
    r"state|valid|ready|vld|rdy|grant|gnt|req|arb|prio|order|oldest|age|count|cnt|ptr|head|tail|"
    r"credit|busy|stall|full|empty|pending|fire|push|pop|idle|wait|lock|done|hold|issue|kill|flush|"
    r"replay|ack|enable|_en\b|\ben_|_we\b|\bwe_|select|sel\b|turn|last|first|retire|accept|phase|"
    r"outstanding|pick|free|alloc",
    re.IGNORECASE)
ENABLE_WORDS = re.compile(
    r"(^|_)(valid|ready|en|enable|we|grant|gnt|fire|push|pop|stall|kill|hold|done|ack|busy|flush|"
    r"replay|accept|start|go|set|clear|write|read)(_[ioqd])?$", re.IGNORECASE)
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule|import\b|package\b|endpackage|localparam\b|parameter\b|"
    r"typedef\b|input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|genvar\b|function\b|"
    r"endfunction|task\b|endtask|end\s*(:\s*\w+)?\s*$|end\s+else\s*(begin)?\s*$|begin\b|"
    r"else\s*$|else\s+begin|case\b|unique\b|"
    r"endcase|always|generate|endgenerate|for\s*\(|\)|\.\w+\s*\(\s*\w*\s*\)\s*,?\s*$|"
    r"default\s*:\s*(begin)?\s*$|.*\brst_ni\b|.*\t|.*begin\s*:\s*g_)")
SIMPLE = r"[!~]?[A-Za-z_][\w.]*(?:\[[^\[\]]*\])*"
NUMBER = re.compile(r"(?<![\w'\[:])(\d+)?'([dh])([0-9a-fA-F_]+)\b|(?<![\w'.\[:])(\d+)(?![\w'.\]:])")


def unit_of(path):
    return path.split("/")[1]


def candidate_files(root):
    files = []
    for path in sorted((root / "rtl").rglob("*.sv")):
        rel = path.relative_to(root).as_posix()
        unit = unit_of(rel)
        if unit in UNIT_TESTS and rel not in EXCLUDED_FILES:
            files.append(rel)
    return files


def code_lines(text):
    """Yields (number, line) for lines outside comments and simulation-only blocks."""
    depth = 0
    in_comment = False
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if in_comment:
            if "*/" in stripped:
                in_comment = False
            continue
        if stripped.startswith("/*") and "*/" not in stripped:
            in_comment = True
            continue
        if re.match(r"`(ifndef\s+SYNTHESIS|ifdef\s+GSC_FAULT_INJECT)", stripped):
            depth += 1
            continue
        if depth and re.match(r"`ifn?def", stripped):
            depth += 1
            continue
        if depth and stripped.startswith("`endif"):
            depth -= 1
            continue
        if depth or SKIP_LINE.match(line):
            continue
        if re.search(r"\$\w+|\bassert\b|\bassume\b|\bcover\b", line):
            continue
        yield number, line


def split_comment(line):
    index = line.find("//")
    return (line, "") if index < 0 else (line[:index], line[index:])


def balanced_condition(code):
    """Span of the condition of an if on this line, or None."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end()
    depth = 1
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return start, index
    return None


def op_inverted_condition(code):
    span = balanced_condition(code)
    if not span:
        return None
    start, end = span
    return code[:start] + "!(" + code[start:end] + ")" + code[end:]


def op_swapped_operands(code):
    ternary = re.search(r"\?\s*(" + SIMPLE + r"|\d*'[dhb][0-9a-fA-F_]+|\d+)\s*:\s*(" + SIMPLE +
                        r"|\d*'[dhb][0-9a-fA-F_]+|\d+)(?=\s*[;),])", code)
    if ternary and ternary.group(1) != ternary.group(2):
        return (code[:ternary.start(1)] + ternary.group(2) + code[ternary.end(1):ternary.start(2)] +
                ternary.group(1) + code[ternary.end(2):])
    binary = re.search(r"(?<![\w\]\)])(" + SIMPLE + r")\s+(-|<|>)\s+(" + SIMPLE + r")(?![\w\[(.'])", code)
    if binary and binary.group(1) != binary.group(3) and not binary.group(1).startswith(("!", "~")):
        if binary.group(2) == "<" and not balanced_condition(code):
            return None
        return (code[:binary.start(1)] + binary.group(3) + " " + binary.group(2) + " " +
                binary.group(1) + code[binary.end(3):])
    return None


def op_off_by_one(code):
    for match in NUMBER.finditer(code):
        if code[:match.start()].count("[") > code[:match.start()].count("]"):
            continue

        # A constant inside a cast width only resizes the cast
        if re.match(r"[^()]*\)'", code[match.end():]):
            continue
        if match.group(4) is not None:
            value = int(match.group(4))
            return code[:match.start()] + str(value + 1) + code[match.end():]
        width, base, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
        value = int(digits, 10 if base == "d" else 16)
        limit = (1 << int(width)) - 1 if width else None
        value = value - 1 if limit is not None and value == limit else value + 1
        text = str(value) if base == "d" else format(value, "x")
        return code[:match.start()] + (width or "") + "'" + base + text + code[match.end():]
    return None


def op_dropped_term(code):
    match = re.search(r"(?<=[\w\])])(\s*(&&|\|\||&|\||\+|\^)\s*" + SIMPLE + r")(?![\w\[(.'])", code)
    if not match:
        return None
    return code[:match.start(1)] + code[match.end(1):]


def op_changed_comparison(code):
    for pattern, replacement in ((r"(?<![!=<>])==(?!=)", "!="), (r"!=(?!=)", "=="),
                                 (r"(?<![<>=!])>=", ">"), (r"(?<![-=>])>(?![>=])", ">=")):
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():]

    # Outside a condition a <= is an assignment
    span = balanced_condition(code)
    if not span:
        return None
    condition = code[span[0]:span[1]]
    match = re.search(r"(?<![<=])<(?![<=])", condition)
    if match:
        start = span[0] + match.start()
        return code[:start] + "<=" + code[start + 1:]
    match = re.search(r"(?<![<=])<=(?!=)", condition)
    if match:
        start = span[0] + match.start()
        return code[:start] + "<" + code[start + 2:]
    return None


def op_stuck_enable(code):
    span = balanced_condition(code)
    if span and CONTROL_WORDS.search(code[span[0]:span[1]]):
        return code[:span[0]] + "1'b1" + code[span[1]:]
    match = re.match(r"(\s*(?:assign\s+)?([\w.\[\]]+)\s*(?:<=|=)\s*)(.+?)(;\s*)$", code)
    name = re.sub(r"\[.*", "", match.group(2)).split(".")[-1] if match else ""
    if match and ENABLE_WORDS.search(name) and match.group(3).strip() not in ("1'b1", "'1"):
        return match.group(1) + "1'b1" + match.group(4)
    return None


# The fixed list of operators, in the order used for the seeded choice
OPERATORS = [
    ("inverted condition", op_inverted_condition),
    ("swapped operands", op_swapped_operands),
    ("off-by-one constant", op_off_by_one),
    ("dropped term", op_dropped_term),
    ("changed comparison", op_changed_comparison),
    ("stuck enable", op_stuck_enable),
]


def mutations(line):
    code, comment = split_comment(line)
    found = []
    for name, operator in OPERATORS:
        new = operator(code)
        if new is not None and new != code:
            found.append((name, new + comment))
    return found


def classify(line):
    return "control" if CONTROL_WORDS.search(split_comment(line)[0]) else "datapath"


def random_bytes(seed, size):
    """Deterministic random stream for shuf: SHA-256 in counter mode over the seed."""
    blocks = []
    for counter in range((size + 31) // 32):
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return b"".join(blocks)[:size]


def shuf(items, count, seed):
    with tempfile.NamedTemporaryFile() as source:
        source.write(random_bytes(seed, 1 << 20))
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True,
                                check=True)
    return result.stdout.split()


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(TABLE_COLUMNS, fields)))
    return rows


def write_table(path, rows):
    lines = TABLE_HEADER + ["\t".join(TABLE_COLUMNS)]
    for row in rows:
        lines.append("\t".join(row[column] for column in TABLE_COLUMNS))
    path.write_text("\n".join(lines) + "\n")


def draw(args):
    root = Path(args.root)
    table = Path(args.table)
    rows = read_table(table)
    if rows and not args.append:
        sys.exit("the table already holds a draw: later draws only add rows (--append)")
    taken = {(row["file"], row["old"]) for row in rows}
    pools = {"control": [], "datapath": []}
    texts = {}
    for rel in candidate_files(root):
        for number, line in code_lines((root / rel).read_text()):
            if (rel, line.strip()) in taken or not mutations(line):
                continue
            key = f"{rel}:{number}"
            texts[key] = line
            pools[classify(line)].append(key)
    draw_number = 1 + max((int(row["draw"]) for row in rows), default=0)
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    control = getattr(args, "control", None)
    control = args.count // 2 if control is None else control
    picked = (shuf(pools["control"], control, f"{args.seed}:control") +
              shuf(pools["datapath"], args.count - control, f"{args.seed}:datapath"))
    for key in picked:
        rel, number = key.rsplit(":", 1)
        line = texts[key]
        options = mutations(line)
        choice = int(hashlib.sha256(f"{args.seed}:{key}".encode()).hexdigest(), 16) % len(options)
        operator, new = options[choice]
        unit = unit_of(rel)
        rows.append({
            "id": f"{next_id:02d}", "draw": str(draw_number), "seed": str(args.seed), "unit": unit,
            "file": rel, "line": number, "class": classify(line), "operator": operator,
            "test": UNIT_TESTS[unit], "result": "not run", "old": line.strip(), "new": new.strip(),
        })
        next_id += 1
    write_table(table, rows)
    print(f"draw {draw_number}: {len(picked)} rows from {len(pools['control'])} control and "
          f"{len(pools['datapath'])} datapath lines, seed {args.seed}")


def find_row(table, mutant_id):
    for row in read_table(Path(table)):
        if row["id"] == mutant_id:
            return row
    sys.exit(f"no mutant {mutant_id}")


def apply(row, tree):
    """Replaces the row's old text in the copy; returns a note, or None where the line is gone."""
    path = Path(tree) / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().split("\n")
    number = int(row["line"])
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return None
    index = number - 1 if number - 1 in matches else min(matches, key=lambda i: abs(i - number + 1))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return "" if index == number - 1 else f"line moved to {index + 1}"


def copy_tree(source, destination):
    if destination.exists():
        shutil.rmtree(destination)
    skipped = {source / "build", source / ".git", Path(os.path.abspath(destination)).parents[1]}

    def ignore(folder, names):
        return [name for name in names if Path(folder, name) in skipped]

    shutil.copytree(source, destination, ignore=ignore, symlinks=True)


def run_test(test, tree, build, timeout, log):
    """Returns survived, killed, build error or time-out."""
    command = ["make", "--no-print-directory", f"BUILD={build}", "JOBS=2", "TOP_JOBS=2"]
    if test.startswith("top:"):
        name = test[len("top:"):]
        binary = build / "top" / "gsc_sim"
        steps = [command + ["build-top"], [str(binary), "--test", name, "--seed", "1"]]
        binaries = [binary]
    else:
        steps = [command + [test]]
        binaries = [build / path for path in UNIT_BINARIES[test]]
    # The sub-make must not pick up the options and variables of the make that called us
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    deadline = time.monotonic() + timeout
    status = 0
    for step in steps:
        remaining = deadline - time.monotonic()
        process = subprocess.Popen(step, cwd=tree, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=environment)
        try:
            status = process.wait(timeout=max(remaining, 1))
        except subprocess.TimeoutExpired:
            # The simulator runs below make and the shell, so the whole group goes
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "time-out"
        if status != 0:
            break
    if not all(path.exists() for path in binaries):
        return "build error"
    if status == 0 and test.startswith("top:"):
        log.flush()
        text = Path(log.name).read_text(errors="replace")
        status = 0 if re.search(r"^PASS ", text, re.MULTILINE) else 1
    return "survived" if status == 0 else "killed"


def run(args):
    row = find_row(args.table, args.id)
    work = Path(args.build).resolve() / row["id"]
    tree = work / "tree"
    copy_tree(Path(args.root).resolve(), tree)
    note = apply(row, tree)
    test = args.test or row["test"]
    outcome_file = work / "outcome"
    if note is None:
        outcome = "line gone"
    else:
        with open(work / "run.log", "w") as log:
            outcome = run_test(test, tree, tree / "build", args.timeout, log)
        if outcome in ("killed", "survived"):
            shutil.rmtree(tree / "build", ignore_errors=True)
    outcome_file.write_text(f"{row['id']}\t{test}\t{outcome}\t{note or ''}\n")
    print(f"mutant {row['id']} {row['file']}:{row['line']} {test}: {outcome}", flush=True)


def report(args):
    rows = read_table(Path(args.table))
    passed = failed = known = 0
    for row in rows:
        outcome_file = Path(args.build) / row["id"] / "outcome"
        if not outcome_file.exists():
            test, outcome, note = row["test"], "not run", ""
        else:
            _, test, outcome, note = outcome_file.read_text().rstrip("\n").split("\t")
        recorded = row["result"].split(" ")[0]

        # Like a known failure, a recorded survivor is reported but does not fail the run
        if outcome == "killed" or recorded in ("waived", "equivalent"):
            status = "PASS"
            passed += 1
        elif recorded in ("survived", "time-out") and outcome in ("survived", "time-out"):
            status = "KNOWN"
            known += 1
        else:
            status = "FAIL"
            failed += 1
        print(f"{status} mutant {row['id']} {row['unit']:9} {row['file']}:{row['line']} "
              f"{test}: {outcome}{' (' + note + ')' if note else ''}")
        if args.record and outcome != "not run" and recorded not in ("waived", "equivalent"):
            row["result"] = outcome
            row["test"] = test
    if args.record:
        write_table(Path(args.table), rows)
    if any(row["result"] in ("line gone", "build error") for row in rows):
        print("rows whose line is gone or that do not build leave the table: mutants.py refresh")
    print(f"{known} known survivors, listed in the table")
    print(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


def refresh(args):
    """Drops rows whose line is gone and tops the table up with a later draw."""
    table = Path(args.table)
    rows = read_table(table)
    root = Path(args.root)
    kept = []
    for row in rows:
        path = root / row["file"]
        present = path.exists() and any(line.strip() == row["old"]
                                        for line in path.read_text().splitlines())
        if present and row["result"] != "build error":
            kept.append(row)
        else:
            print(f"row {row['id']} leaves the table: {row['file']}:{row['line']} "
                  f"{'does not build' if present else 'line gone'}")
    missing = len(rows) - len(kept)
    write_table(table, kept)

    # Replacements keep the control and datapath split of the rows they replace
    if missing:
        args.control = sum(row["class"] == "control" for row in rows) - sum(
            row["class"] == "control" for row in kept)
        args.count = missing
        args.append = True
        draw(args)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--root", default=".")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="draw rows into the table")
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--append", action="store_true", help="add a later draw")
    refresh_parser = commands.add_parser("refresh", help="replace rows whose line is gone")
    refresh_parser.add_argument("--seed", type=int, required=True)
    commands.add_parser("ids", help="print the mutant ids")
    run_parser = commands.add_parser("run", help="apply one mutant to a copy and run its test")
    run_parser.add_argument("id")
    run_parser.add_argument("--build", required=True)
    run_parser.add_argument("--timeout", type=int, default=480)
    run_parser.add_argument("--test", help="run another test than the row names")
    report_parser = commands.add_parser("report", help="sum up the outcomes of a run")
    report_parser.add_argument("--build", required=True)
    report_parser.add_argument("--record", action="store_true", help="write outcomes into the table")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
    elif args.command == "refresh":
        refresh(args)
    elif args.command == "ids":
        print(" ".join(row["id"] for row in read_table(Path(args.table))))
    elif args.command == "run":
        run(args)
    else:
        sys.exit(report(args))


if __name__ == "__main__":
    main()
