#!/usr/bin/env python3
"""Build and run the tests registered in dv/tests.list, with line, branch and cover point coverage."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

# Every build carries coverage, so that one run of the suite gives both the verdicts and the
# coverage data, and the mutant builds share the test builds' compiler cache. The generated code
# is split into small files that are compiled one by one (no output groups), because a mutant then
# changes only a few of them and the rest are cache hits.
VERILATOR_FLAGS = [
    "--binary",
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "--coverage-line",
    "--coverage-user",
    "--output-split", "5000",
    "--output-split-cfuncs", "500",
    "--output-groups", "0",
]
BUILD_THREADS = 2
ERROR_PATTERN = re.compile(r"%Error|%Fatal|Assertion failed|TEST FAILED")
VERDICT = re.compile(r"^TEST FAILED: .* \((\d+) errors\)$")
CHECK_COUNT = re.compile(r"^errors of check (\S+): (\d+)$")
WAIVED = "check="
CPU_TIME = re.compile(r"Verilator: cpu ([0-9.]+) s")
RESULTS = "results.json"
SLOWEST = 12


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


def known_entries(path):
    """Yield (line number, name, waived checks, reason) of each known issue.

    An entry for a test names the checks it waives as check=<name>[,<name>...] ahead of its
    reason; the other entries (idle_latency:..., coverage:..., synth:... and the like) have none.
    """
    if not Path(path).exists():
        return
    for number, fields in read_table(path):
        checks = []
        if len(fields) > 1 and fields[1].startswith(WAIVED):
            checks = fields[1][len(WAIVED):].split(",")
            fields = fields[:1] + fields[2:]
            if not all(checks):
                sys.exit(f"{path}:{number}: empty check name")
        if len(fields) < 2:
            sys.exit(f"{path}:{number}: a known issue needs a reason")
        yield number, fields[0], checks, " ".join(fields[1:])


def read_known_issues(path):
    return {name: reason for _, name, _, reason in known_entries(path)}


def read_waived_checks(path, tests):
    """{test: checks} of the entries that name a registered test; every such entry must name the
    checks it waives, and no other entry may."""
    waived = {}
    for number, name, checks, _ in known_entries(path):
        if name in tests and not checks:
            sys.exit(f"{path}:{number}: {name} is a test, so its entry must name the check it "
                     f"waives ({WAIVED}<name>)")
        if checks and name not in tests:
            sys.exit(f"{path}:{number}: {name} is not a registered test and cannot waive a check")
        if checks:
            waived[name] = checks
    return waived


def waived_failure(log, checks):
    """Return None when a failed run failed on the waived checks alone, else what else failed.

    The top-level testbench prints the error count of every named check ahead of its TEST FAILED
    line. A run that ends without that line (an assertion, a crash, a time-out) is never waived.
    """
    lines = [line.strip() for line in
             Path(log).read_text(errors="replace").splitlines()[1:]] if Path(log).exists() else []
    verdicts = [i for i, line in enumerate(lines) if VERDICT.match(line)]
    if not verdicts:
        return "the run did not end on the testbench's error count"
    end = verdicts[-1]
    other = [line for line in lines[:end] if ERROR_PATTERN.search(line)]
    if other:
        return other[0]
    total = int(VERDICT.match(lines[end]).group(1))
    counts = {}
    for line in lines[:end]:
        found = CHECK_COUNT.match(line)
        if found:
            counts[found.group(1)] = int(found.group(2))
    silent = [check for check in checks if not counts.get(check)]
    if silent:
        return f"check {', '.join(silent)} did not fail ({lines[end]})"
    waived = sum(counts[check] for check in checks)
    if waived != total:
        return f"{total - waived} of {total} errors are from other checks ({lines[end]})"
    return None


class Slots:
    """Job slots shared by builds and runs. A build takes several at once and goes ahead of the
    runs that wait, because each build gates a group of tests."""

    def __init__(self, count):
        self.free = count
        self.count = count
        self.builds_waiting = 0
        self.condition = threading.Condition()

    def take(self, wanted, build=False):
        wanted = min(wanted, self.count)
        with self.condition:
            if build:
                self.builds_waiting += 1
                self.condition.wait_for(lambda: self.free >= wanted)
                self.builds_waiting -= 1
            else:
                self.condition.wait_for(lambda: self.free >= wanted and not self.builds_waiting)
            self.free -= wanted
        return wanted

    def give(self, taken):
        with self.condition:
            self.free += taken
            self.condition.notify_all()


def cache_environment(cache):
    """Environment for Verilator's make with ccache, or None when ccache is absent."""
    if not cache or not shutil.which("ccache"):
        return None
    environment = dict(os.environ)
    environment.update({"OBJCACHE": "ccache", "CCACHE_DIR": str(Path(cache).resolve()),
                        "CCACHE_NOHASHDIR": "1", "CCACHE_MAXSIZE": "20G"})
    return environment


