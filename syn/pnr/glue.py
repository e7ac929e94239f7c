#!/usr/bin/env python3
"""Splits the netlist of a unit synthesized with its large children as boxes into the unit's
own logic, laid out as a unit of its own (MODULE_glue), and a wrapper with the boxes and one
instance of it, which the equivalence check compares with the RTL.

Usage: glue.py NETLIST TOP LIBERTY_DIR GLUE_OUT WRAPPER_OUT
A port of the glue unit takes the name of the chip port it is, or of the box pin it meets
(u_window_o_result_valid, u_vrf_i_wr_12); nets between boxes alone stay in the wrapper.
"""
import glob
import gzip
import re
import sys

netlist_path, top, libdir, glue_path, wrap_path = sys.argv[1:6]
text = open(netlist_path).read()

# output pins of the library cells
outputs = {}
for path in glob.glob(f"{libdir}/*.lib*"):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as lib:
        cell = None
        pin = None
        for line in lib:
            if m := re.match(r"\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)", line):
                cell, pin = m.group(1), None
                outputs.setdefault(cell, set())
            elif m := re.match(r"\s*pin\s*\(\s*\"?(\w+)\"?\s*\)", line):
                pin = m.group(1)
            elif cell and pin and re.match(r"\s*direction\s*:\s*\"?output", line):
                outputs[cell].add(pin)

match = re.search(rf"^module\s+{top}\s*\((.*?)\);\n(.*?)^endmodule", text, re.MULTILINE | re.DOTALL)
if not match:
    raise SystemExit(f"glue: no module {top} in {netlist_path}")
port_order = [name.strip() for name in match.group(1).split(",")]
body = match.group(2)

IDENT = r"(?:\\\S+\s|[A-Za-z_][\w$]*)"
declared = {}
directions = {}
for m in re.finditer(rf"^\s*(input|output|wire)\s+(?:\[(\d+):(\d+)\]\s+)?({IDENT})\s*;", body, re.MULTILINE):
    kind, msb, lsb, name = m.group(1), m.group(2), m.group(3), m.group(4).strip()
    declared[name] = (int(msb), int(lsb)) if msb is not None else None
    if kind != "wire":
        directions[name] = kind
if re.search(r"^\s*assign\b", body, re.MULTILINE):
    raise SystemExit("glue: the netlist has assign statements, which this split does not take")


def bits(expr):
    """The nets of a connection, most significant first: (name, index) or a constant."""
    expr = expr.strip()
    if not expr:
        return []
    if expr.startswith("{"):
        inner, parts, depth, start = expr[1:-1], [], 0, 0
        for i, ch in enumerate(inner):
            if ch in "{":
                depth += 1
            elif ch in "}":
                depth -= 1
            elif ch == "," and depth == 0:
                parts.append(inner[start:i])
                start = i + 1
        parts.append(inner[start:])
        return [b for part in parts for b in bits(part)]
    if m := re.fullmatch(r"(\d+)'([bhd])([0-9a-fA-FxzXZ_]+)", expr):
        width, base, digits = int(m.group(1)), m.group(2), m.group(3).replace("_", "")
        value = int(digits, {"b": 2, "h": 16, "d": 10}[base])
        return [("const", (value >> i) & 1) for i in reversed(range(width))]
    if m := re.fullmatch(rf"({IDENT})\s*\[(\d+)\]", expr + " " if expr.startswith("\\") else expr):
        return [(m.group(1).strip(), int(m.group(2)))]
    if m := re.fullmatch(r"(\\\S+)\s*\[(\d+)\]", expr):
        return [(m.group(1), int(m.group(2)))]
    if m := re.fullmatch(rf"({IDENT})\s*\[(\d+):(\d+)\]", expr):
        msb, lsb = int(m.group(2)), int(m.group(3))
        step = -1 if msb >= lsb else 1
        return [(m.group(1).strip(), i) for i in range(msb, lsb + step, step)]
    name = expr
    if name not in declared:
        raise SystemExit(f"glue: undeclared net {name}")
    if declared[name] is None:
        return [(name, None)]
    msb, lsb = declared[name]
    step = -1 if msb >= lsb else 1
    return [(name, i) for i in range(msb, lsb + step, step)]


