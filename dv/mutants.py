#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants.tsv and check that each is caught by its test."""

import argparse
import concurrent.futures
import hashlib
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

import run_tests

COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "waiver"]
HEADER = "#" + "\t".join(COLUMNS)
PREAMBLE = """\
# Deliberate test bugs. Each row is planted only in a copy of rtl/ under the build folder, never in
# the product, and must make its test fail. A row leaves the table only if it does not build or its
# line is gone, and later draws only add rows.
"""
MAX_WAIVERS = 2

# unit test that should catch a fault in each file, by file name after rfdr_
UNIT_TESTS = [
    (r"fifo|skid|reset_sync", "common_stream"),
    (r"ram_", "common_ram_dense"),
    (r"crc32|framer", "framer_random"),
    (r"staging", "staging_random"),
    (r"regs", "regs_map"),
    (r"rings", "rings_traffic"),
    (r"fetch_dma", "fetch_dma"),
    (r"replay_dma", "replay_dma"),
    (r"sequencer|barrier_tracker", "sequencer_tracker"),
    (r"stripe_|lane_engine", "stripe_writer_mixed"),
    (r"space_mgr", "space_mgr_ring"),
    (r"scan", "scanner"),
    (r"top", "top_appends_sizes"),
]


def off_by_one(match):
    width, base = int(match[1]), match[2]
    value = int(match[3].replace("_", ""), 16 if base == "h" else 10)
    value = value + 1 if value + 1 < 2**width else value - 1
    return f"{width}'{base}{value:X}" if base == "h" else f"{width}'d{value}"


# fixed operator list; a drawn line takes one of those that apply, chosen from the seed
OPERATORS = [
    ("invert condition", r"\bif \((.*)\)( begin)?$", r"if (!(\1))\2"),
    ("== to !=", r" == ", " != "),
    ("!= to ==", r" != ", " == "),
    ("&& to ||", r" && ", " || "),
    ("|| to &&", r" \|\| ", " && "),
    ("< to <=", r" < ", " <= "),
    ("> to >=", r" > ", " >= "),
    ("+ to -", r" \+ ", " - "),
    ("- to +", r" - ", " + "),
    ("off by one", r"(?<=[ ({,])(\d+)'([dh])([0-9A-Fa-f_]+)\b", off_by_one),
    ("drop a term", r" (&&|\|\|) !?[\w.]+(\[[^\]]*\])?(?=[;)])", ""),
    ("drop negation", r"!(?=[A-Za-z_(])", ""),
    ("stuck 1'b1", r"1'b1", "1'b0"),
    ("stuck 1'b0", r"1'b0", "1'b1"),
    ("'0 to '1", r"'0\b", "'1"),
    ("stuck at zero", r"^((?:assign )?[\w.]+(?:\[[^\]]*\])*\s+<?=\s+)(?!(\d*'[bdh])?'?0+;)(.+);$",
     r"\1'0;"),
]
SKIPPED_LINE = re.compile(
    r"^\s*($|//|`|\$|module\b|endmodule\b|input\b|output\b|parameter\b|localparam\b|logic\b|"
    r"typedef\b|import\b|assert\b|assume\b|cover\b|default\b|end\b|begin\b|else\b|for\b|"
    r"function\b|endfunction\b)|begin\s*:\s*g")
ASSIGNMENT = re.compile(
    r"^(?:assign\s+)?([\w.]+(?:\[[^\]]*\])*)\s+<?=\s+(.*)$|^\.(\w+)\s*\((.*)\),?$")
CONTROL_NAME = re.compile(
    r"state|phase|valid|ready|busy|idle|done|running|stall|advance|grant|ack|push|pop|full|empty|"
    r"count|cnt|used|pending|credit|ptr|pointer|wrap|wait|flight|left|remain|_en\b", re.I)
COMPARE = re.compile(r" (==|!=|<|>|<=|>=) ")


class Mutant:
    def __init__(self, fields, number):
        fields = fields + [""] * (len(COLUMNS) - len(fields))
        self.id, self.file, line, self.kind, self.old, self.new, self.test, self.waiver = fields[:8]
        self.line = int(line)
        self.number = number


def read_table(path):
    mutants = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) < 7:
            sys.exit(f"{path}:{number}: expected {', '.join(COLUMNS)} separated by tabs")
        mutants.append(Mutant(fields, number))
    return mutants


