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

COLUMNS = ["id", "draw", "seed", "unit", "file", "line", "class", "operator", "test", "result", "old",
           "new"]
HEADER = [
    "# Greta-SC mutants. Every row is a deliberate test bug that make mutants applies to a copy of",
    "# the tree in the build folder. None of them is ever a switch or option of the product.",
    "# Written by dv/mutants/mutants.py draw; the result column is filled in from make mutants.",
]

# Unit testbench of each unit, and the binaries its target builds
UNIT_TESTS = {
    "collector": "unit-collector", "regfile": "unit-collector", "cta": "unit-cta",
    "decode": "unit-fe", "ifetch": "unit-fe", "sched": "unit-fe", "diverge": "unit-diverge",
    "exec": "unit-exec", "gang": "unit-gang", "lsu": "unit-lsu", "ras": "unit-ras",
}
BINARIES = {
    "unit-collector": ["unit/collector/tb_collector"],
    "unit-cta": ["unit/cta/full/Vtb_cta", "unit/cta/reduced/Vtb_cta"],
    "unit-diverge": ["unit/diverge/obj/Vtb_diverge"],
    "unit-exec": ["unit/exec/Vtb_exec"],
    "unit-fe": ["unit/fe/tb_decode_instr/tb_decode_instr", "unit/fe/tb_ifetch/tb_ifetch",
                "unit/fe/tb_issue/tb_issue", "unit/fe/tb_decode_lsplit/tb_decode_lsplit"],
    "unit-gang": ["unit/gang/obj/Vtb_gang"],
    "unit-lsu": ["unit/lsu/obj/Vtb_gsc_lsu"],
    "unit-ras": ["unit/ras/Vtb_ras"],
}

# Generated constant table, never drawn
EXCLUDED = {"rtl/exec/gsc_sfu_table.sv"}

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
CONSTANT = SIMPLE + r"|\d*'[dhb][0-9a-fA-F_]+|\d+"
NUMBER = re.compile(r"(?<![\w'\[:])(\d+)?'([dh])([0-9a-fA-F_]+)\b|(?<![\w'.\[:])(\d+)(?![\w'.\]:])")


def code_lines(text):
    """Yields (number, line) for lines outside comments and simulation-only blocks."""
    depth = 0
    in_comment = False
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if in_comment:
            in_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*") and "*/" not in stripped:
            in_comment = True
        elif re.match(r"`(ifndef\s+SYNTHESIS|ifdef\s+GSC_FAULT_INJECT)", stripped) or (
                depth and re.match(r"`ifn?def", stripped)):
            depth += 1
        elif depth and stripped.startswith("`endif"):
            depth -= 1
        elif not depth and not SKIP_LINE.match(line) and not re.search(
                r"\$\w+|\bassert\b|\bassume\b|\bcover\b", line):
            yield number, line


def condition(code):
    """Span of the condition of an if on this line, or None."""
    match = re.search(r"\bif\s*\(", code)
    depth = 1
    for index in range(match.end(), len(code)) if match else ():
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return match.end(), index
    return None


def inverted_condition(code):
    span = condition(code)
    return span and code[:span[0]] + "!(" + code[span[0]:span[1]] + ")" + code[span[1]:]


def swapped_operands(code):
    ternary = re.search(r"\?\s*(" + CONSTANT + r")\s*:\s*(" + CONSTANT + r")(?=\s*[;),])", code)
    if ternary and ternary.group(1) != ternary.group(2):
        return (code[:ternary.start(1)] + ternary.group(2) + code[ternary.end(1):ternary.start(2)] +
                ternary.group(1) + code[ternary.end(2):])
    binary = re.search(r"(?<![\w\]\)])(" + SIMPLE + r")\s+(-|<|>)\s+(" + SIMPLE + r")(?![\w\[(.'])", code)
    if (not binary or binary.group(1) == binary.group(3) or binary.group(1).startswith(("!", "~"))
            or (binary.group(2) == "<" and not condition(code))):
        return None
    return (code[:binary.start(1)] + binary.group(3) + " " + binary.group(2) + " " + binary.group(1) +
            code[binary.end(3):])


def off_by_one(code):
    for match in NUMBER.finditer(code):
        before = code[:match.start()]

        # A constant inside an index or a cast width only resizes or selects
        if before.count("[") > before.count("]") or re.match(r"[^()]*\)'", code[match.end():]):
            continue
        if match.group(4) is not None:
            return before + str(int(match.group(4)) + 1) + code[match.end():]
        width, base, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
        value = int(digits, 10 if base == "d" else 16)
        value += -1 if width and value == (1 << int(width)) - 1 else 1
        text = str(value) if base == "d" else format(value, "x")
        return before + (width or "") + "'" + base + text + code[match.end():]
    return None


