#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants.tsv and check that each is caught by its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

import run_tests

COLUMNS = ["id", "file", "line", "old", "new", "test", "waiver"]
HEADER = "#" + "\t".join(COLUMNS)
MAX_WAIVERS = 2

# fixed operator list, tried in this order on the code part of a drawn line
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"!(?=[A-Za-z_(])", ""),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'0\b", "'1"),
]
SKIPPED_LINE = re.compile(
    r"^\s*($|//|`|module\b|endmodule\b|input\b|output\b|parameter\b|localparam\b|logic\b|"
    r"typedef\b|import\b|assert\b|assume\b|cover\b|default\b|end\b|begin\b|else\b)")


class Mutant:
    def __init__(self, fields, number):
        fields = fields + [""] * (len(COLUMNS) - len(fields))
        self.id, self.file, line, self.old, self.new, self.test, self.waiver = fields[:7]
        self.line = int(line)
        self.number = number


def read_table(path):
    mutants = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) < 6:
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

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs // 2)) as pool:
        futures = {m.id: pool.submit(check, m, tests, Path(args.build).resolve(), args.timeout)
                   for m in mutants if m.id not in problems}
        for mutant in mutants:
            if mutant.id in problems:
                results[mutant.id] = (False, problems[mutant.id])
            else:
                results[mutant.id] = futures[mutant.id].result()

    passed = failed = 0
    for mutant in mutants:
        ok, verdict = results[mutant.id]
        passed += ok
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} {mutant.id} {mutant.file}:{mutant.line} "
              f"[{mutant.test}] {verdict}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def mutate(text):
    """Apply the first operator that matches the code part of a line."""
    code, marker, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        new_code, count = re.subn(pattern, replacement, code, count=1)
        if count:
            return new_code + marker + comment
    return None


def draw(args):
    table = Path(args.table)
    rows = read_table(table) if table.exists() else []
    candidates = []
    for name in args.files:
        for number, text in enumerate(Path(name).read_text().splitlines(), 1):
            if not SKIPPED_LINE.match(text) and mutate(text.strip()) is not None:
                candidates.append(f"{name}\t{number}")
    if not candidates:
        sys.exit("no line of these files takes a mutation operator")
    picked = subprocess.run(["shuf", "-n", str(args.count)], input="\n".join(candidates),
                            capture_output=True, text=True, check=True).stdout.split("\n")
    next_number = 1 + max((int(row.id.lstrip("M")) for row in rows), default=0)
    new_table = not table.exists() or table.stat().st_size == 0
    with open(table, "a") as handle:
        if new_table:
            handle.write(HEADER + "\n")
        for entry in filter(None, picked):
            name, number = entry.split("\t")
            old = Path(name).read_text().splitlines()[int(number) - 1].strip()
            handle.write("\t".join([f"M{next_number:02d}", name, number, old, mutate(old),
                                    args.test]) + "\n")
            next_number += 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants.tsv")
    commands = parser.add_subparsers(dest="command", required=True)
    run_parser = commands.add_parser("run", help="check every mutant in the table")
    run_parser.add_argument("--tests", default="dv/tests.list")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--timeout", type=int, default=600)
    draw_parser = commands.add_parser("draw", help="append mutants on lines drawn with shuf")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True, help="test expected to catch them")
    draw_parser.add_argument("files", nargs="+")
    args = parser.parse_args()
    return run(args) if args.command == "run" else draw(args)


if __name__ == "__main__":
    sys.exit(main())
