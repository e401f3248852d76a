#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants.tsv and check that each is caught by its test."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from pathlib import Path

import miter
import run_tests

COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "waiver"]
HEADER = "#" + "\t".join(COLUMNS)
PREAMBLE = """\
# Deliberate test bugs. Each row is planted only in a copy of rtl/ under the build folder, never in
# the product, and must make its test or proof task fail. A row leaves the table only if it does
# not build or its line is gone, and later draws only add rows.
"""
MAX_WAIVERS = 2
PROOFS = "dv/equiv"
FORMAL = "dv/formal"
SBY_JOBS = 2
SINGLE_THREAD = ("--build-jobs", "1", "--verilate-jobs", "1")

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


def locate(mutant, root):
    """Index of the mutant's line in its file, found again by its old text if it moved.

    Return (index or None, note). A line that no longer holds the old text is looked for
    elsewhere in the file, and only a single match is taken.
    """
    path = Path(root) / mutant.file
    if not path.exists():
        return None, f"{mutant.file} is gone"
    lines = path.read_text().splitlines()
    index = mutant.line - 1
    if 0 <= index < len(lines) and lines[index].strip() == mutant.old:
        return index, ""
    matches = [i for i, text in enumerate(lines) if text.strip() == mutant.old]
    if not matches:
        return None, f"the old text is gone from {mutant.file}"
    if len(matches) > 1:
        where = ", ".join(str(i + 1) for i in matches)
        return None, (f"line {mutant.line} moved and the old text is ambiguous, it stands on lines "
                      f"{where} of {mutant.file}; set the line column to the intended one")
    return matches[0], f"moved from line {mutant.line} to {matches[0] + 1}"


def apply(mutant, root):
    """Write the mutated file under root; return (error text or None, note)."""
    index, note = locate(mutant, root)
    if index is None:
        return note, note
    path = Path(root) / mutant.file
    lines = path.read_text().splitlines(keepends=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + mutant.new + "\n"
    path.write_text("".join(lines))
    return None, note


def formal_task(name):
    """(job, task) of a test column formal:<job>:<task>, or None for a test of dv/tests.list."""
    if not name.startswith("formal:"):
        return None
    job, _, task = name[len("formal:"):].partition(":")
    return job, task


def sby_files(job):
    """The .sby file and the files its [files] section names, relative to the repository."""
    sby = Path(FORMAL) / f"{job}.sby"
    files = [sby]
    section = None
    for line in sby.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]").strip()
        elif section == "files" and line and not line.startswith("#"):
            files.append(Path(os.path.normpath(Path(FORMAL) / line.split()[-1])))
    return [str(path) for path in files]


def sby(job, task, folder, workdir, timeout):
    """Run one task of a proof in folder; return (status, reason, log, seconds).

    The status is the first word of sby's status file, TIMEOUT when the wall clock ran out and
    MISSING when sby left none. sby starts its solvers in their own processes, so a time-out
    stops the whole process group.
    """
    workdir = Path(folder) / workdir
    shutil.rmtree(workdir, ignore_errors=True)
    command = ["sby", "-f", "-j", str(SBY_JOBS), "-d", str(workdir.resolve()), f"{job}.sby"]
    command += [task] if task else []
    log = workdir.parent / f"{workdir.name}.log"
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT", f"time-out after {timeout:.0f} s", log, time.monotonic() - start
    seconds = time.monotonic() - start
    status_file = workdir / "status"
    if not status_file.exists():
        return "MISSING", f"no status (exit code {process.returncode})", log, seconds
    words = status_file.read_text().split()
    status = words[0] if words else "MISSING"
    text = (workdir / "logfile.txt").read_text(errors="replace") \
        if (workdir / "logfile.txt").exists() else ""
    # FAIL is taken as a kill only from a failed assertion, not from an unreached cover
    if status == "FAIL" and "failed assertion" not in text and "Assert failed" not in text:
        return "FAIL", "FAIL without a failed assertion", log, seconds
    assertion = re.search(r"failed assertion \S+ at ([\w.]+:\d+)", text)
    reason = f"FAIL, assertion at {assertion[1]}" if status == "FAIL" and assertion else status
    return status, reason, log, seconds