def dropped_term(code):
    match = re.search(r"(?<=[\w\])])(\s*(&&|\|\||&|\||\+|\^)\s*" + SIMPLE + r")(?![\w\[(.'])", code)
    return match and code[:match.start(1)] + code[match.end(1):]


def changed_comparison(code):
    for pattern, replacement in ((r"(?<![!=<>])==(?!=)", "!="), (r"!=(?!=)", "=="),
                                 (r"(?<![<>=!])>=", ">"), (r"(?<![-=>])>(?![>=])", ">=")):
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():]

    # Outside a condition a <= is an assignment
    span = condition(code)
    for pattern, replacement in ((r"(?<![<=])<(?![<=])", "<="), (r"(?<![<=])<=(?!=)", "<")):
        match = span and re.search(pattern, code[span[0]:span[1]])
        if match:
            start = span[0] + match.start()
            return code[:start] + replacement + code[start + len(match.group()):]
    return None


def stuck_enable(code):
    span = condition(code)
    if span and CONTROL_WORDS.search(code[span[0]:span[1]]):
        return code[:span[0]] + "1'b1" + code[span[1]:]
    match = re.match(r"(\s*(?:assign\s+)?([\w.\[\]]+)\s*(?:<=|=)\s*)(.+?)(;\s*)$", code)
    if (match and ENABLE_WORDS.search(re.sub(r"\[.*", "", match.group(2)).split(".")[-1])
            and match.group(3).strip() not in ("1'b1", "'1")):
        return match.group(1) + "1'b1" + match.group(4)
    return None


# The fixed list, in the order of the seeded choice
OPERATORS = [
    ("inverted condition", inverted_condition),
    ("swapped operands", swapped_operands),
    ("off-by-one constant", off_by_one),
    ("dropped term", dropped_term),
    ("changed comparison", changed_comparison),
    ("stuck enable", stuck_enable),
]


def mutations(line):
    code, comment = (line.split("//", 1)[0], "//" + line.split("//", 1)[1]) if "//" in line else (line, "")
    found = []
    for name, operator in OPERATORS:
        new = operator(code)
        if new and new != code:
            found.append((name, new + comment))
    return found


def classify(line):
    return "control" if CONTROL_WORDS.search(line.split("//", 1)[0]) else "datapath"


