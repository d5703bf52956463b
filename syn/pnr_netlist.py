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
                low, high = sorted(int(bound or 0) for bound in match.group(2, 3))
                inputs[plain(match.group(4))] = high - low + 1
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
        return unloaded


# Slices of a unit's own logic

CELL_RE = re.compile(r"^  (\S+) +(\\\S+ |[^\s(]+) *\($")
PIN_RE = re.compile(r"^    \.(\w+)\((.*)\),?$")
PORT_RE = re.compile(r"^  (input|output|inout) +(?:\[(\d+):(\d+)\] +)?(\\\S+ |\S+);$")
BIT_RE = re.compile(r"\s*,\s*")
REGISTER_RE = re.compile(r"^\\?(\w+)\[(\d+)\]")


def lef_directions(paths):
    directions = {}
    macro = pin = None
    for path in paths:
        for line in Path(path).read_text().splitlines():
            words = line.split()
            if len(words) < 2:
                continue
            if words[0] == "MACRO":
                macro = words[1]
                directions[macro] = {}
            elif words[0] == "PIN" and macro:
                pin = words[1]
            elif words[0] == "DIRECTION" and macro and pin:
                directions[macro][pin] = words[1]
    return directions


def bits_of(expression):
    expression = expression.strip()
    if expression.startswith("{"):
        return [bit.strip() for bit in BIT_RE.split(expression[1:-1].strip())]
    return [expression]


class Cells:
    def __init__(self, netlist, module, directions):
        # Parse the cells of one module with the direction of every pin
        self.lines = netlist.text[module]
        self.cells = {}
        self.spans = {}
        self.outputs = set()
        for child in netlist.children(module):
            for line in netlist.text[child]:
                match = PORT_RE.match(line)
                if match and match.group(1) == "output":
                    directions.setdefault(child, {})[plain(match.group(4))] = "OUTPUT"
        current = None
        for number, line in enumerate(self.lines):
            if line.startswith("  assign "):
                sys.exit(f"pnr_netlist: {plain(module)} has assignments, which slices do not handle")
            match = PORT_RE.match(line)
            if match and match.group(1) == "output":
                name = match.group(4).strip()
                if match.group(2) is None:
                    self.outputs.add(name)
                else:
                    low, high = sorted((int(match.group(2)), int(match.group(3))))
                    space = " " if name.startswith("\\") else ""
                    self.outputs.update(f"{name}{space}[{index}]" for index in range(low, high + 1))
            match = CELL_RE.match(line)
            if match and not line.startswith("  input") and not line.startswith("  output"):
                current = plain(match.group(2))
                self.cells[current] = (plain(match.group(1)), {})
                start = number
                while start > 0 and self.lines[start - 1].startswith("  (*"):
                    start -= 1
                self.spans[current] = (start, None)
                continue
            if current is None:
                continue
            match = PIN_RE.match(line.rstrip("\n"))
            if match:
                self.cells[current][1][match.group(1)] = bits_of(match.group(2))
            elif line.startswith("  );"):
                self.spans[current] = (self.spans[current][0], number)
                current = None
        self.directions = directions
        self.driver = {}
        self.loads = {}
        for name, (master, pins) in self.cells.items():
            for pin, bits in pins.items():
                for bit in bits:
                    if self.is_output(master, pin):
                        self.driver[bit] = name
                    else:
                        self.loads.setdefault(bit, []).append(name)

    def is_output(self, master, pin):
        return self.directions.get(master, {}).get(pin) == "OUTPUT"

    def is_register(self, master):
        return master.startswith("DFF")

    def cone(self, seeds):
        # Registers and the logic in front of them, back to other registers,
        # ports, macros and child modules
        found = set(seeds)
        stack = list(seeds)
        while stack:
            master, pins = self.cells[stack.pop()]
            for pin, bits in pins.items():
                if self.is_output(master, pin):
                    continue
                for bit in bits:
                    source = self.driver.get(bit)
                    if source is None or source in found:
                        continue
                    source_master = self.cells[source][0]
                    if self.is_register(source_master) or not source_master.endswith("_ASAP7_75t_R"):
                        continue
                    found.add(source)
                    stack.append(source)
        return found


def slice_ports(cells, members, owner, index):
    # Inputs are read and not driven inside. Outputs are driven inside and read
    # by the unit or by a slice without its own copy of the driver, and a cell
    # copied into several slices drives them from the first.
    inputs = []
    outputs = []
    seen = set()
    for name in sorted(members[index]):
        master, pins = cells.cells[name]
        for pin, bits in pins.items():
            for bit in bits:
                output = cells.is_output(master, pin)
                if (bit, output) in seen or constant(bit):
                    continue
                seen.add((bit, output))
                if not output:
                    if cells.driver.get(bit) not in members[index]:
                        inputs.append(bit)
                    continue
                if min(owner[name]) != index:
                    continue
                needed = bit in cells.outputs
                for load in cells.loads.get(bit, []):
                    if load not in owner or any(name not in members[other] for other in owner[load]):
                        needed = True
                if needed:
                    outputs.append(bit)
    return inputs, outputs


def constant(bit):
    return re.fullmatch(r"\d+'[bhd][0-9a-fA-FxXzZ]+", bit) is not None


