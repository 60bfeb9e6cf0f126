#!/usr/bin/env python3
"""Repackage the flat thy_top netlist into partitions for hierarchical Verilation."""

import argparse
import collections
import re
import sys
from pathlib import Path

PART_PREFIX = "thy_gls_part"
KEYWORDS = {"input", "output", "inout", "logic", "wire", "reg", "signed"}
ASSIGN_OUT = "left"
ASSIGN_IN = "right"

MODULE_TEXT = re.compile(r"\bmodule\s+(\\\S+|[A-Za-z_][\w$]*)(.*?)\bendmodule\b", re.S)
OUTPUT_DECL = re.compile(r"\boutput\b\s*(?:logic|wire|reg)?\s*(?:\[[^\]]*\]\s*)?"
                         r"([A-Za-z_]\w*(?:\s*,\s*[A-Za-z_]\w*)*)")
ATTRIBUTE = re.compile(r"\(\*.*?\*\)", re.S)
PIN = re.compile(r"\.(\w+)\(([^()]*)\)")
TOKEN = re.compile(r"\d+'[bBhHdD][0-9a-fA-FxXzZ_]+|\\\S+|[A-Za-z_][\w$]*(?:\[\d+\])?")
UNIT = re.compile(r"\\(u_[a-z]+)")
VECTOR_DECL = re.compile(r"^\s*(input|output)\s*(\[\d+:\d+\])?\s*([A-Za-z_]\w*)\s*$")


def log(text):
    print(f"split: {text}", flush=True)


def output_pins(model_paths):
    """Map each module of the cell and macro models to its output port names."""
    outputs = {}
    for path in model_paths:
        text = re.sub(r"//[^\n]*", "", Path(path).read_text(errors="replace"))
        for name, body in MODULE_TEXT.findall(text):
            found = set()
            for group in OUTPUT_DECL.findall(body):
                found.update(word.strip() for word in group.split(","))
            outputs[name] = found - KEYWORDS
    outputs["assign"] = {ASSIGN_OUT}
    return outputs


def nets_of(expression):
    return [token for token in TOKEN.findall(expression) if "'" not in token]


class Netlist:
    """The one flat module of a Yosys netlist: ports, and cells with their pins."""

    def __init__(self, path):
        text = path.read_text(errors="replace")
        start = text.index("module ")
        header_end = text.index(";", start) + 1
        self.header = text[start:header_end]
        self.name = self.header.split()[1].split("(")[0]
        body = text[header_end:text.rindex("endmodule")]

        self.port_decls = []
        self.port_width = {}
        self.instances = []
        for statement in body.split(";\n"):
            core = ATTRIBUTE.sub("", statement).strip()
            if not core:
                continue
            words = core.split()
            if words[0] in ("input", "output", "inout"):
                match = VECTOR_DECL.match(core)
                if not match:
                    raise ValueError(f"unparsed port declaration: {core[:80]}")
                self.port_decls.append(core)
                width = match.group(2)
                self.port_width[match.group(3)] = (match.group(1), width)
            elif words[0] == "wire":
                continue
            elif words[0] == "assign":
                # Keep a net alias as a pseudo cell driving its left side
                left, _, right = core[len("assign"):].partition("=")
                if not right:
                    raise ValueError(f"unparsed assign: {core[:80]}")
                pins = [(ASSIGN_OUT, left), (ASSIGN_IN, right)]
                self.add("assign", f"assign{len(self.instances)}", core, pins)
            else:
                pins = PIN.findall(core)
                if not pins:
                    raise ValueError(f"unparsed statement: {core[:80]}")
                self.add(words[0], words[1], core, pins)

    def add(self, kind, name, text, pins):
        # Every connection must be one bit, which the partitions route
        for _, expression in pins:
            plain = re.sub(r"\\\S+", "", expression)
            whole = [net for net in nets_of(plain)
                     if "[" not in net and self.port_width.get(net, ("", None))[1]]
            if whole or ":" in plain:
                raise ValueError(f"{name} connects a whole vector or a slice: {expression[:80]}")
        self.instances.append((kind, name, text, pins))


