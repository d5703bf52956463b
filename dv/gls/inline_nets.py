#!/usr/bin/env python3
"""Gate net inlining for the Verilator netlist build"""

import re
import sys

ASSIGN = re.compile(r"^  assign (_\d+_) = (.*);$")
WIRE = re.compile(r"^  wire (_\d+_);$")
NET = re.compile(r"(?<![\w\\.$])_\d+_(?!\w)")
SELECT = re.compile(r"(?<![\w\\.$])(_\d+_)\[")


def inline_module(lines):
    # Collect the gate assigns and count every use of each net. Only a net
    # read once, by another gate, and never by a bit select can be folded
    # into its reader
    definitions = {}
    uses = {}
    gate_uses = {}
    selected = set()
    for line in lines:
        selected.update(SELECT.findall(line))
        match = ASSIGN.match(line)
        if match:
            definitions[match.group(1)] = match.group(2)
            for net in NET.findall(match.group(2)):
                gate_uses[net] = gate_uses.get(net, 0) + 1
            text = match.group(2)
        elif WIRE.match(line):
            continue
        else:
            text = line
        for net in NET.findall(text):
            uses[net] = uses.get(net, 0) + 1
    inlined = {net for net in definitions
               if uses.get(net) == 1 and gate_uses.get(net) == 1 and net not in selected}

    # Expand each kept net, folding in the nets read by it alone
    expanded = {}

    def expand(net):
        stack = [net]
        while stack:
            top = stack[-1]
            pending = [n for n in NET.findall(definitions[top])
                       if n in inlined and n not in expanded]
            if pending:
                stack.extend(pending)
                continue
            stack.pop()
            expanded[top] = NET.sub(
                lambda m: "(" + expanded[m.group(0)] + ")" if m.group(0) in inlined else m.group(0),
                definitions[top])
        return expanded[net]

    output = []
    for line in lines:
        match = ASSIGN.match(line)
        if match and match.group(1) in inlined:
            continue
        wire = WIRE.match(line)
        if wire and wire.group(1) in inlined:
            continue
        if match:
            line = "  assign %s = %s;" % (match.group(1), expand(match.group(1)))
        output.append(line)
    return output, len(definitions), len(inlined)


def main():
    source, target = sys.argv[1], sys.argv[2]
    with open(source) as handle, open(target, "w") as out:
        module = None
        for raw in handle:
            line = raw.rstrip("\n")
            if line.startswith("module "):
                module = [line]
            elif module is not None:
                module.append(line)
                if line == "endmodule":
                    name = module[0].split()[1].split("(")[0]
                    lines, gates, inlined = inline_module(module)
                    print("inline_nets: %s %d gate nets, %d inlined" % (name, gates, inlined))
                    out.write("\n".join(lines) + "\n")
                    module = None
            else:
                out.write(raw)


if __name__ == "__main__":
    main()
