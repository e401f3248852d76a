#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL over the tests in dv/tests.list."""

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

COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
TARGET = 90.0
EXCLUSION = re.compile(r"(\S+)\s+(/.+?/|\d+(?:-\d+)?)\s+(\S.*)")
FIGURE = re.compile(r"\b(line|branch) (\d+(?:\.\d)?)%")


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
        if where.startswith("/"):
            pattern = re.compile(where[1:-1])
            source = (Path(root) / file).read_text(errors="replace").splitlines()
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


def built_sources(build_dir, root):
    """Every source file that went into a testbench that built."""
    sources = set()
    for listing in Path(build_dir).glob("*/obj/*__verFiles.dat"):
        for line in listing.read_text().splitlines():
            if line.startswith("S "):
                name = line.rsplit('"', 2)[-2]
                sources.add(os.path.relpath(Path(root, name).resolve(), Path(root).resolve()))
    return sources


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
    parser.add_argument("--build", default="build/coverage")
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

    # stale data from an earlier run must never be merged
    data = build / "data"
    shutil.rmtree(data, ignore_errors=True)
    data.mkdir(parents=True)
    runs = [run_tests.Test(test.name, test.testbench,
                           [*test.plusargs, f"+verilator+coverage+file+{data / test.name}.dat"],
                           test.seed) for test in tests.values()]
    results = run_tests.run_all(root, runs, build, args.jobs, args.timeout, COVERAGE_FLAGS)

    # only a passing test counts, because a failed check leaves its lines untested
    files = []
    silent = []
    for name in tests:
        passed, reason, log = results[name]
        if not passed:
            print(f"not merged: {name} failed ({reason}), see {log}")
        elif not (data / f"{name}.dat").exists():
            print(f"not merged: {name} passed but wrote no coverage data, see {log}")
            silent.append(name)
        else:
            files.append(data / f"{name}.dat")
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
    shortfalls = [(f"coverage:{name}", "passed but wrote no coverage data", {}) for name in silent]
    built = built_sources(build, root)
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
            shortfalls.append((f"coverage:{file}", "not in any testbench that built",
                               {"line": 0.0, "branch": 0.0}))
            continue
        low = {kind: 100.0 * covered / total for kind, (covered, total) in figures.items()
               if total and 100.0 * covered / total < TARGET}
        if low:
            text = ", ".join(f"{kind} {value:.1f}%" for kind, value in low.items())
            shortfalls.append((f"coverage:{'rtl' if file == 'total' else file}",
                               f"{text} against {TARGET:.0f}%", low))

    uncovered = []
    sources = {file: (root / file).read_text(errors="replace").splitlines() for file in rtl
               if (root / file).exists()}
    for (file, line, column, kind, name), count in sorted(points.items()):
        if kind in ("line", "branch") and file in sources and not count:
            text = sources[file][line - 1].strip() if line <= len(sources[file]) else ""
            uncovered.append(f"{file}:{line}:{column} {kind} {name}: {text}")

    # cover points: covergroup bins by name, cover properties by place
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
        shortfalls.append(("coverage:plan", f"no cover point found in {args.plan}", {}))
    for point in plan:
        bins = [name for name in cover if name.split(".")[1:2] == [point]]
        print(f"  {point:24} {sum(1 for name in bins if cover[name])} of {len(bins)} bins hit")
        if not bins:
            shortfalls.append((f"coverage:{point}", "test plan cover point not in the data", {}))
    for name, count in sorted(cover.items()):
        if not count:
            shortfalls.append((f"coverage:{name}", "never hit", {}))

    print(f"\nexclusions: {len(exclusions)}")
    for exclusion in exclusions:
        print(f"  {exclusion['where']} {exclusion['file']}: {exclusion['points']} points, "
              f"{exclusion['reason']}")
        if not exclusion["points"]:
            shortfalls.append((exclusion["where"], "exclusion matches no coverage point", {}))

    (build / "uncovered.txt").write_text("".join(line + "\n" for line in uncovered))
    print(f"\n{len(uncovered)} uncovered RTL points listed in {build / 'uncovered.txt'}, "
          f"annotated sources in {annotate}")

    # a shortfall passes only as a known issue that states a figure it still meets
    failed = 0
    for name, text, low in shortfalls:
        listed = known.get(name)
        figures = {kind: float(value) for kind, value in FIGURE.findall(listed or "")}
        if listed is None:
            print(f"FAIL {name}: {text}")
            failed += 1
        elif low and not set(low) <= set(figures):
            print(f"FAIL {name}: {text}; the known issue must state the figure ({listed})")
            failed += 1
        elif any(round(value, 1) < figures[kind] for kind, value in low.items()):
            print(f"FAIL {name}: {text}, below the figure listed as known: {listed}")
            failed += 1
        else:
            print(f"known issue: {name}: {text}; listed as: {listed}")
    for name in known:
        if name.startswith("coverage:") and name not in {item[0] for item in shortfalls}:
            print(f"known issue, target met now: {name}; listed as: {known[name]}")

    print(f"\ncoverage took {time.monotonic() - start:.0f} s")
    print("coverage failed" if failed else "coverage passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