def label_units(netlist, outputs):
    """Give every instance the unit its named nets point to, spreading over anonymous logic."""
    driver = {}
    readers = collections.defaultdict(list)
    cell_outputs = []
    cell_inputs = []
    for index, (kind, name, _, pins) in enumerate(netlist.instances):
        if kind not in outputs:
            raise ValueError(f"no model for {kind}")
        driven, read = [], []
        for pin, expression in pins:
            (driven if pin in outputs[kind] else read).extend(nets_of(expression))
        if not driven:
            raise ValueError(f"{kind} {name} drives nothing")
        for net in driven:
            if net in driver:
                raise ValueError(f"{net} has two drivers")
            driver[net] = index
        for net in read:
            readers[net].append(index)
        cell_outputs.append(driven)
        cell_inputs.append(read)

    # Seed from instance names and driven net names
    labels = [None] * len(netlist.instances)
    for index, (_, name, _, _) in enumerate(netlist.instances):
        match = UNIT.match(name)
        if match:
            labels[index] = match.group(1)
            continue
        votes = collections.Counter(m.group(1) for m in map(UNIT.match, cell_outputs[index]) if m)
        if votes:
            labels[index] = votes.most_common(1)[0][0]

    # Spread to unlabeled neighbours until nothing changes
    while True:
        changed = 0
        for index in range(len(labels)):
            if labels[index] is not None:
                continue
            votes = collections.Counter()
            for net in cell_outputs[index]:
                votes.update(labels[r] for r in readers.get(net, ()) if labels[r])
            for net in cell_inputs[index]:
                source = driver.get(net)
                if source is not None and labels[source]:
                    votes[labels[source]] += 1
            if votes:
                labels[index] = votes.most_common(1)[0][0]
                changed += 1
        if not changed:
            break
    labels = [label or "u_other" for label in labels]
    return labels, driver, readers, cell_outputs, cell_inputs


def pack(labels, max_cells):
    """Pack units into partitions of at most max_cells instances, largest first."""
    sizes = collections.Counter(labels)
    parts = []
    for unit, size in sizes.most_common():
        for part in parts:
            if part["cells"] + size <= max_cells:
                part["units"].append(unit)
                part["cells"] += size
                break
        else:
            parts.append({"units": [unit], "cells": size})
    return {unit: number for number, part in enumerate(parts) for unit in part["units"]}, parts


def declare(net, port_width):
    """Return the local declaration of a net, the whole vector for a port bit."""
    base = net.split("[")[0]
    if not net.startswith("\\") and base in port_width:
        width = port_width[base][1]
        return f"  wire {width + ' ' if width else ''}{base};"
    return f"  wire {net} ;"


