#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the unchanged module by k-induction on a miter.

Both copies take the same inputs and leave the first cycle in reset from one shared state. Every
register of the mutated copy, memory words included, is cut except the one that the mutated line
writes and those that the relation in dv/equiv/<id>.sv names. A cut register's readers take the
unchanged copy's register, and its own next value is asserted equal to that register. The
registers left uncut are tied to the rest by the relation. The outputs, the cut registers and the
relation are asserted together, so each induction step checks the two copies' next-state logic
over one shared state. A relation that assigns legal has it assumed on every cycle, which holds
the inputs to what the module's callers drive.
"""

import argparse
import json
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

PROOFS = Path(__file__).resolve().parent / "equiv"
FLOP = re.compile(r"^\$\w*(dff|dlatch)\w*$|^\$ff$")
DEPTH = 1
TIMEOUT = 1800


def relation_file(mutant):
    return PROOFS / f"{mutant.id}.sv"


def module_name(path):
    match = re.search(r"^module\s+(\w+)", Path(path).read_text(), re.M)
    return match[1] if match else None


def sources(root):
    names = (Path(root) / "rtl/rfdr.f").read_text().split()
    return [Path(root) / name for name in names if not name.startswith(("+", "-"))]


def yosys(script, folder, name):
    (folder / f"{name}.ys").write_text(script)
    log = folder / f"{name}.log"
    with open(log, "w") as handle:
        result = subprocess.run(["yosys", "-q", "-s", f"{name}.ys"], cwd=folder, stdout=handle,
                                stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def read_command(top, files):
    return ("read_slang -D FORMAL --ignore-assertions --ignore-timing --allow-hierarchical-const --top " + top + " " +
            " ".join(str(path) for path in files))


def ports_of(gold_root, module, folder):
    """Ports of the unchanged module."""
    ok, log = yosys(f"{read_command(module, sources(gold_root))}\n"
                    f"hierarchy -top {module}\nwrite_json {module}.json\n", folder, "ports")
    if not ok:
        return None, f"yosys cannot read {module}, see {log}"
    netlist = json.loads((folder / f"{module}.json").read_text())["modules"][module]
    return [(name, port["direction"], len(port["bits"]))
            for name, port in netlist["ports"].items()], ""


def target(mutant):
    """Name the mutated line writes to, if it is an assignment."""
    match = re.match(r"^(?:assign\s+)?([\w.]+)(?:\[[^\]]*\])*\s+<?=", mutant.new)
    return match[1] if match else None


def assumes_inputs(mutant):
    """A relation that drives legal holds the inputs to it, as the module's own callers do."""
    return re.search(r"\bassign\s+legal\b", relation_file(mutant).read_text()) is not None


def write_miter(mutant, module, ports, folder):
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    lines = [f"module {module}_miter ("]
    lines += [f"    input logic [{width - 1}:0] {name}{',' if index < len(inputs) - 1 else ''}"
              for index, (name, width) in enumerate(inputs)]
    lines += [");", ""]
    for side in ("gold", "gate"):
        lines += [f"  logic [{width - 1}:0] {side}_{name};" for name, width in outputs]
    lines.append("")
    for side, kind in (("gold", module), ("gate", f"{module}_mutant")):
        connections = [f"      .{name}({name})" for name, _ in inputs]
        connections += [f"      .{name}({side}_{name})" for name, _ in outputs]
        lines += [f"  {kind} {side} ("] + [",\n".join(connections)] + ["  );", ""]

    lines += ["  (* keep *) logic initial_q = 1'b1;", "",
              "  always_ff @(posedge clk_i) begin", "    initial_q <= 1'b0;", "  end", "",
              "  (* keep *) logic reset_first;",
              "  (* keep *) logic same_outputs;", "  (* keep *) logic relation;",
              *(["  (* keep *) logic legal;"] if assumes_inputs(mutant) else []), "",
              "  assign reset_first = !initial_q || !rst_ni;",
              "  assign same_outputs = " + " &&\n      ".join(
                  [f"gold_{name} == gate_{name}" for name, _ in outputs]) + ";",
              f"  `include \"{relation_file(mutant).name}\"", "", "endmodule", ""]
    (folder / "miter.sv").write_text("\n".join(lines))


