#!/usr/bin/env python3
import argparse
import csv
import re
import sys

WORST_DISTINCT = 20
WORST_ENDPOINTS = 10


def register_name(pin):
    # flops are named after their register with a _reg suffix, macros and ports keep their pin
    pin = pin.replace("\\", "")
    if "/" not in pin:
        return pin
    instance, port = pin.rsplit("/", 1)
    if instance.endswith("_reg"):
        return instance[: -len("_reg")]
    return pin


def unit_of(pin, units):
    pin = pin.replace("\\", "")
    if "/" not in pin:
        return "(port)"
    for unit in units:
        if pin.startswith(unit + "."):
            return unit
    return "(top)"


def bus_of(name):
    # bit and word indices of the last name component are dropped, generate indices are kept
    head, dot, last = name.rpartition(".")
    return head + dot + re.sub(r"\[\d+\]", "", last)


def read_units(path):
    units = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line:
                units.append(line.split("/", 1)[1] if "/" in line else line)
    return sorted(units, key=len, reverse=True)


def read_paths(path, units):
    paths = []
    with open(path) as handle:
        reader = csv.DictReader(handle, delimiter="\t")
        expected = {"slack", "arrival", "stages", "max_stage", "max_stage_pin", "startpoint",
                    "endpoint"}
        if reader.fieldnames is None or not expected <= set(reader.fieldnames):
            sys.exit(f"{path}: header is not {sorted(expected)}")
        for number, row in enumerate(reader, start=2):
            try:
                paths.append({
                    "slack": float(row["slack"]),
                    "arrival": float(row["arrival"]),
                    "stages": int(row["stages"]),
                    "max_stage": float(row["max_stage"]),
                    "max_stage_pin": row["max_stage_pin"].replace("\\", ""),
                    "start": register_name(row["startpoint"]),
                    "end": register_name(row["endpoint"]),
                    "start_unit": unit_of(row["startpoint"], units),
                    "end_unit": unit_of(row["endpoint"], units),
                })
            except (TypeError, ValueError) as error:
                sys.exit(f"{path}:{number}: cannot parse ({error})")
    if not paths:
        sys.exit(f"{path}: no timing paths")
    return paths


def describe(path):
    return (f"{path['slack']:9.3f} {path['arrival']:8.3f} {path['stages']:6d} "
            f"{path['max_stage']:9.3f}  {path['start']}  ->  {path['end']}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True)
    parser.add_argument("--endpoints", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--stage", default="after repair_design, before placement")
    args = parser.parse_args()

    units = read_units(args.units)
    paths = read_paths(args.endpoints, units)
    paths.sort(key=lambda path: path["slack"])

    worst = {}
    failing = {}
    for path in paths:
        for unit in {path["start_unit"], path["end_unit"]}:
            worst.setdefault(unit, path)
        if path["slack"] < 0:
            failing[path["end_unit"]] = failing.get(path["end_unit"], 0) + 1

    distinct = {}
    for path in paths:
        key = (bus_of(path["start"]), bus_of(path["end"]))
        if key in distinct:
            distinct[key]["bits"] += 1
        elif len(distinct) < WORST_DISTINCT:
            distinct[key] = dict(path, bits=1)

    header = "    slack  arrival stages max_stage  startpoint  ->  endpoint"
    lines = [f"Worst setup path by unit (ns, {args.stage})", "",
             f"{'unit':32} {'failing':>7}  worst path", f"{'':32} {'':>7}  {header.strip()}"]
    for unit in sorted(worst, key=lambda unit: worst[unit]["slack"]):
        lines.append(f"{unit:32} {failing.get(unit, 0):7d}  {describe(worst[unit]).strip()}")
    lines += ["", "The failing column counts failing endpoints inside the unit.", "",
              f"{WORST_DISTINCT} worst distinct paths (bit indices merged)", "", header + "  bits"]
    for path in distinct.values():
        lines.append(f"{describe(path)}  ({path['bits']})")
        lines.append(f"{'':36}largest stage at {path['max_stage_pin']}")
    lines += ["", f"{WORST_ENDPOINTS} worst endpoints", "",
              f"{'slack':>9}  {'unit':24} endpoint  <-  startpoint, its unit"]
    for path in paths[:WORST_ENDPOINTS]:
        lines.append(f"{path['slack']:9.3f}  {path['end_unit']:24} {path['end']}  <-  "
                     f"{path['start']}, {path['start_unit']}")
    lines += ["", "Arrival counts from the launching clock edge. Stages are the cells on the path,",
              "max_stage the largest delay of one stage, net included."]

    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    try:
        main()
    except OSError as error:
        sys.exit(f"{error.filename}: {error.strerror}")