def split(netlist, outputs, max_cells, out_dir, clock, probe=None, top_name=None):
    labels, driver, readers, cell_outputs, cell_inputs = label_units(netlist, outputs)
    unit_part, parts = pack(labels, max_cells)
    part_of = [unit_part[label] for label in labels]
    for number, part in enumerate(parts):
        log(f"{PART_PREFIX}{number}: {part['cells']} instances, units {' '.join(part['units'])}")

    # Route every net read outside the partition that drives it
    inputs = set()
    outputs_top = set()
    for name, (direction, width) in netlist.port_width.items():
        if width:
            high, low = (int(v) for v in width.strip("[]").split(":"))
            bits = [f"{name}[{i}]" for i in range(low, high + 1)]
        else:
            bits = [name]
        (inputs if direction == "input" else outputs_top).update(bits)

    part_in = [[] for _ in parts]
    part_out = [[] for _ in parts]
    out_index = [{} for _ in parts]
    in_index = [{} for _ in parts]
    for net in sorted(set(readers) | set(driver)):
        source = driver.get(net)
        source_part = part_of[source] if source is not None else None
        wanted = {part_of[r] for r in readers.get(net, ())}
        if net == clock:
            continue
        shown = probe is not None and probe.match(net)
        if source_part is not None and (wanted - {source_part} or net in outputs_top or shown):
            out_index[source_part][net] = len(part_out[source_part])
            part_out[source_part].append(net)
        for part in sorted(wanted - {source_part}):
            if source_part is None and net not in inputs:
                continue
            in_index[part][net] = len(part_in[part])
            part_in[part].append(net)

    crossing = sum(len(nets) for nets in part_in)
    log(f"{crossing} partition inputs, {sum(len(nets) for nets in part_out)} partition outputs")

    # Write one file per partition
    out_dir.mkdir(parents=True, exist_ok=True)
    files = []
    for number in range(len(parts)):
        module = f"{PART_PREFIX}{number}"
        members = [i for i, p in enumerate(part_of) if p == number]
        local = set()
        for index in members:
            local.update(cell_outputs[index])
            local.update(cell_inputs[index])
        local.discard(clock)
        declarations = sorted({declare(net, netlist.port_width) for net in local})
        lines = [f"// Partition {number} of {netlist.name}", "", f"module {module} (",
                 f"    {clock}"]
        if part_in[number]:
            lines[-1] += ","
            lines.append("    part_in")
        if part_out[number]:
            lines[-1] += ","
            lines.append("    part_out")
        lines += [");", f"  input {clock};"]
        if part_in[number]:
            lines.append(f"  input [{len(part_in[number]) - 1}:0] part_in;")
        if part_out[number]:
            lines.append(f"  output [{len(part_out[number]) - 1}:0] part_out;")
        lines += declarations
        lines += [f"  assign {net} = part_in[{i}];" for i, net in enumerate(part_in[number])]
        lines += [f"  assign part_out[{i}] = {net} ;" for i, net in enumerate(part_out[number])]
        lines += [f"  {netlist.instances[index][2]} ;" for index in members]
        lines += ["endmodule", ""]
        path = out_dir / f"{module}.v"
        path.write_text("\n".join(lines))
        files.append(path)

    # Write the top with the original ports, renamed when a shell takes its name
    top_name = top_name or netlist.name
    header = netlist.header.replace(netlist.name, top_name, 1)
    lines = [f"// {netlist.name} rebuilt from its partitions", "", header]
    lines += [f"  {decl};" for decl in netlist.port_decls]
    for number in range(len(parts)):
        if part_in[number]:
            lines.append(f"  wire [{len(part_in[number]) - 1}:0] part{number}_in;")
        if part_out[number]:
            lines.append(f"  wire [{len(part_out[number]) - 1}:0] part{number}_out;")
    for number in range(len(parts)):
        for i, net in enumerate(part_in[number]):
            source = driver.get(net)
            if source is None:
                lines.append(f"  assign part{number}_in[{i}] = {net} ;")
            else:
                origin = part_of[source]
                slot = out_index[origin][net]
                lines.append(f"  assign part{number}_in[{i}] = part{origin}_out[{slot}];")
    for net in sorted(outputs_top):
        source = driver.get(net)
        if source is not None:
            origin = part_of[source]
            lines.append(f"  assign {net} = part{origin}_out[{out_index[origin][net]}];")
    for number in range(len(parts)):
        connections = [f".{clock}({clock})"]
        if part_in[number]:
            connections.append(f".part_in(part{number}_in)")
        if part_out[number]:
            connections.append(f".part_out(part{number}_out)")
        lines.append(f"  {PART_PREFIX}{number} u_part{number} ({', '.join(connections)});")
    lines += ["endmodule", ""]
    top = out_dir / f"{top_name}.v"
    top.write_text("\n".join(lines))

    check(netlist, part_of, driver, readers, part_in, in_index, out_index, inputs, clock)
    return top, files


def check(netlist, part_of, driver, readers, part_in, in_index, out_index, inputs, clock):
    """Trace every pin read back to its driver through the partition ports."""
    problems = 0
    for net, reading in readers.items():
        if net == clock:
            continue
        source = driver.get(net)
        for index in reading:
            part = part_of[index]
            if source is not None and part_of[source] == part:
                continue
            if source is None and net not in inputs:
                continue
            slot = in_index[part].get(net)
            if slot is None or part_in[part][slot] != net:
                problems += 1
            elif source is not None and net not in out_index[part_of[source]]:
                problems += 1
    kinds = collections.Counter(kind for kind, _, _, _ in netlist.instances)
    log(f"checked {sum(len(r) for r in readers.values())} pin reads of {len(readers)} nets, "
        f"{len(netlist.instances)} instances of {len(kinds)} types")
    if problems:
        raise ValueError(f"{problems} pin reads not routed to their driver")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--models", type=Path, nargs="+", required=True,
                        help="cell and macro model files, for the pin directions")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--max-cells", type=int, default=100_000)
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--probe", type=re.compile,
                        help="also bring out the nets whose names match, for debugging")
    args = parser.parse_args()

    log(f"reading {args.netlist}")
    netlist = Netlist(args.netlist)
    log(f"{netlist.name}: {len(netlist.port_decls)} port declarations, "
        f"{len(netlist.instances)} instances")
    top, files = split(netlist, output_pins(args.models), args.max_cells, args.out, args.clock,
                       args.probe)
    log(f"wrote {top} and {len(files)} partitions")
    return 0


if __name__ == "__main__":
    sys.exit(main())
