#!/usr/bin/env python3
"""usage: cone.py <netlist in> <netlist out> <top> <ports> --libs <liberty>... --boxes <sv>...

Keeps the logic of a hierarchical gate netlist that can reach the given output ports of the top
through any number of cells and flops, and drops every other cell, instance and assignment."""

import argparse
import re
import sys
from collections import defaultdict

from cells import read_cells

TOKEN = re.compile(r"\s*(\\\S+|[A-Za-z_][\w$]*|\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+|[{}\[\]:,])")
DECLARATION = re.compile(r"^\s*(input|output|inout|wire|reg)\s+(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
MODULE = re.compile(r"^\s*module\s+(\\\S+|\w+)")
INSTANCE = re.compile(r"^\s*(\\\S+|\w+)\s+(\\\S+|\w+)\s*\(\s*$")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
ASSIGN = re.compile(r"^\s*assign\s+(.*?)\s*=\s*(.*);\s*$")
BOX_PORT = re.compile(r"^\s*(input|output|inout)\b.*?(\w+)\s*,?\s*(//.*)?$")
BOX_MODULE = re.compile(r"^\s*module\s+(\w+)")


class Module:
    def __init__(self, name):
        self.name = name
        self.ranges = {}
        self.directions = {}
        self.ports = []
        self.bits = {}
        self.names = []
        self.driver = {}
        self.statements = []
        self.seen = set()
        self.needed_inputs = set()
        self.uses = []

    def bit(self, name, index):
        key = (name, index)
        number = self.bits.get(key)
        if number is None:
            number = self.bits[key] = len(self.names)
            self.names.append(key)
        return number

    def expand(self, text):
        tokens = TOKEN.findall(text)
        bits, position = self.parse(tokens, 0)
        if position != len(tokens):
            sys.exit(f"cannot read {text} in {self.name}")
        return bits

    def parse(self, tokens, position):
        token = tokens[position]
        if token == "{":
            if position + 2 < len(tokens) and tokens[position + 1].isdigit() and tokens[position + 2] == "{":
                count = int(tokens[position + 1])
                inner, position = self.parse(tokens, position + 2)
                return inner * count, position + 1
            bits = []
            position += 1
            while tokens[position] != "}":
                part, position = self.parse(tokens, position)
                bits += part
                if tokens[position] == ",":
                    position += 1
            return bits, position + 1
        if "'" in token:
            width = token.split("'")[0]
            return [None] * int(width or 32), position + 1
        if token.isdigit():
            return [None] * 32, position + 1
        name = token
        position += 1
        declared = self.ranges.get(name, "missing")
        if declared == "missing":
            sys.exit(f"undeclared net {name} in {self.name}")
        if position < len(tokens) and tokens[position] == "[":
            high = int(tokens[position + 1])
            if tokens[position + 2] == ":":
                low = int(tokens[position + 3])
                position += 5
            else:
                low = high
                position += 3
        elif declared is None:
            return [self.bit(name, None)], position
        else:
            high, low = declared
        step = -1 if high >= low else 1
        return [self.bit(name, index) for index in range(high, low + step, step)], position

    def port_bits(self, port):
        declared = self.ranges[port]
        if declared is None:
            return [self.bit(port, None)]
        high, low = declared
        step = -1 if high >= low else 1
        return [self.bit(port, index) for index in range(high, low + step, step)]


def statements(path):
    """yields (module name, kind, lines, fields) in file order"""
    with open(path) as lines:
        module = None
        for line in lines:
            if module is None:
                match = MODULE.match(line)
                if match:
                    module = match.group(1)
                    header = [line]
                    while not header[-1].rstrip().endswith(");"):
                        header.append(next(lines))
                    yield module, "module", header, None
                else:
                    yield None, "text", [line], None
                continue
            # attributes carry nothing that a simulator needs
            if line.lstrip().startswith("(*") and line.rstrip().endswith("*)"):
                continue
            if line.strip() == "endmodule":
                yield module, "end", [line], None
                module = None
                continue
            match = DECLARATION.match(line)
            if match:
                yield module, "declaration", [line], match.groups()
                continue
            match = ASSIGN.match(line)
            if match:
                yield module, "assign", [line], match.groups()
                continue
            match = INSTANCE.match(line)
            if match:
                body = [line]
                connections = []
                for line in lines:
                    body.append(line)
                    if line.strip() == ");":
                        break
                    connection = CONNECTION.match(line)
                    if not connection:
                        sys.exit(f"cannot read connection {line.strip()} of {match.group(2)}")
                    connections.append(connection.groups())
                yield module, "instance", body, (match.group(1), connections)
                continue
            if line.strip():
                sys.exit(f"cannot read line {line.strip()} in {module}")
            yield module, "text", [line], None


def read_boxes(paths):
    boxes = {}
    for path in paths:
        name = None
        with open(path) as lines:
            for line in lines:
                match = BOX_MODULE.match(line)
                if match:
                    name = match.group(1)
                    boxes[name] = {}
                    continue
                match = BOX_PORT.match(line)
                if name and match:
                    boxes[name][match.group(2)] = match.group(1)
                if name and line.strip().startswith(");"):
                    name = None
    return boxes


def read_netlist(path, cells, boxes):
    modules = {}
    for name, kind, _, fields in statements(path):
        if kind == "module":
            modules[name] = Module(name)
        elif kind == "declaration":
            module = modules[name]
            direction, high, low, net = fields
            module.ranges[net] = None if high is None else (int(high), int(low))
            if direction in ("input", "output", "inout"):
                module.directions[net] = direction
                module.ports.append(net)
        elif kind == "assign":
            module = modules[name]
            targets, sources = module.expand(fields[0]), module.expand(fields[1])
            sources = [None] * (len(targets) - len(sources)) + sources[-len(targets):]
            index = len(module.statements)
            module.statements.append(("assign", list(zip(targets, sources))))
            for target in targets:
                module.driver[target] = index
        elif kind == "instance":
            module = modules[name]
            kind, connections = fields
            connected = [(pin, module.expand(text)) for pin, text in connections if text.strip()]
            if kind in cells:
                # a cell keeps only its input and output bits, to hold millions in memory
                pins = cells[kind]["pins"]
                inputs = tuple(bit for pin, bits in connected if pins[pin].get("direction") != "output"
                               for bit in bits)
                outputs = tuple(bit for pin, bits in connected if pins[pin].get("direction") == "output"
                                for bit in bits)
                module.statements.append((kind, inputs, outputs))
            else:
                module.statements.append((kind, connected))
    for module in modules.values():
        for index, (kind, *connections) in enumerate(module.statements):
            if kind == "assign":
                continue
            if kind in cells:
                for bit in connections[1]:
                    if bit is not None:
                        module.driver[bit] = index
                continue
            for pin, bits in connections[0]:
                if direction_of(kind, pin, modules, cells, boxes) == "output":
                    for bit in bits:
                        if bit is not None:
                            module.driver[bit] = index
            if kind in modules:
                modules[kind].uses.append((module, index))
    return modules


def direction_of(kind, pin, modules, cells, boxes):
    if kind in cells:
        return cells[kind]["pins"][pin]["direction"]
    if kind in modules:
        return modules[kind].directions[pin]
    if kind in boxes:
        return boxes[kind][pin]
    sys.exit(f"no ports known for {kind}")


def outer_bits(child, connections, wanted):
    """bits of the parent connected to the wanted input bits of a child instance"""
    outer = []
    for pin, bits in connections:
        if child.directions[pin] != "input":
            continue
        inner = child.port_bits(pin)
        offset = len(inner) - len(bits)
        outer += [bits[position - offset] for position, bit in enumerate(inner)
                  if bit in wanted and 0 <= position - offset < len(bits)]
    return outer


def cone(modules, top, ports, cells, boxes):
    """marks every statement that can reach the ports; a module with several instances keeps the
    union of what its kept instances need"""
    kept = defaultdict(set)
    outputs = {}
    work = [(modules[top], [bit for port in ports for bit in modules[top].port_bits(port)])]
    while work:
        module, seeds = work.pop()
        stack = [bit for bit in seeds if bit is not None and bit not in module.seen]
        module.seen.update(stack)
        reached_inputs = []
        children = defaultdict(list)
        while stack:
            bit = stack.pop()
            if module.directions.get(module.names[bit][0]) == "input":
                reached_inputs.append(bit)
            index = module.driver.get(bit)
            if index is None:
                continue
            kind, connections = module.statements[index][:2]
            first = index not in kept[module.name]
            kept[module.name].add(index)
            if kind == "assign":
                sources = [source for target, source in connections if target == bit]
            elif kind in modules:
                # an output of a child instance needs the same output inside the child
                child = modules[kind]
                key = (module.name, index)
                if key not in outputs:
                    outputs[key] = {}
                    for pin, bits in connections:
                        if child.directions[pin] == "output":
                            inner = child.port_bits(pin)
                            for position, outer in enumerate(bits):
                                outputs[key][outer] = inner[len(inner) - len(bits) + position]
                children[kind].append(outputs[key][bit])
                sources = outer_bits(child, connections, child.needed_inputs) if first else []
            elif kind in cells:
                sources = connections if first else []
            elif first:
                sources = [source for pin, bits in connections for source in bits
                           if direction_of(kind, pin, modules, cells, boxes) != "output"]
            else:
                sources = []
            for source in sources:
                if source is not None and source not in module.seen:
                    module.seen.add(source)
                    stack.append(source)
        for kind, inner in children.items():
            work.append((modules[kind], inner))
        # inputs newly reached inside this module pull their bits in every kept instance
        new = set(reached_inputs) - module.needed_inputs
        module.needed_inputs.update(new)
        if new:
            for parent, index in module.uses:
                if index in kept[parent.name]:
                    work.append((parent, outer_bits(module, parent.statements[index][1], new)))
    return kept


def write(source, target, modules, top, kept):
    reachable = {top}
    frontier = [top]
    while frontier:
        module = modules[frontier.pop()]
        for index in kept[module.name]:
            kind = module.statements[index][0]
            if kind in modules and kind not in reachable:
                reachable.add(kind)
                frontier.append(kind)
    counts = defaultdict(int)
    with open(target, "w") as output:
        current = None
        for name, kind, lines, fields in statements(source):
            if kind == "module":
                current = modules[name] if name in reachable else None
                if current is None:
                    continue
                index = 0
                referenced = set()
                for position in kept[name]:
                    kind, items = current.statements[position][:2]
                    if kind == "assign":
                        bits = [bit for pair in items for bit in pair]
                    elif len(current.statements[position]) == 3:
                        bits = items + current.statements[position][2]
                    else:
                        bits = [bit for _, connected in items for bit in connected]
                    referenced.update(current.names[bit][0] for bit in bits if bit is not None)
                output.writelines(lines)
            elif name is None:
                output.writelines(lines)
            elif current is None or name != current.name:
                continue
            elif kind == "declaration":
                if fields[0] != "wire" or fields[3] in referenced:
                    output.writelines(lines)
            elif kind in ("assign", "instance"):
                if index in kept[name]:
                    output.writelines(lines)
                    counts[kind] += 1
                index += 1
            else:
                output.writelines(lines)
                if kind == "end":
                    current = None
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source")
    parser.add_argument("target")
    parser.add_argument("top")
    parser.add_argument("ports")
    parser.add_argument("--libs", nargs="+", required=True)
    parser.add_argument("--boxes", nargs="+", default=[])
    arguments = parser.parse_args()
    cells = {}
    for library in arguments.libs:
        for name, cell in read_cells(library).items():
            cells.setdefault(name, cell)
    boxes = read_boxes(arguments.boxes)
    modules = read_netlist(arguments.source, cells, boxes)
    if arguments.top not in modules:
        sys.exit(f"no module {arguments.top} in {arguments.source}")
    total = sum(len(module.statements) for module in modules.values())
    kept = cone(modules, arguments.top, arguments.ports.split(","), cells, boxes)
    counts = write(arguments.source, arguments.target, modules, arguments.top, kept)
    print(f"{counts['instance']} instances and {counts['assign']} assignments of {total} statements "
          f"reach {arguments.ports} of {arguments.top}")


if __name__ == "__main__":
    main()
