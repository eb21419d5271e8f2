#!/usr/bin/env python3
"""usage: cells.py [--primitives] <netlist in> <netlist out> <liberty files>"""

import gzip
import itertools
import re
import sys

GROUP = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{")
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
INSTANCE = re.compile(r"^\s*(\S+)\s+(\S+)\s*\(\s*$")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
NAME = re.compile(r"[A-Za-z_]\w*")


def read_cells(path):
    opener = gzip.open if path.endswith(".gz") else open
    cells = {}
    stack = []
    cell = pin = flop = None
    with opener(path, "rt") as lines:
        for line in lines:
            match = GROUP.match(line)
            if match:
                kind, name = match.group(1), match.group(2).strip().strip('"')
                stack.append(kind)
                if kind == "cell" and len(stack) == 2:
                    cell = {"pins": {}, "ff": None, "skip": False}
                    cells.setdefault(name, cell)
                elif cell and len(stack) == 3 and kind == "pin":
                    pin = cell["pins"].setdefault(name, {})
                elif cell and len(stack) == 3 and kind == "ff":
                    flop = {"vars": [part.strip() for part in name.split(",")]}
                    cell["ff"] = flop
                elif cell and len(stack) == 3 and kind in ("latch", "statetable"):
                    cell["skip"] = True
                if line.rstrip().endswith("}"):
                    stack.pop()
                continue
            if line.strip().startswith("}"):
                if stack and stack.pop() in ("pin", "ff"):
                    pin = flop = None
                continue
            match = ATTRIBUTE.match(line)
            if not match or len(stack) != 3:
                continue
            key, value = match.group(1), match.group(2).strip()
            if pin is not None and key in ("direction", "function"):
                pin[key] = value
            elif flop is not None:
                flop[key] = value
    usable = {}
    for name, cell in cells.items():
        outputs = [pin for pin in cell["pins"].values() if pin.get("direction") == "output"]
        if outputs and not cell["skip"] and all("function" in pin for pin in outputs):
            usable[name] = cell
    return usable


def expression(function, nets):
    text = function.strip()
    if text in ("0", "1"):
        return "1'b" + text
    text = text.replace("!", "~").replace("*", "&").replace("+", "|")
    return NAME.sub(lambda match: nets.get(match.group(0), "1'bx"), text)


def event(condition, nets):
    condition = condition.strip()
    if condition.startswith("!"):
        return "negedge " + nets[condition[1:].strip()]
    return "posedge " + nets[condition]


def flop_lines(instance, flop, nets, groups=None):
    """the state register of a flop, and its always block, or its part of the block that groups
    every flop of the module with the same events"""
    state = "\\" + instance.lstrip("\\") + ".state "
    next_state = expression(flop["next_state"], nets)
    true, inverse = flop["vars"]
    outputs = {true: state, inverse: f"~{state}"}
    events = [event(flop["clocked_on"], nets)]
    controls = [key for key in ("clear", "preset") if key in flop]
    body = [f"    {state} <= {next_state};"]
    if controls:
        # an unknown clear or preset makes the state unknown, as the kit's own models do
        both = {"L": "1'b0", "H": "1'b1"}.get(flop.get("clear_preset_var1"), "1'bx")
        values = {"clear": "1'b0", "preset": "1'b1"}
        events += [event(flop[key], nets) for key in controls]
        selects = [expression(flop[key], nets) for key in controls]
        if len(controls) == 1:
            body = [f"    case ({selects[0]})",
                    f"      1'b0: {state} <= {next_state};",
                    f"      1'b1: {state} <= {values[controls[0]]};"]
        else:
            body = [f"    case ({{{selects[0]}, {selects[1]}}})",
                    f"      2'b00: {state} <= {next_state};",
                    f"      2'b10: {state} <= {values[controls[0]]};",
                    f"      2'b01: {state} <= {values[controls[1]]};",
                    f"      2'b11: {state} <= {both};"]
        body += [f"      default: {state} <= 1'bx;", "    endcase"]
    trigger = " or ".join(events)
    if groups is None:
        return [f"  reg {state};", f"  always @({trigger})"] + body, outputs
    groups.setdefault(trigger, []).extend(body)
    return [f"  reg {state};"], outputs


def group_lines(groups):
    lines = []
    for trigger, body in groups.items():
        lines += [f"  always @({trigger}) begin"] + body + ["  end"]
    groups.clear()
    return lines


def primitive_table(function, inputs):
    """rows of a combinational primitive: every pattern of 0, 1 and ? whose completions all give
    one value and that no further ? keeps at that value, so an x input leaves the output known
    wherever the function does not depend on it"""
    code = compile(expression(function, {name: name for name in inputs}), function, "eval")
    values = {}
    for pattern in itertools.product("01?", repeat=len(inputs)):
        free = [position for position, value in enumerate(pattern) if value == "?"]
        if not free:
            values[pattern] = eval(code, {}, dict(zip(inputs, map(int, pattern)))) & 1
            continue
        position = free[0]
        low = values[pattern[:position] + ("0",) + pattern[position + 1:]]
        high = values[pattern[:position] + ("1",) + pattern[position + 1:]]
        values[pattern] = low if low == high else None
    rows = []
    for pattern, value in values.items():
        if value is None:
            continue
        widened = (pattern[:position] + ("?",) + pattern[position + 1:]
                   for position, entry in enumerate(pattern) if entry != "?")
        if all(values[wider] is None for wider in widened):
            rows.append(f"    {' '.join(pattern)} : {value};")
    return rows


def primitive(cell_name, pin_name, function, inputs):
    name = f"irz_{cell_name}_{pin_name}"
    lines = [f"primitive {name} ({pin_name}, {', '.join(inputs)});", f"  output {pin_name};",
             f"  input {', '.join(inputs)};", "  table"]
    lines += primitive_table(function, inputs)
    lines += ["  endtable", "endprimitive"]
    return name, lines


def replace(cell, instance, nets, primitives=None, groups=None):
    lines = []
    states = {}
    if cell["ff"]:
        lines, states = flop_lines(instance, cell["ff"], nets, groups)
    for name, pin in cell["pins"].items():
        if pin.get("direction") != "output" or name not in nets:
            continue
        function = pin["function"].strip()
        inputs = sorted(set(NAME.findall(function)), key=function.index)
        if primitives is None or states or not inputs:
            value = states.get(function) or expression(function, {**nets, **states})
            lines.append(f"  assign {nets[name]} = {value};")
            continue
        key = (cell["name"], name)
        if key not in primitives:
            primitives[key] = primitive(cell["name"], name, function, inputs)
        connected = ", ".join(nets.get(pin_name, "1'bx") for pin_name in inputs)
        lines.append(f"  {primitives[key][0]} ({nets[name]}, {connected});")
    return lines


def main():
    arguments = sys.argv[1:]
    primitives = {} if arguments[0] == "--primitives" else None
    if primitives is not None:
        arguments = arguments[1:]
    source, target, libraries = arguments[0], arguments[1], arguments[2:]
    cells = {}
    for library in libraries:
        for name, cell in read_cells(library).items():
            cell["name"] = name
            cells.setdefault(name, cell)

    # for icarus the flops of a module share one always block per set of events, because its
    # netlist cleanup removes each duplicate event from the clock net one at a time
    groups = {} if primitives is not None else None
    replaced = 0
    with open(source) as lines, open(target, "w") as output:
        for line in lines:
            if groups and line.strip() == "endmodule":
                output.write("\n".join(group_lines(groups)) + "\n")
            # macros, black boxes and cells without a function pass through, so that a cell
            # without a model stops the simulator build
            match = INSTANCE.match(line)
            if not match or match.group(1) not in cells:
                output.write(line)
                continue
            nets = {}
            for line in lines:
                if line.strip() == ");":
                    break
                connection = CONNECTION.match(line)
                if not connection:
                    sys.exit(f"cannot read connection {line.strip()} of {match.group(2)}")
                if connection.group(2).strip():
                    nets[connection.group(1)] = connection.group(2).strip() + " "
            output.write("\n".join(replace(cells[match.group(1)], match.group(2), nets, primitives, groups))
                         + "\n")
            replaced += 1
        for _, lines in (primitives or {}).values():
            output.write("\n".join(lines) + "\n")
    print(f"{replaced} cells replaced by their liberty functions in {target}")


if __name__ == "__main__":
    main()
