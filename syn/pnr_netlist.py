#!/usr/bin/env python3
# Unit netlists for layout, cut from the hierarchical top netlist

import argparse
import re
import sys
from pathlib import Path

MODULE_RE = re.compile(r"^module (\\\S+|[^\s(]+)")
INSTANCE_RE = re.compile(r"^  (\\\S+ |[^\s(#]+) +(\\\S+ |[^\s(]+) *\($")
PARAMETERS_RE = re.compile(r"^  (\\\S+ |[^\s(#]+) #\($")
PARAMETERS_END_RE = re.compile(r"^  \) (\\\S+ |[^\s(]+) *\($")
ELABORATED_RE = re.compile(r"\$hgm_top\.\S+")
ELABORATED_MODULE_RE = re.compile(r"^module \\?(\S+)\n(.*?)^end$", re.M | re.S)
ELABORATED_CELL_RE = re.compile(r"^  cell \\?(\S+) ", re.M)
AUTO_NUMBER_RE = re.compile(r"\$(\d+)")
DECLARATION_RE = re.compile(r"^  (input|output|inout|wire) +(?:\[(\d+):(\d+)\] +)?(\\\S+ |[^\s;]+) *;$")
TOKEN_RE = re.compile(r"\\\S+|\d+'[bodhBODH][0-9a-fA-FxXzZ_?]+|[A-Za-z_][\w$]*|\d+")
HEADER_PORT_RE = re.compile(r"\\\S+|[^\s,]+")
CLOCK_RESET = {"clk", "rst_n"}


def plain(name):
    return name.strip().lstrip("\\")


def base_name(name):
    return ELABORATED_RE.sub("", plain(name))


def port_width(line):
    match = DECLARATION_RE.match(line)
    if not match or match.group(1) == "wire":
        return 0
    low, high = sorted(int(bound or 0) for bound in match.group(2, 3))
    return high - low + 1


def unloaded_inputs(lines):
    # Input ports that nothing in the module reads, taken by name so that a bus
    # with one bit in use stays whole. Clock and reset always stay.
    header = True
    inputs = {}
    used = set()
    for line in lines:
        if header:
            header = not line.rstrip().endswith(");")
            continue
        match = DECLARATION_RE.match(line)
        if match:
            if match.group(1) == "input":
                inputs[plain(match.group(4))] = port_width(line)
            continue
        if line.lstrip().startswith("(*") or line.startswith("endmodule"):
            continue
        used.update(plain(token) for token in TOKEN_RE.findall(line))
    return {
        name: width for name, width in inputs.items()
        if name not in used and name not in CLOCK_RESET
    }


def drop_ports(lines, dropped):
    # Take the ports out of the header, with their declarations and attributes
    header = []
    while not header or not header[-1].rstrip().endswith(");"):
        header.append(lines[len(header)])
    text = "".join(header).rstrip().removesuffix(");")
    name = MODULE_RE.match(text)
    ports = text[name.end():].strip().removeprefix("(")
    kept = [
        f"{port} " if port.startswith("\\") else port
        for port in HEADER_PORT_RE.findall(ports) if plain(port) not in dropped
    ]
    body = []
    for line in lines[len(header):]:
        match = DECLARATION_RE.match(line)
        if match and match.group(1) in ("input", "wire") and plain(match.group(4)) in dropped:
            while body and body[-1].lstrip().startswith("(*"):
                body.pop()
            continue
        body.append(line)
    return [f"{name.group(0)} ({', '.join(kept)});\n"] + body