def escape(name):
    # Net and cell names as written, with bit selects folded into the name
    name = name.replace(" ", "").lstrip("\\")
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def spaced(bit):
    return f"{bit} " if bit.startswith("\\") and " " not in bit else bit


def port_names(cells, members, ports):
    # Give every port a plain name. The timing model of the slice reads a name
    # with brackets as a bit of a bus, and the flow stops on it.
    used = {escape(bit) for cell in members for bits in cells.cells[cell][1].values()
            for bit in bits}
    names = {}
    for bit in ports:
        base = re.sub(r"\W", "_", bit.replace(" ", "").lstrip("\\"))
        base = base if re.match(r"[A-Za-z_]", base) else f"n{base}"
        name = base
        count = 1
        while name in used and name != escape(bit):
            count += 1
            name = f"{base}_{count}"
        used.add(name)
        names[bit] = name
    return names


def write_slice(path, name, cells, members, inputs, outputs, ports):
    wires = set()
    body = []
    for cell in sorted(members):
        master, pins = cells.cells[cell]
        connections = []
        for pin, bits in pins.items():
            renamed = [bit if constant(bit) else ports.get(bit, escape(bit)) for bit in bits]
            wires.update(bit for bit in renamed if not constant(bit))
            joined = renamed[0] if len(renamed) == 1 else "{ " + " , ".join(renamed) + " }"
            connections.append(f"    .{pin}({joined})")
        body.append(f"  {master} {escape(cell)} (\n" + ",\n".join(connections) + "\n  );\n")
    wires -= set(ports.values())
    lines = [f"module {name} ({', '.join(ports[bit] for bit in inputs + outputs)});\n"]
    lines += [f"  input {ports[bit]};\n" for bit in inputs]
    lines += [f"  output {ports[bit]};\n" for bit in outputs]
    lines += [f"  wire {wire};\n" for wire in sorted(wires)]
    Path(path).write_text("".join(lines + body + ["endmodule\n"]))


def cut_slices(netlist, top, slices, directions, out_dir):
    # Each slice takes its registers and every cell in front of them. A cell in
    # front of several slices is copied into each, and the unit keeps the rest.
    cells = Cells(netlist, top, directions)
    members = []
    owner = {}
    for index, (name, registers, width, first, last) in enumerate(slices):
        seeds = []
        for cell, (master, pins) in cells.cells.items():
            match = REGISTER_RE.match(cell)
            if (cells.is_register(master) and match and match.group(1) in registers
                    and first <= int(match.group(2)) % width <= last):
                seeds.append(cell)
        if not seeds:
            sys.exit(f"pnr_netlist: no registers for the slice {name}")
        cone = cells.cone(seeds)
        members.append(cone)
        for cell in cone:
            owner.setdefault(cell, set()).add(index)
    instances = []
    counts = []
    for index, (name, *_rest) in enumerate(slices):
        inputs, outputs = slice_ports(cells, members, owner, index)
        ports = port_names(cells, members[index], inputs + outputs)
        write_slice(out_dir / f"{name}.v", name, cells, members[index], inputs, outputs, ports)
        counts.append(len(members[index]))
        ports = [f"    .{ports[bit]}({spaced(bit)})" for bit in inputs + outputs]
        instances.append(f"  {name} u_{name} (\n" + ",\n".join(ports) + "\n  );\n")

    # Take the sliced cells out of the unit's module and place the slices
    dropped = set()
    for cell in owner:
        start, end = cells.spans[cell]
        dropped.update(range(start, end + 1))
    lines = [line for number, line in enumerate(cells.lines) if number not in dropped]
    lines[-1:-1] = instances
    netlist.text[top] = lines
    netlist.instances[top] = [
        plain(match.group(1)) for match in map(INSTANCE_RE.match, lines) if match
    ]
    return counts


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
    parser.add_argument("--lef", action="append", default=[])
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
        if lanes_below(members[0]):
            sys.exit(f"pnr_netlist: {run} holds lanes, which a part cannot place")
        for member in members:
            rename[member] = run
        parts.append((run, members))

    for run, members in parts:
        netlist.write(out_dir / f"{run}.v", members[0], run)
        print(run, netlist.cells(members[0]), "part")

    # Slices of the unit's own logic, each laid out as a run of its own
    slices = []
    for run, _unit, kind, *cut in entries:
        if kind == "slice":
            registers, width, positions = cut
            first, _, last = positions.partition("-")
            slices.append((run, set(registers.split(",")), int(width), int(first), int(last or first)))
    glue_cells = total - sum(netlist.cells(member) for member in rename)
    if slices:
        counts = cut_slices(netlist, top, slices, lef_directions(args.lef), out_dir)
        netlist.cell_counts.clear()
        for (run, *_rest), count in zip(slices, counts):
            print(run, count, "part")
        glue_cells = netlist.cells(top) - sum(netlist.cells(member) for member in rename)

    glue = f"{args.unit}_glue"
    dropped = netlist.write(out_dir / f"{glue}.v", top, glue, rename, skip=set(rename), prune=True)
    report_dropped(glue, dropped)
    macros = lanes_below(top) | {run for run, _members in parts} | {run for run, *_rest in slices}
    print(glue, glue_cells, "glue", *sorted(macros))


if __name__ == "__main__":
    main()