INSTANCE = re.compile(rf"^\s*({IDENT})\s*(#\s*\(.*?\)\s*)?({IDENT})\s*\((.*?)\);\s*$", re.MULTILINE | re.DOTALL)
CONNECTION = re.compile(rf"\.({IDENT})\s*\((.*?)\)\s*(?:,|$)", re.DOTALL)

cells, boxes = [], []
for m in INSTANCE.finditer(body):
    kind = m.group(1).strip()
    if kind in ("input", "output", "wire", "module"):
        continue
    pins = [(c.group(1).strip(), c.group(2)) for c in CONNECTION.finditer(m.group(4))]
    # parameters of a box are left out, as in the reference; every unit is laid out with the
    # defaults of its module, which the top level passes on unchanged
    source = m.group(0).replace(m.group(2), " ", 1) if m.group(2) else m.group(0)
    entry = (kind, m.group(3).strip(), pins, source)
    (cells if kind in outputs else boxes).append(entry)
if not boxes:
    raise SystemExit("glue: no boxes in the netlist")

# nets of the unit's own cells, and what drives them
glue_nets, glue_driven = set(), set()
for kind, name, pins, _ in cells:
    for pin, expr in pins:
        for net in bits(expr):
            if net[0] == "const":
                continue
            glue_nets.add(net)
            if pin in outputs[kind]:
                glue_driven.add(net)

# the first box pin each net meets, for the port's name
box_pin = {}
for kind, name, pins, _ in boxes:
    for pin, expr in pins:
        nets = bits(expr)
        for position, net in enumerate(nets):
            if net[0] == "const" or net in box_pin:
                continue
            index = len(nets) - 1 - position
            box_pin[net] = f"{name}_{pin}" + (f"_{index}" if len(nets) > 1 else "")


def chip_name(net):
    return net[0] if net[1] is None else f"{net[0]}_{net[1]}"


ports, internal = {}, {}
for net in sorted(glue_nets, key=str):
    chip = directions.get(net[0])
    if chip == "input" or (chip == "output" and net in glue_driven):
        ports[net] = (chip_name(net), chip)
    elif net in box_pin:
        ports[net] = (box_pin[net], "output" if net in glue_driven else "input")
    elif chip == "output":
        raise SystemExit(f"glue: chip output {chip_name(net)} is read by the glue but driven by nothing")
    else:
        internal[net] = f"n{len(internal)}"
names = [name for name, _ in ports.values()]
if len(set(names)) != len(names):
    raise SystemExit("glue: two ports of the glue take one name")


def local(net):
    if net[0] == "const":
        return f"1'b{net[1]}"
    return ports[net][0] if net in ports else internal[net]


def connection(expr, rename):
    nets = bits(expr)
    if len(nets) == 1:
        return rename(nets[0])
    return "{" + ", ".join(rename(net) for net in nets) + "}"


def original(net):
    if net[0] == "const":
        return f"1'b{net[1]}"
    name = net[0] + (" " if net[0].startswith("\\") else "")
    return name if net[1] is None else f"{name}[{net[1]}]"


glue = f"{top}_glue"
with open(glue_path, "w") as out:
    out.write(f"module {glue} (\n" + ",\n".join(f"    {name}" for name in names) + "\n);\n")
    for name, direction in ports.values():
        out.write(f"  {direction} {name};\n")
    for name in internal.values():
        out.write(f"  wire {name};\n")
    for kind, name, pins, _ in cells:
        out.write(f"  {kind} {name} (\n")
        out.write(",\n".join(f"    .{pin}({connection(expr, local)})" for pin, expr in pins))
        out.write("\n  );\n")
    out.write("endmodule\n")

declarations = re.findall(r"^\s*(?:input|output|wire)\b.*?;\s*$", body, re.MULTILINE)
with open(wrap_path, "w") as out:
    out.write(f"module {top}({', '.join(port_order)});\n")
    out.write("\n".join(declarations) + "\n")
    for _, _, _, source in boxes:
        out.write(source.rstrip() + "\n")
    out.write(f"  {glue} u_glue (\n")
    out.write(",\n".join(f"    .{name}({original(net)})" for net, (name, _) in ports.items()))
    out.write("\n  );\nendmodule\n")
print(f"glue: {len(cells)} cells, {len(ports)} ports, {len(boxes)} boxes")