def cut(text, top, left_out):
    """Cut the mutated copy's registers in the flattened miter.

    Return the new text, the number of register parts cut and the names of those left uncut.
    Each register bit of the gate copy whose name has a twin in the gold copy is moved to a wire
    named <name>$own, the gate name is driven by the gold twin, and the wire cut_same is the AND
    of the equalities between each moved part and its twin.
    """
    lines = text.splitlines()
    start = lines.index(f"module \\{top}")
    end = lines.index("end", start)
    declarations = {}
    for line in lines[start:end]:
        match = re.match(r"^  wire .*?(\\\S+)$", line)
        if match:
            declarations[match[1]] = line
    owned = {}
    compares = []
    uncut = set()
    in_flop = False
    for index in range(start, end):
        line = lines[index]
        if line.startswith("  cell "):
            in_flop = bool(FLOP.match(line.split()[1]))
        elif in_flop and line.startswith("    connect \\Q "):
            tokens = line[len("    connect \\Q "):].strip("{} ").split()
            new_tokens = []
            for position, token in enumerate(tokens):
                twin = "\\gold." + token[len("\\gate."):]
                if token.startswith("\\gate.") and twin in declarations \
                        and token[len("\\gate."):] not in left_out:
                    owned[token] = token + "$own"
                    part = tokens[position + 1] if position + 1 < len(tokens) and \
                        tokens[position + 1].startswith("[") else ""
                    compares.append((f"{token}$own {part}".strip(), f"{twin} {part}".strip(),
                                     f"{token} {part}".strip()))
                    new_tokens.append(token + "$own")
                else:
                    if token.startswith("\\gate."):
                        uncut.add(token[len("\\gate."):])
                    new_tokens.append(token)
            body = " ".join(new_tokens)
            lines[index] = "    connect \\Q " + (f"{{ {body} }}" if len(new_tokens) > 1 and
                                                   "{" in line else body)
    if not compares:
        return text, 0, uncut

    # wires are declared ahead of the cells that use them
    wires = [declarations[name].replace(name, own) for name, own in owned.items()]
    wires += [f"  wire $cut_eq_{number}" for number in range(len(compares))]
    wires.append("  wire \\cut_same")
    added = []
    bits = []
    for number, (own, twin, name) in enumerate(compares):
        width = width_of(own, declarations, owned)
        added += [f"  cell $eq $cut_eq_cell_{number}",
                  "    parameter \\A_SIGNED 0", "    parameter \\B_SIGNED 0",
                  f"    parameter \\A_WIDTH {width}", f"    parameter \\B_WIDTH {width}",
                  "    parameter \\Y_WIDTH 1",
                  f"    connect \\A {own}", f"    connect \\B {twin}",
                  f"    connect \\Y $cut_eq_{number}", "  end",
                  f"  connect {name} {twin}"]
        bits.append(f"$cut_eq_{number}")
    added += ["  cell $reduce_and $cut_same_cell",
              "    parameter \\A_SIGNED 0", f"    parameter \\A_WIDTH {len(bits)}",
              "    parameter \\Y_WIDTH 1",
              f"    connect \\A {{ {' '.join(bits)} }}" if len(bits) > 1 else
              f"    connect \\A {bits[0]}",
              "    connect \\Y \\cut_same", "  end"]
    lines = lines[:start + 1] + wires + lines[start + 1:end] + added + lines[end:]
    return "\n".join(lines) + "\n", len(compares), uncut


def width_of(part, declarations, owned):
    """Width of a wire or of one slice of it, from its declaration."""
    name, _, select = part.partition(" ")
    if select:
        high, _, low = select.strip("[]").partition(":")
        return abs(int(high) - int(low or high)) + 1
    original = next(key for key, value in owned.items() if value == name)
    match = re.search(r"\bwidth (\d+)", declarations[original])
    return int(match[1]) if match else 1


