#!/usr/bin/env python3
import argparse
import re
import sys

LARGEST_BLOCKS = 25

# make pnr lays the design out whole only below this many cells
WHOLE_DESIGN_LIMIT = 40000


def read_modules(path, top):
    modules = {}
    name = None
    with open(path) as handle:
        for line in handle:
            header = re.match(r"=== (.+) ===", line)
            if header:
                name = header.group(1)
                if name == "design hierarchy":
                    name = None
                    continue
                instance = name.split("$" + top + ".", 1)[1] if "$" + top + "." in name else ""
                modules[name] = {"instance": instance, "type": name.split("$", 1)[0],
                                 "cells": 0, "flops": 0, "macros": 0, "area": None,
                                 "listed_area": 0.0, "stated_cells": None}
                continue
            if name is None:
                continue
            total = re.match(r"\s+(\d+)\s+\S+\s+cells\s*$", line)
            if total:
                modules[name]["stated_cells"] = int(total.group(1))
                continue
            cell = re.match(r"\s+(\d+)\s+(\S+)\s+((sg13g2|RM_IHPSG13)_\w+)\s*$", line)
            if cell:
                count = int(cell.group(1))
                modules[name]["listed_area"] += float(cell.group(2))
                modules[name]["cells"] += count
                if cell.group(3).startswith(("sg13g2_df", "sg13g2_sdf", "sg13g2_dll")):
                    modules[name]["flops"] += count
                if cell.group(3).startswith("RM_IHPSG13"):
                    modules[name]["macros"] += count
                continue
            area = re.match(r"\s+Chip area for (top )?module '\\?(\S+)': ([0-9.]+)", line)
            if area and area.group(2) == name and not area.group(1):
                modules[name]["area"] = float(area.group(3))
    if not modules:
        sys.exit(f"{path}: no module statistics")
    for name, module in modules.items():
        # a cell left unmapped or outside both libraries would be missed by the counts
        if module["stated_cells"] != module["cells"]:
            sys.exit(f"{path}: {name} states {module['stated_cells']} cells, "
                     f"{module['cells']} are library cells")
        if module["area"] is None:
            # the top module reports its area with submodules, so its own cells are summed
            if name != top:
                sys.exit(f"{path}: no local area for {name}")
            module["area"] = module["listed_area"]
    return modules


def read_units(path):
    with open(path) as handle:
        return [line.strip().split("/", 1)[1] for line in handle if line.strip()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--area", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    modules = read_modules(args.area, args.top)
    units = read_units(args.units)
    # a unit synthesized on its own may have no rfdr_ instances below it
    if not units and len(modules) > 1:
        sys.exit(f"{args.units}: no units")

    totals = {unit: {"cells": 0, "flops": 0, "macros": 0, "area": 0.0} for unit in units}
    totals["(top)"] = {"cells": 0, "flops": 0, "macros": 0, "area": 0.0}
    for name, module in modules.items():
        owner = "(top)"
        for unit in units:
            if module["instance"] == unit or module["instance"].startswith(unit + "."):
                owner = unit
        if owner == "(top)" and name != args.top:
            sys.exit(f"{name} belongs to no unit in {args.units}")
        for key in ("cells", "flops", "macros"):
            totals[owner][key] += module[key]
        totals[owner]["area"] += module["area"]

    total_cells = sum(unit["cells"] for unit in totals.values())
    lines = ["Cells by unit (mapped to the slow corner library, before flatten and repair_design)",
             "", f"{'unit':32} {'cells':>8} {'flops':>8} {'macros':>6} {'area um2':>12}"]
    for unit in sorted(totals, key=lambda unit: -totals[unit]["cells"]):
        entry = totals[unit]
        lines.append(f"{unit:32} {entry['cells']:8d} {entry['flops']:8d} {entry['macros']:6d} "
                     f"{entry['area']:12.0f}")
    lines.append(f"{'total':32} {total_cells:8d} "
                 f"{sum(unit['flops'] for unit in totals.values()):8d} "
                 f"{sum(unit['macros'] for unit in totals.values()):6d} "
                 f"{sum(unit['area'] for unit in totals.values()):12.0f}")
    verdict = "exceeds" if total_cells > WHOLE_DESIGN_LIMIT else "is within"
    lines += ["", f"The design has {total_cells} cells, so it {verdict} the "
              f"{WHOLE_DESIGN_LIMIT} cell limit of a whole-design layout run.", "",
              f"{LARGEST_BLOCKS} largest blocks by own cells (submodules excluded)", "",
              f"{'instance':56} {'module':22} {'cells':>7} {'flops':>7} {'area um2':>10}"]
    blocks = sorted(modules.values(), key=lambda module: -module["cells"])[:LARGEST_BLOCKS]
    for module in blocks:
        lines.append(f"{module['instance'] or '(top)':56} {module['type']:22} "
                     f"{module['cells']:7d} {module['flops']:7d} {module['area']:10.0f}")

    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    try:
        main()
    except OSError as error:
        sys.exit(f"{error.filename}: {error.strerror}")