def apply(mutant, root):
    """Write the mutated file under root; return an error text or None."""
    path = Path(root) / mutant.file
    if not path.exists():
        return f"{mutant.file} is gone"
    lines = path.read_text().splitlines(keepends=True)
    index = mutant.line - 1
    if not (0 <= index < len(lines) and lines[index].strip() == mutant.old):
        # the line may have moved, so look for exactly one line with the old text
        matches = [i for i, text in enumerate(lines) if text.strip() == mutant.old]
        if len(matches) != 1:
            return f"line {mutant.line} of {mutant.file} is gone"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + mutant.new + "\n"
    path.write_text("".join(lines))
    return None


def check(mutant, tests, build, timeout):
    """Apply one mutant to a copy and run its test; return (caught or waived, verdict)."""
    work = Path(build) / mutant.id
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, work / folder)
    error = apply(mutant, work)
    if error:
        return False, f"cannot apply: {error}"
    test = tests[mutant.test]
    binary, log = run_tests.build(work, test.testbench, work / "build")
    if binary is None:
        return False, f"does not build, see {log}"
    passed, reason, log = run_tests.run(test, binary, work / "build", timeout)
    if reason.startswith("time-out"):
        return False, f"survives, {reason} is no kill, see {log}"
    if not passed:
        return True, f"caught ({reason})"
    if mutant.waiver:
        return True, f"survives, waived: {mutant.waiver}"
    return False, f"survives, see {log}"


