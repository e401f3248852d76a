#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold", "recovery", "removal")
SIGNOFF_FIELDS = {
    **{f"corner {corner} {check}": float for corner in CORNERS for check in CHECKS},
    "clock tree latency fast earliest": float,
    "clock tree latency slow latest": float,
    **{f"io reference latency {corner}": float for corner in CORNERS},
    "cells": int,
    "cell area": float,
    "macros": int,
    "fill and decap cells": int,
    "routed nets": int,
    "unrouted nets": int,
}


def read_signoff(path):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"(.*?) (-?[0-9.]+)", line.strip())
        if line.startswith("core "):
            continue
        if not match or match.group(1) not in SIGNOFF_FIELDS:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
        figures[match.group(1)] = SIGNOFF_FIELDS[match.group(1)](match.group(2))
    missing = sorted(set(SIGNOFF_FIELDS) - set(figures))
    if missing:
        raise ValueError(f"{path}: no line for {', '.join(missing)}")
    return figures


def read_route_violations(path):
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ValueError(f"{path}: no {key}")
    return int(metrics[key])


def read_wall_time(logs):
    seconds = 0.0
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = re.match(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec", line)
            if match:
                value = 0.0
                for field in match.group(1).split(":"):
                    value = value * 60 + float(field)
                seconds += value
    return seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="work folder of one flow run")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--summary", help="file to append the result line to")
    args = parser.parse_args()

    work = Path(args.work)
    reports = work / "reports" / "ihp-sg13g2" / "rfdr" / "base"
    logs = work / "logs" / "ihp-sg13g2" / "rfdr" / "base"
    try:
        figures = read_signoff(reports / "rfdr_signoff.rpt")
        violations = read_route_violations(logs / "5_2_route.json")
        wall = read_wall_time(logs)
    except (OSError, ValueError, json.JSONDecodeError) as error:
        print(f"FAIL {args.unit}: {error}")
        return 1

    problems = []
    for corner in CORNERS:
        for check in CHECKS:
            slack = figures[f"corner {corner} {check}"]
            if slack < 0:
                problems.append(f"{check} slack {slack:.3f} ns at the {corner} corner")
    if figures["unrouted nets"]:
        problems.append(f"{figures['unrouted nets']} unrouted nets")
    if violations:
        problems.append(f"{violations} router DRC violations")

    line = (f"{args.unit:24} cells {figures['cells']:6d}  area {figures['cell area']:10.1f} um2  "
            f"macros {figures['macros']}  "
            + "  ".join(f"{corner} " + " ".join(f"{check} {figures[f'corner {corner} {check}']:.3f}"
                                                 for check in CHECKS) for corner in CORNERS)
            + f"  io clock {figures['io reference latency fast']:.2f}/"
            f"{figures['io reference latency slow']:.2f} tree "
            f"{figures['clock tree latency fast earliest']:.2f}..{figures['clock tree latency slow latest']:.2f}"
            + f"  routed {figures['routed nets']}  unrouted {figures['unrouted nets']}"
            f"  drc {violations}  wall {wall / 3600:.2f} h")
    verdict = f"FAIL {args.unit}: {', '.join(problems)}" if problems else f"PASS {args.unit}"
    if args.summary:
        with open(args.summary, "a") as handle:
            handle.write(line + "\n" + verdict + "\n")
    print(line)
    print(verdict)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