def source_digest(root, files):
    digest = hashlib.sha256(" ".join(VERILATOR_FLAGS).encode())
    for name in sorted(files):
        path = Path(root) / name
        digest.update(name.encode() + b"\0")
        digest.update(path.read_bytes() if path.exists() else b"missing")
    return digest.hexdigest()


def compiled_sources(root, file_list):
    """C and C++ files named in a file list and the lists it includes, which Verilator does not
    record among its inputs."""
    found = set()
    for entry in (Path(root) / file_list).read_text().split():
        if entry.endswith(".f") and (Path(root) / entry).exists():
            found |= compiled_sources(root, entry)
        elif entry.endswith((".c", ".cc", ".cpp")):
            found.add(entry)
    return found


def testbench_sources(root, obj, testbench):
    """Source files that went into one build, relative to root."""
    sources = compiled_sources(root, testbench)
    for listing in Path(obj).glob("*__verFiles.dat"):
        for line in listing.read_text().splitlines():
            if line.startswith("S "):
                name = line.rsplit('"', 2)[-2]
                path = Path(root, name).resolve()
                if path.is_relative_to(Path(root).resolve()):
                    sources.add(str(path.relative_to(Path(root).resolve())))
    return sources


def build(root, testbench, build_dir, flags=(), cache=None):
    """Verilate and compile one testbench; return (binary or None, log path, seconds)."""
    start = time.monotonic()
    name = Path(testbench).stem
    work = Path(build_dir).resolve() / name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "build.log"
    file_list = Path(root) / testbench
    if not file_list.exists():
        log.write_text(f"missing testbench file list {testbench}\n")
        return None, log, 0.0
    # the top module is the file list's name unless the list names one itself
    top = [] if "--top-module" in file_list.read_text() else ["--top-module", name]
    command = ["verilator", *VERILATOR_FLAGS, "-j", str(BUILD_THREADS), *flags, *top,
               "-Mdir", str(work / "obj"), "-o", name, "-f", testbench, "rtl/lint.vlt"]
    environment = cache_environment(cache)
    if environment:
        environment["CCACHE_BASEDIR"] = str(Path(root).resolve())
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=root, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=3600, env=environment)
        except subprocess.TimeoutExpired:
            handle.write("build time-out\n")
            return None, log, time.monotonic() - start
    binary = work / "obj" / name
    if result.returncode != 0 or not binary.exists():
        return None, log, time.monotonic() - start
    return binary, log, time.monotonic() - start


def run(test, binary, build_dir, timeout, coverage=None):
    """Run one test; return (passed, reason, log path, seconds)."""
    work = Path(build_dir).resolve() / "run" / test.name
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    log = work / "run.log"
    coverage = Path(coverage) if coverage else work / "coverage.dat"
    coverage.unlink(missing_ok=True)
    command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}",
               f"+verilator+coverage+file+{coverage}", *test.plusargs]
    start = time.monotonic()
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=timeout)
        except subprocess.TimeoutExpired:
            return False, f"time-out after {timeout:.0f} s", log, time.monotonic() - start
    elapsed = time.monotonic() - start
    output = log.read_text(errors="replace").splitlines()[1:]
    if result.returncode != 0:
        return False, f"exit code {result.returncode}", log, elapsed
    errors = [line for line in output if ERROR_PATTERN.search(line)]
    if errors:
        return False, errors[0].strip(), log, elapsed
    if "TEST PASSED" not in (line.strip() for line in output):
        return False, "no TEST PASSED line", log, elapsed
    return True, f"{elapsed:.1f} s", log, elapsed


