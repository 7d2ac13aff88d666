#!/usr/bin/env python3
"""Replace the standard-cell instances of a netlist by the statements of their models."""

import argparse
import re
import sys

IDENTIFIER = re.compile(r"\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*|'[bhdo][0-9a-fA-FxXzZ_]+|.", re.S)
KEYWORDS = {"always", "if", "else", "posedge", "negedge", "or", "assign", "reg", "wire"}
INSTANCE = re.compile(r"^  (\w+) (\\\S+ |\w+ )\s*\(\n((?:    \.\w+\(.*\),?\n)*)  \);\n", re.M)
CONNECTION = re.compile(r"^    \.(\w+)\((.*)\),?$", re.M)
MODULE = re.compile(r"^module .*?^endmodule", re.M | re.S)
PIN_LINE = re.compile(r"^    \.(\w+)\((.*)\)(,?)$", re.M)
FANOUT = 256


class Model:
    def __init__(self, name, ports, statements):
        self.name = name
        self.ports = ports
        self.statements = statements
        self.state = [text.split()[1].rstrip(";") for text in statements if text.startswith(("reg ", "wire "))]
        outputs = {text.split()[1] for text in statements if text.startswith("assign ")}
        self.inputs = [port for port in ports if port not in outputs]


def read_models(path):
    """The models of cells.py: port list, then reg, wire, always and assign statements."""
    models = {}
    text = open(path).read()
    for match in re.finditer(r"^module (\w+) \(([^)]*)\);\n(.*?)^endmodule", text, re.M | re.S):
        name, ports, body = match.groups()
        statements = []
        for line in body.splitlines():
            stripped = line.strip()
            if not stripped or stripped.startswith(("input ", "output ")):
                continue
            if line.startswith("    "):
                statements[-1] += "\n" + line[2:]
            else:
                statements.append(stripped)
        models[name] = Model(name, [port.strip() for port in ports.split(",")], statements)
    return models


def substitute(text, names):
    out = []
    for token in IDENTIFIER.findall(text):
        out.append(names.get(token, token) if token not in KEYWORDS else token)
    return "".join(out)


def expand(model, instance, connections, processes):
    """Statements of one cell, with its edge-triggered bodies added to processes by event control."""
    names = {}
    for port in model.ports:
        connection = connections.get(port, "").strip()
        # An escaped name ends at white space, which strip() took away
        if "\\" in connection:
            connection += " "
        names[port] = "(%s)" % connection if connection else None
    for state in model.state:
        names[state] = "\\%s.%s " % (instance.strip().lstrip("\\"), state)

    lines = []
    for statement in model.statements:
        if statement.startswith("assign "):
            port = statement.split()[1]
            if names[port] is None:
                continue
            names_here = dict(names, **{port: names[port][1:-1]})
        else:
            names_here = names
        used = [name for name in IDENTIFIER.findall(statement) if name in names_here and names_here[name] is None]
        if used:
            raise ValueError("%s (%s): input %s is not connected" % (instance.strip(), model.name, used[0]))
        text = substitute(statement, names_here)
        if statement.startswith("always @(") and "edge" in statement:
            # Event controls take the net itself, without the parentheses of an operand
            header, body = text.split("\n", 1)
            header = re.sub(r"(posedge|negedge) \((.*?)\)(?= or |\))", r"\1 \2", header)
            processes.setdefault(header, []).append(body)
            continue
        lines.extend("  " + line for line in text.split("\n"))
    return lines


def storage_fanout(text, models):
    """How many flop and latch inputs each net drives."""
    fanout = {}
    for match in INSTANCE.finditer(text):
        model = models.get(match.group(1))
        if model is not None and model.state:
            for pin, net in CONNECTION.findall(match.group(3)):
                if pin in model.inputs:
                    fanout[net.strip()] = fanout.get(net.strip(), 0) + 1
    return fanout


def flatten_module(text, models, counts, keep_storage):
    position = 0
    pieces = []
    processes = {}

    # Icarus checks every new connection of a net against all it already has, so a clock or reset
    # that reaches some ten thousand kept flops is split into branches of at most FANOUT loads.
    # The branches are continuous assignments, which add a delta cycle but no delay to the clock.
    fanout = storage_fanout(text, models) if keep_storage else {}
    branches = {}

    def branch(connection):
        net = connection.group(2).strip()
        if fanout.get(net, 0) <= FANOUT:
            return connection.group(0)
        index = branches.get(net, 0)
        branches[net] = index + 1
        name = "\\%s.branch%d " % (net.lstrip("\\").replace(" ", ""), index // FANOUT)
        if index % FANOUT == 0:
            pieces.append("  wire %s = %s%s;\n" % (name, net, " " if "\\" in net else ""))
        return "    .%s(%s)%s" % (connection.group(1), name, connection.group(3))

    for match in INSTANCE.finditer(text):
        pieces.append(text[position:match.start()])
        position = match.end()
        cell, instance, pins = match.groups()
        model = models.get(cell)
        if model is None or (keep_storage and model.state):
            if model is not None and fanout:
                pins = PIN_LINE.sub(branch, pins)
                pieces.append("  %s %s (\n%s  );\n" % (cell, instance.rstrip(), pins))
            else:
                pieces.append(match.group(0))
            counts["kept"] += 1
            continue
        connections = dict(CONNECTION.findall(pins))
        pieces.append("\n".join(expand(model, instance, connections, processes)) + "\n")
        counts["inlined"] += 1
    tail = text[position:]

    # Flops with the same clock and asynchronous pins share one process. Icarus looks up every new
    # event by name in a list per scope, which takes hours with one process per flop.
    end = tail.rindex("endmodule")
    pieces.append(tail[:end])
    for header, bodies in processes.items():
        pieces.append("  %s begin\n" % header)
        pieces.extend("".join("  %s\n" % line for line in body.split("\n")) for body in bodies)
        pieces.append("  end\n")
    pieces.append(tail[end:])
    return "".join(pieces)


def flatten(netlist, models, out, keep_storage):
    text = open(netlist).read()
    text = re.sub(r"^\s*\(\*.*?\*\)\n", "", text, flags=re.M)
    counts = {"inlined": 0, "kept": 0}
    result = MODULE.sub(lambda match: flatten_module(match.group(0), models, counts, keep_storage), text)

    with open(out, "w") as handle:
        handle.write("// Generated by dv/gate/flatten.py from %s\n" % netlist)
        handle.write(result)
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cells", help="cell models written by cells.py")
    parser.add_argument("netlist")
    parser.add_argument("out")
    # Icarus searches the signals of a scope one by one for every reference made by a process, so
    # for Icarus the flops and latches stay instances, each in a scope of its own few signals
    parser.add_argument("--keep-storage", action="store_true", help="keep the flop and latch instances")
    arguments = parser.parse_args()
    counts = flatten(arguments.netlist, read_models(arguments.cells), arguments.out, arguments.keep_storage)
    print("flatten.py: %s, %d cells written out, %d instances kept" %
          (arguments.out, counts["inlined"], counts["kept"]), file=sys.stderr)


if __name__ == "__main__":
    main()
