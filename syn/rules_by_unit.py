#!/usr/bin/env python3
import argparse
import csv
import re
import sys

from paths_by_unit import read_units, unit_of

COLUMNS = ["kind", "pin", "limit", "value", "slack", "net", "driver", "driver_cell", "loads",
           "unit_driver", "tied"]
KINDS = ["slew", "load", "fanout"]
COUNT_LINE = re.compile(r"slew, load and fanout violations left by repair_design (\d+)$")


def read_rules(path, units):
    rules = []
    with open(path) as handle:
        reader = csv.DictReader(handle, delimiter="\t")
        if reader.fieldnames != COLUMNS:
            sys.exit(f"{path}: header is not {COLUMNS}")
        for number, row in enumerate(reader, start=2):
            try:
                if row["kind"] not in KINDS or row["tied"] not in ("0", "1"):
                    raise ValueError(f"kind {row['kind']}, tied {row['tied']}")
                rules.append({
                    "kind": row["kind"],
                    "pin": row["pin"].replace("\\", ""),
                    "slack": float(row["slack"]),
                    "net": row["net"].replace("\\", ""),
                    "driver": row["driver"].replace("\\", ""),
                    "driver_cell": row["driver_cell"],
                    "loads": int(row["loads"]),
                    "unit": unit_of(row["unit_driver"], units),
                    "tied": row["tied"] == "1",
                })
            except (TypeError, ValueError) as error:
                sys.exit(f"{path}:{number}: cannot parse ({error})")
    return rules


def read_count(path):
    with open(path) as handle:
        for line in handle:
            match = COUNT_LINE.match(line.strip())
            if match:
                return int(match.group(1))
    sys.exit(f"{path}: no count of violations left by repair_design")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True)
    parser.add_argument("--rules", required=True)
    parser.add_argument("--summary", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--stage", default="after repair_design, before placement")
    args = parser.parse_args()

    units = read_units(args.units)
    rules = [rule for rule in read_rules(args.rules, units) if not rule["tied"]]
    expected = read_count(args.summary)
    if len(rules) != expected:
        sys.exit(f"{args.rules}: {len(rules)} violations off constant nets, "
                 f"{args.summary} counts {expected}")

    by_unit = {}
    nets = {}
    for rule in rules:
        counts = by_unit.setdefault(rule["unit"], dict.fromkeys(KINDS, 0))
        counts[rule["kind"]] += 1
        net = nets.setdefault((rule["net"], rule["kind"]), dict(rule, pins=0))
        net["pins"] += 1
        net["slack"] = min(net["slack"], rule["slack"])

    lines = [f"Slew, load and fanout violations by unit ({args.stage})", "",
             f"{'unit':32} {'slew':>6} {'load':>6} {'fanout':>6}"]
    for unit in sorted(by_unit, key=lambda unit: -sum(by_unit[unit].values())):
        counts = by_unit[unit]
        lines.append(f"{unit:32} {counts['slew']:6d} {counts['load']:6d} {counts['fanout']:6d}")
    lines.append(f"{'total':32} " + " ".join(
        f"{sum(counts[kind] for counts in by_unit.values()):6d}" for kind in KINDS))
    lines += ["", "Violating nets, worst first", "",
              f"{'kind':6} {'pins':>4} {'loads':>5} {'slack':>8}  {'unit':24} net  (driver, cell)"]
    for net in sorted(nets.values(), key=lambda net: net["slack"]):
        lines.append(f"{net['kind']:6} {net['pins']:4d} {net['loads']:5d} {net['slack']:8.3f}  "
                     f"{net['unit']:24} {net['net']}  ({net['driver']}, {net['driver_cell']})")
    lines += ["", "The unit is that of the first cell behind the buffers and inverters that the",
              "timing steps placed at the top. Pins counts the violating pins of the net, loads",
              "its load pins and output ports. Nets driven by a tie cell are left out."]

    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    try:
        main()
    except OSError as error:
        sys.exit(f"{error.filename}: {error.strerror}")
