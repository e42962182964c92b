#!/usr/bin/env python3
# =============================================================================
# join_netlist.py : unit netlists joined under their glue
# =============================================================================
"""Join the unit netlists of one build into the netlist that layout takes.

Every row of the unit list was synthesized alone by gatesyn into
UNIT/in/net/MODULE.v. A glue row holds the logic of its module with the
units below it as black boxes, named as gatesyn ref names them in
UNIT/in/ref.v.boxes (MODULE__HASH for each set of parameters, the bare module
name where there are none). Each box is replaced by the netlist of the unit
with that module and those parameters, renamed to the box's name. Only the
module line changes, so every module of the output is the netlist that its
unit proof covers. The manifest gives the unit and SHA-256 of each module's
source file.
"""

import argparse
import hashlib
import re
import sys
from pathlib import Path

BOX_COMMENT = re.compile(r"^// (\w+): (\w+) #\((.*)\)$")
BOX_PARAM = re.compile(r"\.(\w+)\(32'sh([0-9a-fA-F]+)\)")
BOX_MODULE = re.compile(r"^module (\w+)\(([^)]*)\);", re.M)
MODULE_LINE = re.compile(r"^module (\w+)\(", re.M)


class JoinError(Exception):
    pass


def read_units(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split()
        params = dict(word.split("=", 1) for word in words[5:])
        rows.append({
            "unit": words[0],
            "module": words[1],
            "count": int(words[2]),
            "boxes": [] if words[4] == "-" else words[4].split(","),
            "params": {name: int(value) for name, value in params.items()},
        })
    return rows


def read_boxes(path):
    """Box name to module, parameters and port names."""
    text = path.read_text()
    params = {}
    for line in text.splitlines():
        match = BOX_COMMENT.match(line)
        if match:
            params[match.group(1)] = (
                match.group(2),
                {name: int(value, 16) for name, value in BOX_PARAM.findall(match.group(3))},
            )
    boxes = {}
    for match in BOX_MODULE.finditer(text):
        name = match.group(1)
        ports = [port.strip() for port in match.group(2).split(",")]
        module, values = params.get(name, (name, {}))
        boxes[name] = {"module": module, "params": values, "ports": ports}
    return boxes


def netlist_of(eq_dir, row):
    path = Path(eq_dir) / row["unit"] / "in" / "net" / f"{row['module']}.v"
    if not path.is_file():
        raise JoinError(f"no netlist {path}")
    text = path.read_text()
    modules = MODULE_LINE.findall(text)
    if modules != [row["module"]]:
        raise JoinError(f"{path}: expected the one module {row['module']}, found {modules}")
    return path, text


def ports_of(text):
    match = BOX_MODULE.search(text)
    return [port.strip() for port in match.group(2).split(",")]


def rename(text, old, new):
    result, count = MODULE_LINE.subn(lambda match: f"module {new}(", text, count=1)
    if count != 1:
        raise JoinError(f"module {old} not found")
    return result


def children(rows, prefix):
    """Rows directly below the glue of prefix: units, and the glue of a split module."""
    found = []
    for row in rows:
        if not row["unit"].startswith(prefix):
            continue
        rest = row["unit"][len(prefix):]
        if "." not in rest and rest != "glue":
            found.append(row)
        elif rest.count(".") == 1 and rest.endswith(".glue"):
            found.append(row)
    return found


def join(eq_dir, rows, top):
    by_unit = {row["unit"]: row for row in rows}
    used = set()
    modules = []

    def add(name, row, text):
        digest = hashlib.sha256(text.encode()).hexdigest()
        renamed = text if name == row["module"] else rename(text, row["module"], name)
        modules.append((name, row["unit"], digest, renamed))
        used.add(row["unit"])

    # Walk the glue rows from the top down
    def expand(glue_row, name):
        prefix = glue_row["unit"][:-len("glue")]
        path, text = netlist_of(eq_dir, glue_row)
        add(name, glue_row, text)
        boxes = read_boxes(Path(eq_dir) / glue_row["unit"] / "in" / "ref.v.boxes")
        for box, info in boxes.items():
            matches = [row for row in children(rows, prefix)
                       if row["module"] == info["module"] and row["params"] == info["params"]]
            if len(matches) != 1:
                raise JoinError(f"box {box} of {glue_row['unit']}: {len(matches)} matching units")
            row = matches[0]
            if row["boxes"]:
                expand(row, box)
                continue
            path, text = netlist_of(eq_dir, row)
            if ports_of(text) != info["ports"]:
                raise JoinError(f"box {box}: ports of {path} differ from the box")
            add(box, row, text)

    tops = [row for row in rows if row["unit"] == "glue" and row["module"] == top]
    if len(tops) != 1:
        raise JoinError(f"no glue row for {top}")
    expand(tops[0], top)

    unused = sorted(set(by_unit) - used)
    if unused:
        raise JoinError(f"units not in the netlist: {' '.join(unused)}")
    names = [name for name, _, _, _ in modules]
    if len(names) != len(set(names)):
        raise JoinError("a module name appears twice")
    return modules


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--units", required=True)
    parser.add_argument("--dir", required=True, help="folder of the unit folders")
    parser.add_argument("--top", required=True)
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--manifest", required=True)
    args = parser.parse_args()

    try:
        modules = join(args.dir, read_units(args.units), args.top)
    except JoinError as error:
        print(f"join_netlist: {error}", file=sys.stderr)
        return 1

    with open(args.output, "w") as handle:
        for _, _, _, text in modules:
            handle.write(text if text.endswith("\n") else text + "\n")
    with open(args.manifest, "w") as handle:
        for name, unit, digest, _ in modules:
            handle.write(f"{unit:20} {name:40} {digest}\n")
    # Totals of the unit reports, each unit counted once for every instance
    totals = {"cells": 0, "registers": 0, "area": 0.0}
    for row in read_units(args.units):
        report = Path(args.dir) / row["unit"] / "in" / "net" / "results.txt"
        for line in report.read_text().splitlines():
            words = line.split()
            if len(words) == 2 and words[0] in totals:
                totals[words[0]] += row["count"] * float(words[1])
    print(f"join_netlist: {len(modules)} modules, {totals['cells']:.0f} cells, "
          f"{totals['registers']:.0f} registers, {totals['area']:.0f} um2")
    return 0


if __name__ == "__main__":
    sys.exit(main())