class Netlist:
    def __init__(self, path, elaborated):
        self.text = {}
        self.instances = {}
        current = None
        for line in Path(path).read_text().splitlines(keepends=True):
            match = MODULE_RE.match(line)
            if match:
                current = plain(match.group(1))
                self.text[current] = [line]
                self.instances[current] = []
                continue
            if current is None:
                continue
            self.text[current].append(line)
            match = INSTANCE_RE.match(line) or PARAMETERS_RE.match(line)
            if match:
                self.instances[current].append(plain(match.group(1)))
            if line.startswith("endmodule"):
                current = None
        self.cell_counts = {}
        self.elaborated_path = elaborated
        self.elaborated = None
        self.signatures = {}

    def find(self, unit, instance):
        for name in (f"{unit}$hgm_top.{instance}", unit):
            if name in self.text:
                return name
        return None

    def children(self, module):
        return [master for master in self.instances[module] if master in self.text]

    def lanes(self, module, lane_names):
        return {master for master in self.instances[module] if master in lane_names}

    def subtree(self, module):
        order = [module]
        for name in order:
            for child in self.children(name):
                if child not in order:
                    order.append(child)
        return order

    def cells(self, module):
        # Count standard cells and register-file macros, not lanes
        if module not in self.cell_counts:
            count = 0
            for master in self.instances[module]:
                if master in self.text:
                    count += self.cells(master)
                elif master.endswith("_ASAP7_75t_R") or master.startswith("fakeregfile_"):
                    count += 1
            self.cell_counts[module] = count
        return self.cell_counts[module]

    def signature(self, module):
        # Compare instances as elaborated, because equal instances can come out of
        # synthesis with different cell counts (981 and 987 for two streamer lanes)
        if self.elaborated is None:
            source = Path(self.elaborated_path).read_text()
            self.elaborated = dict(ELABORATED_MODULE_RE.findall(source))
        if module not in self.signatures:
            body = self.elaborated[module]
            numbers = {}
            text = AUTO_NUMBER_RE.sub(
                lambda m: "$" + str(numbers.setdefault(m.group(1), len(numbers))),
                ELABORATED_RE.sub("", body),
            )
            children = ELABORATED_CELL_RE.findall(body)
            text += "".join(self.signature(name) for name in children if name in self.elaborated)
            self.signatures[module] = text
        return self.signatures[module]

    def write(self, path, top, name, rename=None, skip=(), prune=False):
        # Write top as name with its subtree, masters renamed, skipped subtrees left
        # out, and when pruned, without the inputs of top that nothing reads
        rename = rename or {}
        unloaded = unloaded_inputs(self.text[top]) if prune else {}
        dropped = set()
        for module in skip:
            dropped.update(self.subtree(module))
        written = set(self.subtree(top)) - dropped
        lines = []
        for module in self.text:
            if module not in written:
                continue
            master = None
            text = self.text[module]
            if module == top and unloaded:
                text = drop_ports(text, unloaded)
            if module == top:
                pins = sum(port_width(line) for line in text)
            for line in text:
                if module == top and MODULE_RE.match(line):
                    line = MODULE_RE.sub(lambda m: f"module {name}", line, count=1)
                match = INSTANCE_RE.match(line)
                if match and plain(match.group(1)) in rename:
                    line = f"  {rename[plain(match.group(1))]} {match.group(2).strip()} (\n"
                # Drop parameter overrides on lane instances, which the netlist reader rejects
                match = PARAMETERS_RE.match(line)
                if match:
                    master = plain(match.group(1))
                    continue
                if master is not None:
                    match = PARAMETERS_END_RE.match(line)
                    if match:
                        lines.append(f"  {master} {match.group(1).strip()} (\n")
                        master = None
                    continue
                lines.append(line)
        Path(path).write_text("".join(lines))
        print(f"pnr_netlist: {name} has {pins} pins", file=sys.stderr)
        return unloaded


def report_dropped(run, dropped):
    # Name the dropped ports in the pass log
    names = sorted(dropped)
    listed = ", ".join(names[:5]) + (", ..." if len(names) > 5 else "")
    print(
        f"pnr_netlist: {run} drops {len(names)} input ports ({sum(dropped.values())} bits)"
        f" that nothing reads" + (f": {listed}" if names else ""),
        file=sys.stderr,
    )


def read_plan(path, unit):
    entries = []
    for line in Path(path).read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) >= 3 and words[1] == unit:
            entries.append(words)
    return entries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("elaborated")
    parser.add_argument("unit")
    parser.add_argument("instance")
    parser.add_argument("out_dir")
    parser.add_argument("--plan", required=True)
    parser.add_argument("--lanes", default="")
    args = parser.parse_args()

    netlist = Netlist(args.netlist, args.elaborated)
    lane_names = set(args.lanes.split())
    top = netlist.find(args.unit, args.instance)
    if top is None:
        sys.exit(f"pnr_netlist: no module for {args.unit}")
    out_dir = Path(args.out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    entries = read_plan(args.plan, args.unit)
    if not entries:
        sys.exit(f"pnr_netlist: the layout plan has no run for {args.unit}")

    def lanes_below(module):
        found = set()
        for name in netlist.subtree(module):
            found |= netlist.lanes(name, lane_names)
        return found

    # A unit without parts is one run
    total = netlist.cells(top)
    if [entry[2] for entry in entries] == ["unit"]:
        report_dropped(args.unit, netlist.write(out_dir / f"{args.unit}.v", top, args.unit, prune=True))
        print(args.unit, total, "unit", *sorted(lanes_below(top)))
        return

    # Parts are sets of equal children, named by module and, where one module
    # has several sets, by instance
    rename = {}
    parts = []
    for run, _unit, kind, *cut in entries:
        if kind != "part":
            continue
        module, _, instance = cut[0].partition(":")
        members = [
            child for child in netlist.children(top)
            if base_name(child) == module
            and (not instance or child.rsplit(".", 1)[-1] == instance)
        ]
        if not members or len({netlist.signature(member) for member in members}) > 1:
            sys.exit(f"pnr_netlist: {run} needs equal instances of {cut[0]}, found {len(members)}")
        for member in members:
            rename[member] = run
        parts.append((run, members))

    for run, members in parts:
        netlist.write(out_dir / f"{run}.v", members[0], run)
        print(run, netlist.cells(members[0]), "part", *sorted(lanes_below(members[0])))

    glue_cells = total - sum(netlist.cells(member) for member in rename)
    glue = f"{args.unit}_glue"
    dropped = netlist.write(out_dir / f"{glue}.v", top, glue, rename, skip=set(rename), prune=True)
    report_dropped(glue, dropped)
    # Place the parts, and the lanes that no part holds
    inside_parts = set()
    for member in rename:
        inside_parts.update(netlist.subtree(member))
    glue_lanes = set()
    for module in set(netlist.subtree(top)) - inside_parts:
        glue_lanes |= netlist.lanes(module, lane_names)
    macros = glue_lanes | {run for run, _members in parts}
    print(glue, glue_cells, "glue", *sorted(macros))


if __name__ == "__main__":
    main()