def prove(mutant, gold_root, gate_root, folder, depth=DEPTH, timeout=TIMEOUT):
    """Return (equivalent, verdict) for a mutant already applied under gate_root."""
    folder = Path(folder).resolve()
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    relation = relation_file(mutant)
    module = module_name(Path(gold_root) / mutant.file)
    if module is None:
        return False, f"no module in {mutant.file}"
    ports, error = ports_of(Path(gold_root).resolve(), module, folder)
    if ports is None:
        return False, error

    # the mutated copy under its own module name, next to the unchanged hierarchy
    text = (Path(gate_root) / mutant.file).read_text()
    if text == (Path(gold_root) / mutant.file).read_text():
        return False, f"the mutated copy of {mutant.file} is the same as the unchanged one"
    (folder / "mutant.sv").write_text(re.sub(rf"^module\s+{module}\b", f"module {module}_mutant",
                                             text, count=1, flags=re.M))
    write_miter(mutant, module, ports, folder)
    shutil.copy(relation, folder / relation.name)

    top = f"{module}_miter"
    files = sources(Path(gold_root).resolve()) + [folder / "mutant.sv", folder / "miter.sv"]
    # an out-of-range read of a memory word, which no pointer of the design makes, reads zero in
    # both copies
    ok, log = yosys(f"{read_command(top, files)} -I {folder}\nhierarchy -top {top}\nproc\n"
                    "flatten\nmemory_map\nsetundef -undriven -zero\nwrite_rtlil miter.il\n",
                    folder, "miter")
    if not ok:
        return False, f"yosys cannot build the miter, see {log}"
    # the register the mutated line writes and every register of the mutated copy that the
    # relation names stay uncut
    left_out = set(re.findall(r"\bgate\.([\w.]+)", relation.read_text()))
    left_out |= {target(mutant)} - {None}
    cut_text, count, uncut = cut((folder / "miter.il").read_text(), top, left_out)
    if not count:
        return False, f"no register of the mutated copy could be cut, see {folder / 'miter.il'}"
    (folder / "cut.il").write_text(cut_text)

    legal = "add -assume legal\n" if assumes_inputs(mutant) else ""
    (folder / "miter.sby").write_text(
        f"[options]\nmode prove\ndepth {depth}\n\n[engines]\nsmtbmc bitwuzla\n\n[script]\n"
        f"read_rtlil {folder / 'cut.il'}\n"
        f"select -module {top}\n"
        "add -assume reset_first\n"
        f"{legal}"
        "add -assume cut_same -if initial_q\n"
        "add -assert cut_same\n"
        "add -assert same_outputs\n"
        "add -assert relation\n"
        "select -clear\n"
        f"prep -top {top}\n")
    log = folder / "sby.log"
    started = time.monotonic()
    with open(log, "w") as handle:
        try:
            subprocess.run(["sby", "-f", "miter.sby"], cwd=folder, stdout=handle,
                           stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return False, f"its miter proof timed out after {timeout} s, see {log}"
    status = folder / "miter" / "status"
    verdict = status.read_text().split()[0] if status.exists() else "no verdict"
    if verdict == "PASS":
        return True, (f"equivalent by a miter with {count} register parts cut and "
                      f"{' '.join(sorted(uncut)) or 'none'} related, proved by k-induction at "
                      f"depth {depth} in {time.monotonic() - started:.0f} s "
                      f"({relation.relative_to(PROOFS.parent.parent)})")
    return False, f"its miter proof gave {verdict}, see {log}"


def main():
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    import mutants

    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="row of the mutant table")
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--build", default="build/miter")
    parser.add_argument("--depth", type=int, default=DEPTH)
    args = parser.parse_args()
    rows = [row for row in mutants.read_table(args.table) if row.id == args.id]
    if not rows:
        sys.exit(f"no row {args.id} in {args.table}")
    work = Path(args.build) / args.id
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", work / "gate" / "rtl")
    error, note = mutants.apply(rows[0], work / "gate")
    if error:
        sys.exit(f"cannot apply {args.id}: {error}")
    equivalent, verdict = prove(rows[0], ".", work / "gate", work / "proof", args.depth)
    print(f"{'PASS' if equivalent else 'FAIL'} {args.id} {verdict}")
    return 0 if equivalent else 1


if __name__ == "__main__":
    sys.exit(main())
