#!/usr/bin/env python3
"""Build and run the tests registered in dv/tests.list."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

VERILATOR_FLAGS = [
    "--binary",
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-j", "2",
]
ERROR_PATTERN = re.compile(r"%Error|%Fatal|Assertion failed|TEST FAILED")


class Test:
    def __init__(self, name, testbench, plusargs, seed):
        self.name = name
        self.testbench = testbench
        self.plusargs = plusargs
        self.seed = seed


def read_table(path):
    """Yield (line number, fields) for each line that is not blank or a comment."""
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if line:
            yield number, line.split()


def read_tests(path):
    tests = {}
    for number, fields in read_table(path):
        where = f"{path}:{number}"
        if len(fields) < 3:
            sys.exit(f"{where}: expected name, testbench, plusargs and seed")
        name, testbench, plusargs, seed = fields[0], fields[1], fields[2:-1], fields[-1]
        if name in tests:
            sys.exit(f"{where}: test {name} is listed twice")
        if not testbench.endswith(".f"):
            sys.exit(f"{where}: testbench {testbench} is not a .f file list")
        if not seed.isdigit() or int(seed) == 0:
            sys.exit(f"{where}: seed {seed} must be a positive integer")
        if any(not arg.startswith("+") for arg in plusargs):
            sys.exit(f"{where}: plusargs must start with +")
        tests[name] = Test(name, testbench, plusargs, int(seed))
    return tests


def read_known_issues(path):
    issues = {}
    if Path(path).exists():
        for number, fields in read_table(path):
            if len(fields) < 2:
                sys.exit(f"{path}:{number}: a known issue needs a reason")
            issues[fields[0]] = " ".join(fields[1:])
    return issues


def build(root, testbench, build_dir, flags=()):
    """Verilate one testbench; return (binary or None, log path)."""
    name = Path(testbench).stem
    work = Path(build_dir).resolve() / name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "build.log"
    file_list = Path(root) / testbench
    if not file_list.exists():
        log.write_text(f"missing testbench file list {testbench}\n")
        return None, log
    # the top module is the file list's name unless the list names one itself
    top = [] if "--top-module" in file_list.read_text() else ["--top-module", name]
    command = ["verilator", *VERILATOR_FLAGS, *flags, *top, "-Mdir", str(work / "obj"), "-o", name,
               "-f", testbench, "rtl/lint.vlt"]
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=root, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=1800)
        except subprocess.TimeoutExpired:
            handle.write("build time-out\n")
            return None, log
    binary = work / "obj" / name
    if result.returncode != 0 or not binary.exists():
        return None, log
    return binary, log


def run(test, binary, build_dir, timeout):
    """Run one test; return (passed, reason, log path)."""
    work = Path(build_dir).resolve() / "run" / test.name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}",
               *test.plusargs]
    start = time.monotonic()
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=timeout)
        except subprocess.TimeoutExpired:
            return False, f"time-out after {timeout} s", log
    elapsed = time.monotonic() - start
    output = log.read_text(errors="replace").splitlines()[1:]
    if result.returncode != 0:
        return False, f"exit code {result.returncode}", log
    errors = [line for line in output if ERROR_PATTERN.search(line)]
    if errors:
        return False, errors[0].strip(), log
    if "TEST PASSED" not in (line.strip() for line in output):
        return False, "no TEST PASSED line", log
    return True, f"{elapsed:.1f} s", log


def run_all(root, tests, build_dir, jobs, timeout, flags=()):
    """Build each distinct testbench once and run its tests as soon as it is built.

    Return {name: (passed, reason, log)}.
    """
    testbenches = sorted({test.testbench for test in tests})
    results = {}
    runs = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, jobs // 2)) as builders, \
            concurrent.futures.ThreadPoolExecutor(max(1, jobs)) as runners:
        builds = {builders.submit(build, root, testbench, build_dir, flags): testbench
                  for testbench in testbenches}
        for future in concurrent.futures.as_completed(builds):
            testbench = builds[future]
            binary, build_log = future.result()
            for test in tests:
                if test.testbench != testbench:
                    continue
                if binary is None:
                    results[test.name] = (False, f"build of {testbench} failed", build_log)
                else:
                    runs[test.name] = runners.submit(run, test, binary, build_dir, timeout)
        for name, future in runs.items():
            results[name] = future.result()
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test")
    parser.add_argument("--only", action="append", help="run only this test (repeatable)")
    args = parser.parse_args()

    tests = read_tests(Path(args.root) / args.list)
    known = read_known_issues(Path(args.root) / args.known)
    if args.only:
        missing = [name for name in args.only if name not in tests]
        if missing:
            sys.exit(f"not in {args.list}: {' '.join(missing)}")
        tests = {name: tests[name] for name in args.only}
    if not tests:
        print(f"no tests registered in {args.list}")
        print("0 passed, 1 failed")
        return 1

    results = run_all(args.root, tests.values(), args.build, args.jobs, args.timeout)

    counts = {"passed": 0, "failed": 0, "known passed": 0, "known failed": 0}
    for name in tests:
        passed, reason, log = results[name]
        if name in known:
            verdict = "known issue, passes now" if passed else "known issue, fails"
            counts["known passed" if passed else "known failed"] += 1
            print(f"{verdict}: {name} ({reason}); listed as: {known[name]}")
        elif passed:
            counts["passed"] += 1
            print(f"PASS {name} ({reason})")
        else:
            counts["failed"] += 1
            print(f"FAIL {name}: {reason} (see {log})")

    print(f"known issues: {counts['known passed']} passed, {counts['known failed']} failed")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