def shuf(items, count, seed):
    """shuf -n with a SHA-256 counter stream of the seed as its random source."""
    stream = b"".join(hashlib.sha256(f"{seed}:{counter}".encode()).digest()
                      for counter in range((1 << 20) // 32))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True,
                                check=True)
    return result.stdout.split()


def read_table(path):
    rows = []
    for line in path.read_text().splitlines() if path.exists() else []:
        if line and not line.startswith("#") and not line.startswith("id\t"):
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(path, rows):
    lines = HEADER + ["\t".join(COLUMNS)] + ["\t".join(str(row[key]) for key in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def draw(args, rows, control=None):
    if rows and not args.append:
        sys.exit("the table already holds a draw: later draws only add rows (--append)")
    taken = {(row["file"], row["old"]) for row in rows}
    pools = {"control": [], "datapath": []}
    texts = {}
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        rel = path.relative_to(ROOT).as_posix()
        if rel.split("/")[1] not in UNIT_TESTS or rel in EXCLUDED:
            continue
        for number, line in code_lines(path.read_text()):
            if (rel, line.strip()) not in taken and mutations(line):
                texts[f"{rel}:{number}"] = line
                pools[classify(line)].append(f"{rel}:{number}")
    draw_number = 1 + max((int(row["draw"]) for row in rows), default=0)
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    control = args.count // 2 if control is None else control
    picked = (shuf(pools["control"], control, f"{args.seed}:control") +
              shuf(pools["datapath"], args.count - control, f"{args.seed}:datapath"))
    for key in picked:
        rel, number = key.rsplit(":", 1)
        options = mutations(texts[key])
        choice = int(hashlib.sha256(f"{args.seed}:{key}".encode()).hexdigest(), 16) % len(options)
        unit = rel.split("/")[1]
        rows.append({
            "id": f"{next_id:02d}", "draw": str(draw_number), "seed": str(args.seed), "unit": unit,
            "file": rel, "line": number, "class": classify(texts[key]),
            "operator": options[choice][0], "test": UNIT_TESTS[unit], "result": "not run",
            "old": texts[key].strip(), "new": options[choice][1].strip(),
        })
        next_id += 1
    write_table(args.table, rows)
    print(f"draw {draw_number}: {len(picked)} rows from {len(pools['control'])} control and "
          f"{len(pools['datapath'])} datapath lines, seed {args.seed}")


def refresh(args, rows):
    """Moves rows to the line that now holds their text, drops rows whose line is gone or that do
    not build, and tops the table up."""
    kept = []
    for row in rows:
        path = ROOT / row["file"]
        numbers = [number for number, line in code_lines(path.read_text()) if line.strip() == row["old"]] \
            if path.exists() else []
        present = bool(numbers)
        if present and row["result"] != "build error":
            # A row whose text moved follows it to the nearest line that holds it
            row["line"] = str(min(numbers, key=lambda number: abs(number - int(row["line"]))))
            kept.append(row)
        else:
            print(f"row {row['id']} leaves the table: {row['file']}:{row['line']} "
                  f"{'does not build' if present else 'line gone'}")
    write_table(args.table, kept)

    # Replacements keep the control and datapath split of the rows they replace
    if len(kept) < len(rows):
        args.count, args.append = len(rows) - len(kept), True
        draw(args, kept, sum(row["class"] == "control" for row in rows) -
             sum(row["class"] == "control" for row in kept))


def run_step(step, tree, log, limit):
    """Exit status of one step, or None when it ran past its wall-clock limit."""

    # The sub-make must not pick up the options and variables of the make that called us
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}

    # Mutants of one test differ in one module, so the compiler cache serves
    # the objects of every other module
    if shutil.which("ccache"):
        environment.setdefault("OBJCACHE", "ccache")
        environment.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        environment.setdefault("CCACHE_BASEDIR", str(ROOT))
        environment.setdefault("CCACHE_NOHASHDIR", "true")
    log.write(f"$ {' '.join(step)}\n")
    log.flush()
    started = time.monotonic()
    process = subprocess.Popen(step, cwd=tree, stdout=log, stderr=subprocess.STDOUT,
                               start_new_session=True, env=environment)
    try:
        status = process.wait(timeout=limit)
    except subprocess.TimeoutExpired:
        # The simulator runs below make and the shell, so the whole group goes
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        status = None
    log.write(f"$ {time.monotonic() - started:.0f} s, exit {status}\n")
    log.flush()
    return status


def seed_build(test, tree, reference):
    """Copies the unmutated build of the test into the mutant tree.

    Times are kept, so make rebuilds only the binaries that read the mutated
    file."""
    if test.startswith("equiv:") or reference is None:
        return
    folders = {"top"} if test.startswith("top:") else {"/".join(path.split("/")[:2]) for path in BINARIES[test]}
    for folder in sorted(folders):
        source = reference / folder
        if source.is_dir():
            shutil.copytree(source, tree / "build" / folder, symlinks=True, dirs_exist_ok=True)


def run_test(test, tree, log, limits):
    """Returns the outcome (killed, survived, equivalent, undecided, build error or
    not run) and a note."""
    build = tree / "build"

    # Without inlining each module keeps C++ files of its own, which stay the
    # same in a mutant unless the module holds the mutated line
    command = ["make", "--no-print-directory", f"BUILD={build}", "JOBS=2", "TOP_JOBS=2",
               f"VERILATOR={limits.verilator} -fno-inline"]
    if test.startswith("equiv:"):
        # The mutant tree is the gate and this tree the gold
        build.mkdir(parents=True, exist_ok=True)
        config = (ROOT / test[6:]).read_text().replace("@GOLD@", str(ROOT)).replace("@GATE@", str(tree))
        (build / "equiv.eqy").write_text(config)
        status = run_step(["eqy", "-f", "-j", "2", "-d", str(build / "equiv"), str(build / "equiv.eqy")],
                          tree, log, limits.run_limit)
        if status is None:
            return "not run", f"proof ran past {limits.run_limit} s"
        text = Path(log.name).read_text(errors="replace")
        if status == 0 and "DONE (PASS" in text:
            return "equivalent", ""
        return ("survived", "") if "DONE (FAIL" in text else ("undecided", "")

    if test.startswith("top:"):
        binaries = [build / "top" / "gsc_sim"]
        build_step = command + ["build-top"]
        run = [str(binaries[0]), "--test", test[4:], "--seed", "1"]
    else:
        binaries = [build / path for path in BINARIES[test]]
        build_step = command + [str(path) for path in binaries]
        run = command + [test]

    # The build has its own limit. The run ends by the testbench's cycle
    # watchdog, and its wall-clock limit only stops a run that hangs anyway.
    status = run_step(build_step, tree, log, limits.build_limit)
    if status is None:
        return "not run", f"build ran past {limits.build_limit} s"
    if status != 0 or not all(path.exists() for path in binaries):
        return "build error", ""
    status = run_step(run, tree, log, limits.run_limit)
    if status is None:
        return "not run", f"run went past {limits.run_limit} s"
    if status == 0 and test.startswith("top:"):
        status = 0 if re.search(r"^PASS ", Path(log.name).read_text(errors="replace"), re.MULTILINE) else 1
    return ("survived" if status == 0 else "killed"), ""


def run(args, rows):
    row = next((row for row in rows if row["id"] == args.id), None) or sys.exit(f"no mutant {args.id}")
    work = args.build.resolve() / row["id"]
    tree = work / "tree"
    if tree.exists():
        shutil.rmtree(tree)
    skipped = {ROOT / "build", ROOT / ".git", work.parent}
    shutil.copytree(ROOT, tree, symlinks=True,
                    ignore=lambda folder, names: [name for name in names if Path(folder, name) in skipped])
    seed_build(row["test"], tree, args.reference)

    # A moved line is found by its text, the nearest copy to the recorded line
    path = tree / row["file"]
    lines = path.read_text().split("\n") if path.exists() else []
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    target = int(row["line"]) - 1
    if not matches:
        outcome, note = "line gone", ""
    else:
        index = target if target in matches else min(matches, key=lambda i: abs(i - target))
        lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
        path.write_text("\n".join(lines))
        moved = "" if index == target else f"line moved to {index + 1}"
        started = time.monotonic()
        with open(work / "run.log", "w") as log:
            outcome, note = run_test(row["test"], tree, log, args)
        note = "; ".join(text for text in (moved, note, f"{time.monotonic() - started:.0f} s") if text)
        if outcome in ("killed", "survived", "equivalent"):
            shutil.rmtree(tree / "build", ignore_errors=True)
    (work / "outcome").write_text(f"{row['id']}\t{row['test']}\t{outcome}\t{note}\n")
    print(f"mutant {row['id']} {row['file']}:{row['line']} {row['test']}: {outcome}"
          f"{' (' + note + ')' if note else ''}", flush=True)


def report(args, rows):
    passed = failed = known = 0
    for row in rows:
        outcome_file = args.build / row["id"] / "outcome"
        test, outcome, note = row["test"], "not run", ""
        if outcome_file.exists():
            _, test, outcome, note = outcome_file.read_text().rstrip("\n").split("\t")
        recorded = row["result"].split(" ")[0]

        # Like a known failure, a recorded survivor is reported but does not fail the run
        if outcome == "killed" or recorded == "waived" or (recorded == "equivalent" and outcome == "equivalent"):
            status = "PASS"
            passed += 1
        elif recorded == "survived" and outcome == "survived":
            status = "KNOWN"
            known += 1
        else:
            status = "FAIL"
            failed += 1
        print(f"{status} mutant {row['id']} {row['unit']:9} {row['file']}:{row['line']} "
              f"{test}: {outcome}{' (' + note + ')' if note else ''}")
        if args.record and outcome not in ("not run", "undecided") and recorded not in ("waived", "equivalent"):
            row["result"], row["test"] = outcome, test
    if args.record:
        write_table(args.table, rows)
    if any(row["result"] in ("line gone", "build error") for row in rows):
        print("rows whose line is gone or that do not build leave the table: mutants.py refresh")
    print(f"{known} known survivors, listed in the table")
    print(f"mutants: {passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


ROOT = Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=ROOT / "dv/mutants/mutants.tsv")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("draw", help="draw rows into the table")
    command.add_argument("--seed", type=int, required=True)
    command.add_argument("--count", type=int, default=30)
    command.add_argument("--append", action="store_true", help="add a later draw")
    command.set_defaults(action=draw)
    command = commands.add_parser("refresh", help="replace rows whose line is gone")
    command.add_argument("--seed", type=int, required=True)
    command.set_defaults(action=refresh)
    command = commands.add_parser("ids", help="print the mutant ids")
    command.set_defaults(action=lambda args, rows: print(" ".join(row["id"] for row in rows)))
    command = commands.add_parser("binaries", help="print the unit test binaries the rows build")
    command.set_defaults(action=lambda args, rows: print(" ".join(sorted(
        {path for row in rows if row["test"] in BINARIES for path in BINARIES[row["test"]]}))))
    command = commands.add_parser("run", help="apply one mutant to a copy and run its test")
    command.add_argument("id")
    command.add_argument("--build", type=Path, required=True)
    command.add_argument("--build-limit", type=int, default=2400, help="wall-clock seconds for the build")
    command.add_argument("--run-limit", type=int, default=1200, help="wall-clock seconds for the run")
    command.add_argument("--reference", type=Path, help="build folder of the unmutated tree")
    command.add_argument("--verilator", default="verilator", help="Verilator command")
    command.set_defaults(action=run)
    command = commands.add_parser("report", help="sum up the outcomes of a run")
    command.add_argument("--build", type=Path, required=True)
    command.add_argument("--record", action="store_true", help="write outcomes into the table")
    command.set_defaults(action=report)
    args = parser.parse_args()
    args.action(args, read_table(args.table))


if __name__ == "__main__":
    main()