def load_results(build_dir):
    path = Path(build_dir) / RESULTS
    if not path.exists():
        return {"tests": {}, "builds": {}}
    return json.loads(path.read_text())


def fresh_results(root, tests, build_dir):
    """Recorded results of the given tests whose testbench sources are unchanged since the run."""
    recorded = load_results(build_dir)
    fresh = {}
    for test in tests:
        entry = recorded["tests"].get(test.name)
        built = recorded["builds"].get(test.testbench)
        # a build that failed recorded no sources, so it is never taken as current
        if not entry or not built or not built["ok"] or entry["testbench"] != test.testbench \
                or entry["plusargs"] != test.plusargs or entry["seed"] != test.seed:
            continue
        if entry["build_digest"] != built["digest"] \
                or source_digest(root, built["sources"]) != built["digest"]:
            continue
        fresh[test.name] = entry
    return fresh


def run_all(root, tests, build_dir, jobs, timeout, flags=(), cache=None, record=True):
    """Build each distinct testbench once and run its tests as soon as it is built.

    Builds and runs draw on one pool of job slots, a build taking two. Longer testbenches and
    tests start first, by the times of the previous run where there is one. Return the results
    {name: (passed, reason, log, seconds)} and the builds {testbench: record}.
    """
    tests = list(tests)
    build_dir = Path(build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    previous = load_results(build_dir)
    slots = Slots(max(1, jobs))
    lock = threading.Lock()
    results = {}
    builds = {}

    def expected_run(test):
        entry = previous["tests"].get(test.name)
        return entry["seconds"] if entry else 0.0

    def expected_build(testbench):
        entry = previous["builds"].get(testbench)
        share = sum(expected_run(test) for test in tests if test.testbench == testbench)
        count = sum(1 for test in tests if test.testbench == testbench)
        return (entry["seconds"] if entry else 0.0) + share, count

    def run_one(test, binary):
        taken = slots.take(1)
        try:
            coverage = build_dir / "coverage" / f"{test.name}.dat"
            coverage.parent.mkdir(exist_ok=True)
            outcome = run(test, binary, build_dir, timeout, coverage)
        finally:
            slots.give(taken)
        with lock:
            results[test.name] = outcome
        return outcome

    def build_one(testbench, runners):
        taken = slots.take(BUILD_THREADS, build=True)
        try:
            binary, log, seconds = build(root, testbench, build_dir, flags, cache)
        finally:
            slots.give(taken)
        sources = testbench_sources(root, build_dir / Path(testbench).stem / "obj", testbench) \
            if binary else set()
        with lock:
            builds[testbench] = {"seconds": seconds, "ok": binary is not None, "log": str(log),
                                 "sources": sorted(sources),
                                 "digest": source_digest(root, sources)}
        mine = sorted((test for test in tests if test.testbench == testbench),
                      key=expected_run, reverse=True)
        for test in mine:
            if binary is None:
                with lock:
                    results[test.name] = (False, f"build of {testbench} failed", log, 0.0)
            else:
                runners.append(runner_pool.submit(run_one, test, binary))

    testbenches = sorted({test.testbench for test in tests}, key=expected_build, reverse=True)
    runners = []
    with concurrent.futures.ThreadPoolExecutor(max(1, jobs)) as runner_pool:
        with concurrent.futures.ThreadPoolExecutor(max(1, jobs // BUILD_THREADS)) as builders:
            for future in [builders.submit(build_one, testbench, runners)
                           for testbench in testbenches]:
                future.result()
        for future in list(runners):
            future.result()

    if record:
        recorded = load_results(build_dir)
        for testbench, entry in builds.items():
            recorded["builds"][testbench] = entry
        for test in tests:
            passed, reason, log, seconds = results[test.name]
            recorded["tests"][test.name] = {
                "testbench": test.testbench, "plusargs": test.plusargs, "seed": test.seed,
                "passed": passed, "reason": reason, "log": str(log), "seconds": seconds,
                "coverage": str(build_dir / "coverage" / f"{test.name}.dat"),
                "build_digest": builds[test.testbench]["digest"]}
        (build_dir / RESULTS).write_text(json.dumps(recorded, indent=1) + "\n")
    return results, builds


def report_times(tests, results, builds, known):
    """Wall time of every build and the slowest tests, for keeping the suite short."""
    print(f"\nbuild wall time per testbench ({sum(e['seconds'] for e in builds.values()):.0f} s "
          f"in all)")
    for testbench, entry in sorted(builds.items(), key=lambda item: -item[1]["seconds"]):
        count = sum(1 for test in tests if test.testbench == testbench)
        runs = sum(results[test.name][3] for test in tests if test.testbench == testbench)
        print(f"  {entry['seconds']:7.1f} s  {testbench} ({count} tests, {runs:.0f} s of runs)")
    ranked = sorted(tests, key=lambda test: -results[test.name][3])
    total = sum(results[test.name][3] for test in tests)
    print(f"\nslowest tests ({total:.0f} s of runs in all; wall time, and the simulator's own "
          f"CPU time, which a loaded machine does not stretch)")
    for test in ranked[:SLOWEST]:
        passed, _, log, seconds = results[test.name]
        note = "" if passed else ", failed" if test.name not in known else ", known issue"
        print(f"  {seconds:7.1f} s  {cpu_seconds(log):>9}  {test.name}{note}")


def cpu_seconds(log):
    """CPU time that Verilator reports at the end of a run, as text."""
    found = CPU_TIME.findall(Path(log).read_text(errors="replace")) if Path(log).exists() else []
    return f"{float(found[-1]):.1f} s cpu" if found else "no cpu"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--cache", default="build/ccache", help="ccache folder for the builds")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test")
    parser.add_argument("--only", action="append", help="run only this test (repeatable)")
    args = parser.parse_args()
    start = time.monotonic()

    tests = read_tests(Path(args.root) / args.list)
    known = read_known_issues(Path(args.root) / args.known)
    waived = read_waived_checks(Path(args.root) / args.known, tests)
    if args.only:
        missing = [name for name in args.only if name not in tests]
        if missing:
            sys.exit(f"not in {args.list}: {' '.join(missing)}")
        tests = {name: tests[name] for name in args.only}
    if not tests:
        print(f"no tests registered in {args.list}")
        print("0 passed, 1 failed")
        return 1
    if not cache_environment(args.cache):
        print("ccache not found, building without a compiler cache")

    results, builds = run_all(args.root, tests.values(), args.build, args.jobs, args.timeout,
                              cache=args.cache)

    # a listed test is a known issue only while it passes or fails on the checks its entry waives
    counts = {"passed": 0, "failed": 0, "known passed": 0, "known failed": 0}
    excused = set()
    for name in tests:
        passed, reason, log, _ = results[name]
        unwaived = None if passed or name not in waived else waived_failure(log, waived[name])
        if name in waived and unwaived is None:
            excused.add(name)
            verdict = "known issue, passes now" if passed else "known issue, fails"
            counts["known passed" if passed else "known failed"] += 1
            print(f"{verdict}: {name} ({reason}); waives {','.join(waived[name])}; "
                  f"listed as: {known[name]}")
        elif name in waived:
            counts["failed"] += 1
            print(f"FAIL {name}: {unwaived}; its known issue waives only "
                  f"{','.join(waived[name])} (see {log})")
        elif passed:
            counts["passed"] += 1
            print(f"PASS {name} ({reason})")
        else:
            counts["failed"] += 1
            print(f"FAIL {name}: {reason} (see {log})")

    report_times(list(tests.values()), results, builds, excused)
    print(f"\ntests took {time.monotonic() - start:.0f} s on {args.jobs} jobs, results in "
          f"{Path(args.build) / RESULTS}")
    print(f"known issues: {counts['known passed']} passed, {counts['known failed']} failed")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