def run(args):
    table = Path(args.table)
    if not table.exists():
        print(f"{table} not found")
        print("0 passed, 1 failed")
        return 1
    mutants = read_table(table)
    if not mutants:
        print(f"no mutant rows in {table}")
        print("0 passed, 0 failed")
        return 0

    tests = run_tests.read_tests(args.tests)
    problems = {}
    for mutant in mutants:
        if mutant.test not in tests:
            problems[mutant.id] = f"test {mutant.test} is not in {args.tests}"
    if sum(1 for mutant in mutants if mutant.waiver) > MAX_WAIVERS:
        print(f"more than {MAX_WAIVERS} waived mutants in {table}")
        print("0 passed, 1 failed")
        return 1

    # every test used must pass on the unchanged design first
    baseline_tests = [tests[name] for name in sorted({m.test for m in mutants}) if name in tests]
    baseline = run_tests.run_all(".", baseline_tests, Path(args.build) / "baseline", args.jobs,
                                 args.timeout)
    for mutant in mutants:
        if mutant.test in baseline and not baseline[mutant.test][0]:
            problems[mutant.id] = f"test {mutant.test} fails without the mutant"

    # a mutant that hangs stops at ten times its test's own run time, and a time-out is no kill
    timeouts = {name: min(args.timeout, 60 + 10 * float(reason.split()[0]))
                for name, (passed, reason, _) in baseline.items() if passed}

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs // 2)) as pool:
        futures = {m.id: pool.submit(check, m, tests, Path(args.build).resolve(), timeouts[m.test])
                   for m in mutants if m.id not in problems}
        for mutant in mutants:
            if mutant.id in problems:
                results[mutant.id] = (False, problems[mutant.id])
            else:
                results[mutant.id] = futures[mutant.id].result()

    # a survivor listed in the known issues as mutant:<id> is reported but does not fail the run
    known = run_tests.read_known_issues(args.known)
    passed = failed = known_failed = 0
    for mutant in mutants:
        ok, verdict = results[mutant.id]
        reason = known.get(f"mutant:{mutant.id}")
        if not ok and reason:
            known_failed += 1
            print(f"known issue {mutant.id} {mutant.file}:{mutant.line} [{mutant.test}] {verdict}; "
                  f"listed as: {reason}")
            continue
        passed += ok
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} {mutant.id} {mutant.file}:{mutant.line} "
              f"[{mutant.test}] {verdict}")
    print(f"known issues: {known_failed} survivors listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def enum_names(text):
    """Names declared with an enum type, which cannot take a plain '0."""
    types = re.findall(r"typedef enum\b[^}]*\}\s*(\w+);", text)
    return {name for kind in types for name in re.findall(rf"\b{kind}\s+(?:\[[^\]]*\]\s*)*(\w+)", text)}


def target(text):
    return re.findall(r"\w+", re.sub(r"\[[^\]]*\]", "", text))[-1]


def operators(text, enums):
    """Indices of the operators that apply to the code part of a line."""
    code = text.partition("//")[0].rstrip()
    found = []
    for index, (name, pattern, _) in enumerate(OPERATORS):
        match = re.search(pattern, code)
        if match and not (name == "stuck at zero" and target(match[1]) in enums):
            found.append(index)
    return found


def mutate(text, index):
    code, marker, comment = text.partition("//")
    _, pattern, replacement = OPERATORS[index]
    new_code = re.sub(pattern, replacement, code.rstrip(), count=1)
    return new_code + code[len(code.rstrip()):] + marker + comment


def kind(text):
    """Control for conditions, compares and handshake, state, counter or pointer targets."""
    code = re.sub(r"^[\w']+\s*:\s*", "", text.partition("//")[0].strip())
    if re.match(r"(end\s+)?(else\s+)?(if|case|unique case|priority case)\b", code):
        return "control"
    match = ASSIGNMENT.match(code)
    name, value = (match[1] or match[3], match[2] or match[4]) if match else ("", code)
    counter = name and re.search(rf"\b{re.escape(name)}\s+[-+]", value)
    control = CONTROL_NAME.search(name) or COMPARE.search(value) or counter
    return "control" if control else "datapath"


def random_source(seed, name):
    """Bytes for shuf --random-source, fixed by the seed so that a draw can be repeated."""
    handle = tempfile.NamedTemporaryFile(prefix="mutants-", delete=False)
    handle.write(hashlib.shake_256(f"{seed}:{name}".encode()).digest(1 << 20))
    handle.close()
    return handle.name


def draw(args):
    table = Path(args.table)
    rows = read_table(table) if table.exists() else []
    taken = {(row.file, row.old) for row in rows}
    shared = "".join(Path(name).read_text() for name in Path(args.file_list).read_text().split()
                     if name.endswith("_pkg.sv"))
    candidates = {"control": [], "datapath": []}
    enums = {}
    for name in args.files:
        text = Path(name).read_text()
        enums[name] = enum_names(shared + text)
        for number, line in enumerate(text.splitlines(), 1):
            # assertions close every module and are not mutated
            if re.match(r"\s*// assertions", line):
                break
            # the reset test of every flop is left out, because any test catches it
            if not SKIPPED_LINE.match(line) and "rst_ni" not in line \
                    and operators(line.strip(), enums[name]) and (name, line.strip()) not in taken:
                candidates[kind(line)].append(f"{name}\t{number}")
    picked = []
    for group, lines in candidates.items():
        source = random_source(args.seed, group)
        command = ["shuf", "-n", str(args.count // 2), f"--random-source={source}"]
        try:
            picked += subprocess.run(command, input="\n".join(lines), capture_output=True,
                                     text=True, check=True).stdout.split()
        finally:
            os.unlink(source)

    next_number = 1 + max((int(row.id.lstrip("M")) for row in rows), default=0)
    previous = table.read_text() if table.exists() else ""
    with open(table, "w" if not rows else "a") as handle:
        if not rows:
            handle.write(PREAMBLE + HEADER + "\n")
        handle.write(f"# draw {1 + previous.count('# draw ')}: seed {args.seed}, "
                     f"{args.count // 2} of {len(candidates['control'])} control and "
                     f"{args.count // 2} of {len(candidates['datapath'])} datapath lines, "
                     f"shuf --random-source of SHAKE-256 of the seed and group\n")
        for name, number in zip(picked[::2], picked[1::2]):
            old = Path(name).read_text().splitlines()[int(number) - 1].strip()
            chooser = random.Random(f"{args.seed}:{name}:{number}")
            choice = chooser.choice(operators(old, enums[name]))
            unit = Path(name).stem.removeprefix("rfdr_")
            test = next(test for pattern, test in UNIT_TESTS if re.search(pattern, unit))
            handle.write("\t".join([f"M{next_number:02d}", name, number, kind(old), old,
                                    mutate(old, choice), test]) + "\n")
            next_number += 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants.tsv")
    commands = parser.add_subparsers(dest="command", required=True)
    run_parser = commands.add_parser("run", help="check every mutant in the table")
    run_parser.add_argument("--tests", default="dv/tests.list")
    run_parser.add_argument("--known", default="dv/known_issues.list")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--timeout", type=int, default=600)
    draw_parser = commands.add_parser("draw", help="append mutants on lines drawn with shuf")
    draw_parser.add_argument("--count", type=int, required=True, help="half control, half datapath")
    draw_parser.add_argument("--seed", required=True, help="recorded in the table")
    draw_parser.add_argument("--file-list", default="rtl/rfdr.f", help="packages are read from it")
    draw_parser.add_argument("files", nargs="+")
    args = parser.parse_args()
    return run(args) if args.command == "run" else draw(args)


if __name__ == "__main__":
    sys.exit(main())