def formal_baseline(names, build, jobs, timeout):
    """Status of each proof task on the unchanged RTL, run again only when its files changed."""
    record_path = Path(build) / "formal_baseline.json"
    recorded = json.loads(record_path.read_text()) if record_path.exists() else {}
    results = {}
    stale = []
    for name in names:
        job, task = formal_task(name)
        digest = run_tests.source_digest(".", sby_files(job))
        entry = recorded.get(name)
        if entry and entry["digest"] == digest:
            results[name] = entry
        else:
            stale.append((name, digest))
    if stale:
        print(f"running {len(stale)} proof tasks on the unchanged RTL")
    folder = (Path(build) / "formal_baseline").resolve()
    folder.mkdir(parents=True, exist_ok=True)

    def run_one(name, digest):
        job, task = formal_task(name)
        status, reason, log, seconds = sby(job, task, Path(FORMAL), folder / name.replace(":", "_"),
                                           timeout)
        return name, {"digest": digest, "status": status, "reason": reason, "log": str(log),
                      "seconds": seconds}

    with concurrent.futures.ThreadPoolExecutor(max(1, jobs // SBY_JOBS)) as pool:
        for name, entry in pool.map(lambda item: run_one(*item), stale):
            results[name] = entry
            recorded[name] = entry
    record_path.write_text(json.dumps(recorded, indent=1) + "\n")
    return results


class Held:
    """Job slots held for one step of a mutant's check.

    Every step takes its slots in turn. Unlike the test run, builds do not go ahead of test runs,
    because each mutant build gates one run only.
    """

    def __init__(self, slots, count):
        self.slots, self.count = slots, count

    def __enter__(self):
        self.taken = self.slots.take(self.count, build=True)

    def __exit__(self, *_):
        self.slots.give(self.taken)


def build_from(baseline, root, testbench, build_dir):
    """Build a mutant's testbench from a copy of the unchanged build; return (binary or None, log,
    seconds).

    Verilator writes every generated file again, so each one that equals its unchanged copy gets
    the copy's time back, and make compiles only the rest. A changed makefile compiles everything.
    The copy must lie as deep under the mutant's folder as the unchanged build lies under the
    repository, because the makefiles name the testbench's C sources by relative paths.
    """
    start = time.monotonic()
    name = Path(testbench).stem
    work = Path(build_dir).resolve() / name
    obj = work / "obj"
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(baseline, obj, symlinks=True)
    log = work / "build.log"
    file_list = Path(root) / testbench
    top = [] if "--top-module" in file_list.read_text() else ["--top-module", name]
    flags = [flag for flag in run_tests.VERILATOR_FLAGS if flag != "--binary"]
    verilate = ["verilator", *flags, "--main", "--exe", "--timing", "--no-skip-identical", "-j", "1",
                *top, "-Mdir", str(obj), "-o", name, "-f", testbench, "rtl/lint.vlt"]
    with open(log, "w") as handle:
        handle.write(" ".join(verilate) + "\n")
        handle.flush()
        result = subprocess.run(verilate, cwd=root, stdout=handle, stderr=subprocess.STDOUT,
                                timeout=3600)
        if result.returncode != 0:
            return None, log, time.monotonic() - start
        makefiles = sorted(obj.glob("V*.mk"))
        kept = all((Path(baseline) / file.name).exists() and
                   file.read_bytes() == (Path(baseline) / file.name).read_bytes()
                   for file in makefiles)
        same = 0
        for file in obj.iterdir():
            unchanged = Path(baseline) / file.name
            if kept and file.suffix in (".cpp", ".h") and unchanged.exists() \
                    and file.read_bytes() == unchanged.read_bytes():
                stat = unchanged.stat()
                os.utime(file, ns=(stat.st_atime_ns, stat.st_mtime_ns))
                same += 1
        handle.write(f"{same} generated files equal the unchanged build's"
                     f"{'' if kept else ', the makefiles differ and everything is compiled'}\n")
        handle.flush()
        # a dependency file that names a source by a path relative to the unchanged build no
        # longer resolves from the copy, so its object is compiled again
        for depend in obj.glob("*.d"):
            if not kept or "../" in depend.read_text(errors="replace"):
                depend.with_suffix(".o").unlink(missing_ok=True)
                depend.unlink()
        if not kept:
            for file in obj.glob("*.o"):
                file.unlink()
        main = [file for file in makefiles if not file.name.endswith("_classes.mk")]
        command = ["make", "-C", str(obj), "-f", main[0].name, "-j", "1"]
        handle.write(" ".join(command) + "\n")
        handle.flush()
        result = subprocess.run(command, cwd=root, stdout=handle, stderr=subprocess.STDOUT,
                                timeout=3600)
    binary = obj / name
    if result.returncode != 0 or not binary.exists():
        return None, log, time.monotonic() - start
    return binary, log, time.monotonic() - start


def check(mutant, tests, build, timeout, cache, slots, results=None):
    """Apply one mutant to a copy and run its test; return (caught or waived, verdict).

    The compiled model of each mutant is removed once its verdict is known, so that the run
    holds at most one such model per job on disk; the mutated sources and every log stay.
    """
    try:
        return check_copy(mutant, tests, build, timeout, cache, slots, results)
    finally:
        for obj in sorted((Path(build) / mutant.id).rglob("obj")):
            if obj.is_dir():
                shutil.rmtree(obj, ignore_errors=True)


def check_copy(mutant, tests, build, timeout, cache, slots, results):
    work = Path(build) / mutant.id
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, work / folder, ignore=shutil.ignore_patterns("__pycache__"))
    error, note = apply(mutant, work)
    if error:
        return False, f"cannot apply: {error}"
    note = f", {note}" if note else ""
    if formal_task(mutant.test):
        return check_formal(mutant, work, timeout, note, slots)
    test = tests[mutant.test]
    # one thread a build, so that builds and test runs share the job slots one for one
    baseline = Path(results or "", Path(test.testbench).stem, "obj").resolve()
    under = Path(results or "").resolve()
    with Held(slots, 1):
        if results and baseline.is_dir() and under.is_relative_to(Path.cwd()):
            binary, log, seconds = build_from(baseline, work, test.testbench,
                                              work / under.relative_to(Path.cwd()))
        else:
            binary, log, seconds = run_tests.build(work, test.testbench, work / "build",
                                                   flags=SINGLE_THREAD, cache=cache)
    if binary is None:
        return False, f"does not build, which is no kill, see {log}{note}"
    with Held(slots, 1):
        passed, reason, log, _ = run_tests.run(test, binary, work / "build", timeout)
    built = f"built in {seconds:.0f} s{note}"
    if reason.startswith("time-out"):
        return False, f"survives, {reason} is no kill, see {log}, {built}"
    if not passed:
        return True, f"caught ({reason}), {built}"
    return survivor(mutant, work, f"survives, see {log}", built, slots)


def check_formal(mutant, work, timeout, note, slots):
    """Run the row's proof task on the mutated copy. Only a FAIL from a failed assertion kills.

    PASS, UNKNOWN or a FAIL from covers alone leave a survivor; ERROR, a time-out or a missing
    status are no kill, because the check did not run to an answer.
    """
    job, task = formal_task(mutant.test)
    folder = work / FORMAL
    with Held(slots, SBY_JOBS):
        status, reason, log, seconds = sby(job, task, folder, f"{job}_{task}" if task else job,
                                           timeout)
    done = f"proof ran {seconds:.0f} s{note}"
    if status == "FAIL" and reason != "FAIL without a failed assertion":
        return True, f"caught by {mutant.test} ({reason}), {done}"
    if status in ("ERROR", "TIMEOUT", "MISSING"):
        return False, f"no kill, sby gave {reason}, see {log}, {done}"
    return survivor(mutant, work, f"survives, sby gave {reason}, see {log}", done, slots)


def survivor(mutant, work, verdict, built, slots):
    """A mutant its check did not catch passes only by an equivalence proof or a waiver."""
    proof = Path(PROOFS) / f"{mutant.id}.eqy"
    if proof.exists():
        with Held(slots, SBY_JOBS):
            return prove(mutant, work, proof, built)
    if miter.relation_file(mutant).exists():
        shutil.copytree("rtl", work / "gold" / "rtl", dirs_exist_ok=True)
        with Held(slots, SBY_JOBS):
            equivalent, verdict = miter.prove(mutant, work / "gold", work, work / "miter")
        return equivalent, f"survives{' its test' if equivalent else ''}, {verdict}, {built}"
    if mutant.waiver:
        return True, f"survives, waived: {mutant.waiver}, {built}"
    return False, f"{verdict}, {built}"


def prove(mutant, work, proof, built):
    """Equivalence of the unchanged RTL (gold) and the mutant's copy (gate) by eqy.

    The proof script reads gold/rtl/, rtl/ and pdk/ relative to the mutant's folder.
    """
    shutil.copytree("rtl", work / "gold" / "rtl", dirs_exist_ok=True)
    if not os.environ.get("PDK_ROOT"):
        return False, f"survives, its eqy proof needs PDK_ROOT, {built}"
    (work / "pdk").unlink(missing_ok=True)
    (work / "pdk").symlink_to(os.environ["PDK_ROOT"])
    log = work / "eqy.log"
    with open(log, "w") as handle:
        try:
            result = subprocess.run(["eqy", "-f", "-j", "2", "-d", "equiv", str(proof.resolve())],
                                    cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=3600)
        except subprocess.TimeoutExpired:
            return False, f"survives, its eqy proof timed out, see {log}, {built}"
    # eqy leaves an empty file named after its verdict in its work folder
    verdicts = [name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                if (work / "equiv" / name).exists()]
    if result.returncode == 0 and verdicts == ["PASS"]:
        return True, f"survives its test, equivalent by eqy ({proof}), {built}"
    verdict = " ".join(verdicts) or f"no verdict (exit code {result.returncode})"
    return False, f"survives, eqy gave {verdict}, see {log}, {built}"


def cache_counts(cache):
    """Cacheable compilations and direct or preprocessed hits so far, or None without ccache."""
    environment = run_tests.cache_environment(cache)
    if not environment:
        return None
    result = subprocess.run(["ccache", "--print-stats"], env=environment, capture_output=True,
                            text=True)
    stats = dict(line.split("\t", 1) for line in result.stdout.splitlines() if "\t" in line)
    hits = sum(int(stats.get(key, 0)) for key in ("direct_cache_hit", "preprocessed_cache_hit"))
    misses = int(stats.get("cache_miss", 0))
    return hits, misses


def locate_all(args):
    """Find every row's line in the current RTL without building anything. With --update, the
    line column of each row that moved and was found exactly once is rewritten."""
    failed = 0
    moved = {}
    for mutant in read_table(args.table):
        index, note = locate(mutant, ".")
        if index is None:
            failed += 1
            print(f"FAIL {mutant.id} {mutant.file}:{mutant.line}: {note}")
        elif note:
            moved[mutant.number] = index + 1
            print(f"{mutant.id} {mutant.file}: {note}")
    if args.update and moved:
        lines = Path(args.table).read_text().splitlines(keepends=True)
        for number, line in moved.items():
            fields = lines[number - 1].split("\t")
            fields[2] = str(line)
            lines[number - 1] = "\t".join(fields)
        Path(args.table).write_text("".join(lines))
        print(f"line column updated for {len(moved)} rows")
    print(f"{failed} rows cannot be placed" if failed else "every row is placed")
    return 1 if failed else 0


def run(args):
    table = Path(args.table)
    if not table.exists():
        print(f"{table} not found")
        print("0 passed, 1 failed")
        return 1
    start = time.monotonic()
    mutants = read_table(table)
    if not mutants:
        print(f"no mutant rows in {table}")
        print("0 passed, 0 failed")
        return 0

    if sum(1 for mutant in mutants if mutant.waiver) > MAX_WAIVERS:
        print(f"more than {MAX_WAIVERS} waived mutants in {table}")
        print("0 passed, 1 failed")
        return 1
    if args.only:
        missing = sorted(set(args.only) - {mutant.id for mutant in mutants})
        if missing:
            sys.exit(f"not in {table}: {' '.join(missing)}")
        mutants = [mutant for mutant in mutants if mutant.id in args.only]

    tests = run_tests.read_tests(args.tests)
    problems = {}
    proofs = sorted({m.test for m in mutants if formal_task(m.test)})
    for mutant in mutants:
        if formal_task(mutant.test):
            job, task = formal_task(mutant.test)
            sby_file = Path(FORMAL) / f"{job}.sby"
            if not sby_file.exists():
                problems[mutant.id] = f"proof {sby_file} not found"
                continue
            listed = subprocess.run(["sby", "--dumptasks", sby_file.name], cwd=FORMAL,
                                    capture_output=True, text=True)
            if listed.returncode != 0 or (task or "") not in (listed.stdout.split() or [""]):
                problems[mutant.id] = f"task {task or '(default)'} is not in {sby_file}"
        elif mutant.test not in tests:
            problems[mutant.id] = f"test {mutant.test} is not in {args.tests}"

    # every test used must pass on the unchanged design first; the test run's results are taken
    # where its build is from the current sources, so no testbench is built twice for them
    used = [tests[name] for name in sorted({m.test for m in mutants}) if name in tests]
    baseline = run_tests.fresh_results(".", used, args.results)
    stale = [test for test in used if test.name not in baseline]
    if stale:
        print(f"running {len(stale)} tests that have no result from the current sources in "
              f"{args.results}")
        run_tests.run_all(".", stale, args.results, args.jobs, args.timeout, cache=args.cache)
        baseline = run_tests.fresh_results(".", used, args.results)

    # and every proof task used must pass on it
    proofs = [name for name in proofs
              if any(m.test == name and m.id not in problems for m in mutants)]
    for name, entry in formal_baseline(proofs, Path(args.build), args.jobs, args.timeout).items():
        baseline[name] = {"passed": entry["status"] == "PASS", "seconds": entry["seconds"],
                          "reason": entry["reason"], "log": entry["log"]}
    for mutant in mutants:
        entry = baseline.get(mutant.test)
        if mutant.id in problems:
            continue
        if entry is None:
            problems[mutant.id] = f"test {mutant.test} has no result"
        elif not entry["passed"]:
            how = f" (sby gave {entry['reason']}, see {entry['log']})" \
                if formal_task(mutant.test) else ""
            problems[mutant.id] = f"test {mutant.test} fails without the mutant{how}"

    # a mutant that hangs stops at ten times its test's own run time, and a time-out is no kill
    timeouts = {name: min(args.timeout, 60 + 10 * entry["seconds"])
                for name, entry in baseline.items() if entry["passed"]}

    before = cache_counts(args.cache)
    results = {}
    # each build, test run or proof holds its job slots, and the pool has a thread per slot
    slots = run_tests.Slots(max(1, args.jobs))
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        # the slowest builds and runs go first, so that the pool does not end on one long check
        builds = run_tests.load_results(args.results)["builds"]

        def expected(mutant):
            seconds = baseline[mutant.test]["seconds"]
            if formal_task(mutant.test):
                return seconds
            return seconds + builds.get(tests[mutant.test].testbench, {}).get("seconds", 0.0)

        order = sorted((m for m in mutants if m.id not in problems), key=expected, reverse=True)
        futures = {m.id: pool.submit(check, m, tests, Path(args.build).resolve(),
                                     timeouts[m.test], args.cache, slots, args.results)
                   for m in order}
        for mutant in mutants:
            if mutant.id in problems:
                results[mutant.id] = (False, problems[mutant.id])
            else:
                results[mutant.id] = futures[mutant.id].result()
    after = cache_counts(args.cache)
    if before and after:
        hits, misses = after[0] - before[0], after[1] - before[1]
        share = 100.0 * hits / (hits + misses) if hits + misses else 0.0
        print(f"compiler cache over the mutant builds: {hits} hits, {misses} misses ({share:.0f}%)")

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
    print(f"\nmutants took {time.monotonic() - start:.0f} s on {args.jobs} jobs")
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


def shuffle(lines, count, seed, name):
    """count of the lines, drawn by shuf from a source fixed by the seed and name."""
    if not count:
        return []
    source = random_source(seed, name)
    command = ["shuf", "-n", str(count), f"--random-source={source}"]
    try:
        return subprocess.run(command, input="\n".join(lines), capture_output=True, text=True,
                              check=True).stdout.split()
    finally:
        os.unlink(source)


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

    # a whole-design draw shuffles each group once; a per-file draw shuffles each group of each
    # file on its own source, and a file short of one group takes the rest from the other
    if args.per_file:
        picked = []
        for name in args.files:
            mine = {group: [line for line in lines if line.split("\t")[0] == name]
                    for group, lines in candidates.items()}
            wanted = {group: min(args.per_file, len(lines)) for group, lines in mine.items()}
            for group, other in (("control", "datapath"), ("datapath", "control")):
                spare = len(mine[other]) - wanted[other]
                short = args.per_file - wanted[group]
                wanted[other] += min(spare, short)
            for group, lines in mine.items():
                picked += shuffle(lines, wanted[group], args.seed, f"{group}:{name}")
        comment = (f"--per-file {args.per_file}, {args.per_file} control and {args.per_file} "
                   f"datapath from each of {len(args.files)} files, which hold "
                   f"{len(candidates['control'])} control and {len(candidates['datapath'])} "
                   f"datapath lines, shuf --random-source of SHAKE-256 of the seed, group and "
                   f"file")
    else:
        picked = []
        for group, lines in candidates.items():
            picked += shuffle(lines, args.count // 2, args.seed, group)
        comment = (f"{args.count // 2} of {len(candidates['control'])} control and "
                   f"{args.count // 2} of {len(candidates['datapath'])} datapath lines, "
                   f"shuf --random-source of SHAKE-256 of the seed and group")

    next_number = 1 + max((int(row.id.lstrip("M")) for row in rows), default=0)
    previous = table.read_text() if table.exists() else ""
    with open(table, "w" if not rows else "a") as handle:
        if not rows:
            handle.write(PREAMBLE + HEADER + "\n")
        handle.write(f"# draw {1 + previous.count('# draw ')}: seed {args.seed}, {comment}\n")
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
    run_parser.add_argument("--results", default="build/test", help="build folder of the test run")
    run_parser.add_argument("--cache", default="build/ccache", help="ccache folder for the builds")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--timeout", type=int, default=600)
    run_parser.add_argument("--only", action="append", help="run only this row (repeatable)")
    locate_parser = commands.add_parser("locate", help="find each row's line, without building")
    locate_parser.add_argument("--update", action="store_true",
                               help="rewrite the line column of rows found on another line")
    draw_parser = commands.add_parser("draw", help="append mutants on lines drawn with shuf")
    draw_group = draw_parser.add_mutually_exclusive_group(required=True)
    draw_group.add_argument("--count", type=int, help="half control, half datapath")
    draw_group.add_argument("--per-file", type=int,
                            help="this many control and as many datapath lines from each file")
    draw_parser.add_argument("--seed", required=True, help="recorded in the table")
    draw_parser.add_argument("--file-list", default="rtl/rfdr.f", help="packages are read from it")
    draw_parser.add_argument("files", nargs="+")
    args = parser.parse_args()
    return {"run": run, "draw": draw, "locate": locate_all}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
