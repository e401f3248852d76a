#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL, from the data of the last run of the tests."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

sys.dont_write_bytecode = True
import run_tests  # noqa: E402

TARGET = 90.0
EXCLUSION = re.compile(r"(\S+)\s+(/.+?/\.\./.+?/|/.+?/|\d+(?:-\d+)?)\s+(\S.*)")


def read_exclusions(root, path):
    exclusions = []
    for number, line in enumerate((Path(root) / path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        match = EXCLUSION.fullmatch(line)
        if not match:
            sys.exit(f"{path}:{number}: expected file, lines or /pattern/, and a reason")
        file, where, reason = match.groups()
        source = (Path(root) / file).read_text(errors="replace").splitlines() \
            if (Path(root) / file).exists() else []
        if not source:
            sys.exit(f"{path}:{number}: {file} not found")
        if "/../" in where:
            # a region from each line matching the first pattern to the next matching the second
            start, end = (re.compile(part) for part in where[1:-1].split("/../"))
            lines = set()
            inside = False
            for index, text in enumerate(source, 1):
                inside = inside or bool(start.search(text))
                if inside:
                    lines.add(index)
                    inside = not end.search(text)
            test = lambda line, lines=frozenset(lines): line in lines
        elif where.startswith("/"):
            pattern = re.compile(where[1:-1])
            test = lambda line, pattern=pattern, source=source: (
                0 < line <= len(source) and bool(pattern.search(source[line - 1])))
        else:
            first, _, last = where.partition("-")
            test = lambda line, first=int(first), last=int(last or first): first <= line <= last
        exclusions.append({"where": f"{path}:{number}", "file": file, "test": test,
                           "reason": reason, "points": 0})
    return exclusions


def read_points(path, root):
    """Sum the merged data over instances; return {(file, line, column, type, name): count}."""
    points = defaultdict(int)
    for number, line in enumerate(Path(path).read_text(encoding="latin-1").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            sys.exit(f"{path}:{number}: unparsed coverage line")
        keys = dict(field.split("\x02", 1) for field in match.group(1).split("\x01") if field)
        kind = keys.get("t")
        name = keys.get("h", "") if kind == "covergroup" else keys.get("o", "")
        file = os.path.relpath(Path(root, keys["f"]).resolve(), Path(root).resolve())
        points[(file, int(keys["l"]), int(keys.get("n", 0)), kind, name)] += int(match.group(2))
    return points


def read_plan(path):
    """Cover point names in the first column of the plan's Coverage table."""
    lines = [*Path(path).read_text().splitlines(), ""] if Path(path).exists() else []
    names = []
    inside = False
    for line, below in zip(lines, lines[1:]):
        heading = bool(line) and set(below) == {"-"}
        if heading:
            inside = line == "Coverage"
        match = re.fullmatch(r"\s*\* - (\w[\w, ]*)", line)
        if inside and match:
            names += [name.strip() for name in match.group(1).split(",")]
    return [name for name in names if name != "Cover point"]


def percent(covered, total):
    return f"{100.0 * covered / total:5.1f}% ({covered}/{total})" if total else "no points"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.list")
    parser.add_argument("--filelist", default="rtl/rfdr.f")
    parser.add_argument("--plan", default="doc/verification.rst", help="test plan")
    parser.add_argument("--build", default="build/test", help="build folder of the test run")
    parser.add_argument("--cache", default="build/ccache", help="ccache folder for the builds")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test")
    args = parser.parse_args()
    start = time.monotonic()

    root = Path(args.root)
    build = Path(args.build).resolve()
    tests = run_tests.read_tests(root / args.list)
    known = run_tests.read_known_issues(root / args.known)
    exclusions = read_exclusions(root, args.exclusions)
    rtl = [fields[0] for _, fields in run_tests.read_table(root / args.filelist)
           if not fields[0].startswith(("+", "-"))]

    # the data comes from the test run; tests missing from it or built from older sources run now
    fresh = run_tests.fresh_results(root, tests.values(), build)
    stale = [test for name, test in tests.items() if name not in fresh]
    if stale:
        print(f"{len(stale)} of {len(tests)} tests have no result from the current sources in "
              f"{args.build}, running them")
        run_tests.run_all(root, stale, build, args.jobs, args.timeout, cache=args.cache)
        fresh = run_tests.fresh_results(root, tests.values(), build)
    else:
        print(f"coverage data of the test run in {args.build}")
    recorded = run_tests.load_results(build)

    # only a passing test counts, because a failed check leaves its lines untested
    files = []
    shortfalls = []
    for name in tests:
        entry = fresh.get(name)
        if entry is None:
            shortfalls.append((f"coverage:{name}", "no result from the current sources"))
        elif not entry["passed"]:
            print(f"not merged: {name} failed ({entry['reason']}), see {entry['log']}")
        elif not Path(entry["coverage"]).exists():
            shortfalls.append((f"coverage:{name}",
                               f"passed but wrote no coverage data, see {entry['log']}"))
        else:
            files.append(Path(entry["coverage"]))
    print(f"coverage data from {len(files)} of {len(tests)} tests")
    if not files:
        print("coverage failed: no passing test wrote coverage data")
        return 1

    # merge, lcov and annotated sources come from verilator_coverage itself
    merged = build / "merged.dat"
    annotate = build / "annotate"
    shutil.rmtree(annotate, ignore_errors=True)
    for command in (["--write", str(merged), *map(str, files)],
                    ["--write-info", str(build / "merged.info"), str(merged)],
                    ["--annotate", str(annotate), str(merged)]):
        result = subprocess.run(["verilator_coverage", *command], cwd=root,
                                capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            print(f"coverage failed: verilator_coverage {command[0]} exited with "
                  f"{result.returncode}")
            return 1
    points = read_points(merged, root)

    # exclusions
    for key in list(points):
        if key[3] in ("line", "branch"):
            for exclusion in exclusions:
                if key[0] == exclusion["file"] and exclusion["test"](key[1]):
                    exclusion["points"] += 1
                    del points[key]
                    break

    # per file figures
    built = {source for entry in recorded["builds"].values() if entry["ok"]
             for source in entry["sources"]}
    totals = defaultdict(lambda: [0, 0])
    print(f"\n{'file':34} {'line':>20} {'branch':>20}")
    for file in [*rtl, "total"]:
        figures = {}
        for kind in ("line", "branch"):
            if file == "total":
                covered, total = totals[kind]
            else:
                counts = [count for key, count in points.items()
                          if key[0] == file and key[3] == kind]
                covered, total = sum(1 for count in counts if count), len(counts)
                totals[kind][0] += covered
                totals[kind][1] += total
            figures[kind] = (covered, total)
        print(f"{file:34} {percent(*figures['line']):>20} {percent(*figures['branch']):>20}")
        if file != "total" and file not in built:
            shortfalls.append((f"coverage:{file}", "not in any testbench that built"))
            continue
        low = {kind: 100.0 * covered / total for kind, (covered, total) in figures.items()
               if total and 100.0 * covered / total < TARGET}
        if low:
            text = ", ".join(f"{kind} {value:.1f}%" for kind, value in low.items())
            shortfalls.append((f"coverage:{'rtl' if file == 'total' else file}",
                               f"{text} against {TARGET:.0f}%"))

    uncovered = []
    sources = {file: (root / file).read_text(errors="replace").splitlines() for file in rtl
               if (root / file).exists()}
    for (file, line, column, kind, name), count in sorted(points.items()):
        if kind in ("line", "branch") and file in sources and not count:
            text = sources[file][line - 1].strip() if line <= len(sources[file]) else ""
            uncovered.append(f"{file}:{line}:{column} {kind} {name}: {text}")

    # cover points: covergroup bins by name, cover properties by place
    waivable = []
    cover = defaultdict(int)
    for (file, line, _, kind, name), count in points.items():
        if kind == "covergroup":
            cover[name.removeprefix("__vlAnonCG_")] += count
        elif kind == "user":
            cover[f"{file}:{line}:{name}"] += count
    hit = sum(1 for count in cover.values() if count)
    print(f"\ncover points: {hit} of {len(cover)} bins hit")
    plan = read_plan(root / args.plan)
    if not plan:
        shortfalls.append(("coverage:plan", f"no cover point found in {args.plan}"))
    for point in plan:
        bins = [name for name in cover if name.split(".")[1:2] == [point]]
        print(f"  {point:24} {sum(1 for name in bins if cover[name])} of {len(bins)} bins hit")
        if not bins:
            waivable.append((f"coverage:{point}", "test plan cover point not in the data"))
    for name, count in sorted(cover.items()):
        if not count:
            waivable.append((f"coverage:{name}", "never hit"))

    print(f"\nexclusions: {len(exclusions)}")
    for exclusion in exclusions:
        print(f"  {exclusion['where']} {exclusion['file']}: {exclusion['points']} points, "
              f"{exclusion['reason']}")
        if not exclusion["points"]:
            shortfalls.append((exclusion["where"], "exclusion matches no coverage point"))

    (build / "uncovered.txt").write_text("".join(line + "\n" for line in uncovered))
    print(f"\n{len(uncovered)} uncovered RTL points listed in {build / 'uncovered.txt'}, "
          f"annotated sources in {annotate}")

    # A line or branch figure, missing data or a stale exclusion always fails. A cover bin that is
    # never hit passes only as a known issue with its reason.
    failed = 0
    for name, text in shortfalls:
        print(f"FAIL {name}: {text}")
        failed += 1
    for name, text in waivable:
        if name in known:
            print(f"known issue: {name}: {text}; listed as: {known[name]}")
        else:
            print(f"FAIL {name}: {text}")
            failed += 1
    for name in known:
        if name.startswith("coverage:") and name not in {item[0] for item in waivable}:
            print(f"known issue, met now: {name}; listed as: {known[name]}")

    print(f"\ncoverage took {time.monotonic() - start:.0f} s")
    print("coverage failed" if failed else "coverage passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
