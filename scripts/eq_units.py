#!/usr/bin/env python3
# =============================================================================
# eq_units.py : units and parameters for equivalence by unit
# =============================================================================
"""List the units of a top level with the parameters that it gives them.

The top is elaborated by slang at the parameters of a size file. A unit is
one distinct pair of module and parameter values among the instances of the
top. Only the parameters that the parent names in its instantiation are
listed, with their elaborated values. Every instance of a module named by
--split is replaced by its own units, and the logic around them becomes a
glue row with those units as boxes.

Each output row holds: unit, module, instance count, clock, boxes and
parameters.
"""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

SIZE_LINE = re.compile(r"localparam\s+integer\s+CFG_(\w+)\s*=\s*(\d+)\s*;")
INSTANCE_START = re.compile(r"\b(ao_\w+)\s*#\s*\(")
PARAM_NAME = re.compile(r"\.(\w+)\s*\(")


def read_size(path):
    params = {}
    with open(path) as handle:
        for line in handle:
            match = SIZE_LINE.search(line)
            if match:
                params[match.group(1)] = int(match.group(2))
    params.pop("TOF_ENTRIES", None)
    return params


def read_file_list(path):
    includes, sources = [], []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//") or line.startswith("#"):
                continue
            if line.startswith("+incdir+"):
                includes.append(line[len("+incdir+"):].rstrip("+"))
            else:
                sources.append(line)
    return includes, sources


def named_parameters(source_text):
    """Instance name to the parameter names given in its #( ) block."""
    text = re.sub(r"//[^\n]*", "", source_text)
    named = {}
    for match in INSTANCE_START.finditer(text):
        depth, position = 1, match.end()
        while depth:
            depth += {"(": 1, ")": -1}.get(text[position], 0)
            position += 1
        block = text[match.end():position - 1]
        instance = re.match(r"\s*(\w+)\s*\(", text[position:])
        if instance:
            names = PARAM_NAME.findall(block)
            # One instance name in two generate branches must name the same parameters
            if named.get(instance.group(1), names) != names:
                sys.exit(f"eq_units: {instance.group(1)} is given unlike parameters")
            named[instance.group(1)] = names
    return named


def child_instances(node, path):
    """Instances directly below a body, through generate blocks."""
    for member in node.get("members", []):
        kind = member.get("kind")
        name = member.get("name", "")
        if kind == "Instance":
            yield f"{path}{name}", member
        elif kind == "GenerateBlockArray":
            for index, block in enumerate(member.get("members", [])):
                yield from child_instances(block, f"{path}{name}[{index}].")
        elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
            yield from child_instances(member, f"{path}{name}." if name else path)


def parameter_values(body):
    return {
        member["name"]: member.get("value")
        for member in body.get("members", [])
        if member.get("kind") == "Parameter"
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--size", required=True)
    parser.add_argument("--split", default="", help="modules, comma separated")
    parser.add_argument("--slang", default="slang")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    size = read_size(args.size)
    includes, sources = read_file_list(args.file_list)
    module_files = {}
    for source in sources:
        with open(source) as handle:
            text = handle.read()
        for module in re.findall(r"^module\s+(\w+)", text, re.M):
            module_files[module] = text

    # Elaborate
    with tempfile.TemporaryDirectory() as folder:
        ast_path = os.path.join(folder, "ast.json")
        command = [args.slang, "--quiet", "--top", args.top, "--ast-json", ast_path,
                   "--ast-json-scope", args.top]
        command += [f"-I{path}" for path in includes]
        for name, value in size.items():
            command += ["-G", f"{name}={value}"]
        command += sources
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            sys.stderr.write(result.stdout + result.stderr)
            sys.exit("eq_units: elaboration failed")
        with open(ast_path) as handle:
            top = json.load(handle)

    # Shared bodies appear once in full and elsewhere by address
    bodies = {}

    def index_bodies(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[f"{node['addr']} {node['name']}"] = node
            for value in node.values():
                index_bodies(value)
        elif isinstance(node, list):
            for value in node:
                index_bodies(value)

    index_bodies(top)

    def body_of(instance):
        body = instance["body"]
        return bodies[body] if isinstance(body, str) else body

    splits = [path for path in args.split.split(",") if path]
    rows = []
    labels = {}

    def clock_of(body):
        ports = [member["name"] for member in body.get("members", [])
                 if member.get("kind") == "Port" and member.get("direction") == "In"]
        clocks = [name for name in ports if name in ("clk", "aclk")]
        return clocks[0] if clocks else "-"

    def add_row(label, module, given, instance, boxes, clock):
        for row in rows:
            if (row["module"], row["given"], row["boxes"]) == (module, given, boxes):
                row["instances"].append(instance)
                return
        labels[label] = labels.get(label, 0) + 1
        if labels[label] > 1:
            label = f"{label}{labels[label]}"
        rows.append({"unit": label, "module": module, "given": given,
                     "instances": [instance], "boxes": boxes, "clock": clock})

    # Walk one body into units, splitting where asked
    def collect(body, module, prefix, label_prefix, given):
        named = named_parameters(module_files[module])
        boxes = []
        for path, instance in child_instances(body, ""):
            child_body = body_of(instance)
            child = child_body["name"]
            leaf = path.split(".")[-1]
            values = parameter_values(child_body)
            child_given = tuple((name, values[name]) for name in named.get(leaf, []))
            label = label_prefix + (leaf[2:] if leaf.startswith("u_") else leaf)
            if child not in boxes:
                boxes.append(child)
            if child in splits:
                collect(child_body, child, prefix + path + ".", label + ".", child_given)
            else:
                add_row(label, child, child_given, prefix + path, [], clock_of(child_body))
        add_row(label_prefix + "glue", module, given, prefix.rstrip(".") or args.top, boxes,
                clock_of(body))

    collect(top["body"], args.top, "", "", tuple(size.items()))
    missing = [module for module in splits
               if not any(row["module"] == module and row["boxes"] for row in rows)]
    if missing:
        sys.exit(f"eq_units: no instance of {' '.join(missing)}")

    with open(args.output, "w") as handle:
        handle.write(f"# {args.top} at {args.size}, from {args.file_list}\n")
        handle.write("# unit module instances clock boxes parameters\n")
        for row in rows:
            boxes = ",".join(row["boxes"]) or "-"
            params = " ".join(f"{name}={value}" for name, value in row["given"])
            handle.write(f"{row['unit']} {row['module']} {len(row['instances'])} {row['clock']} {boxes} {params}".rstrip()
                         + "\n")


if __name__ == "__main__":
    main()
