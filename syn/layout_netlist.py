#!/usr/bin/env python3
# =============================================================================
# layout_netlist.py : routed netlist rebuilt on the layout's connections
# =============================================================================
"""Usage: syn/layout_netlist.py TOP LAYOUT.def WRITTEN.v OUT.v

Compares the hierarchical netlist that the flow wrote with the nets of the
DEF, pin by pin. The units are kept as written and must match the DEF. The
top module is written again with every unit port, top-level cell and port on
its DEF net. Exits 1 when a unit differs from the layout, a pin is in one
file only, or the rebuilt netlist does not match the DEF.
"""

import re
import sys
from collections import defaultdict

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d+'[bhdBHD][0-9a-fA-FxXzZ_]+|\d+|[()\[\]{}:,.=]")
SIMPLE_NAME = re.compile(r"^[A-Za-z_][A-Za-z0-9_]*$")
DEF_PIN = re.compile(r"\(\s*(\S+)\s+(\S+)\s*\)")
CONST = "'"


class NetlistError(Exception):
    pass


def unescape(name):
    return name[1:] if name.startswith("\\") else name


def verilog_name(name):
    return name if SIMPLE_NAME.match(name) else f"\\{name} "


def bit_name(name, index):
    return name if index is None else f"{name}[{index}]"


# -----------------------------------------------------------------------------
# Verilog
# -----------------------------------------------------------------------------

class Module:
    def __init__(self, name):
        self.name = name
        self.ports = []        # (name, direction)
        self.ranges = {}       # name -> (msb, lsb) or None
        self.instances = []    # (cell, name, [(pin, bits)])
        self.assigns = []      # (bits, bits)
        self.start = self.end = 0

    def expand(self, name):
        if name not in self.ranges:
            raise NetlistError(f"{self.name}: undeclared net {name}")
        span = self.ranges[name]
        if span is None:
            return [(name, None)]
        msb, lsb = span
        step = -1 if msb >= lsb else 1
        return [(name, index) for index in range(msb, lsb + step, step)]


def parse_expression(tokens, position, module):
    """Bits of one expression, most significant first. A constant bit is
    (CONST, '0') or (CONST, '1')."""
    token = tokens[position]
    if token == "{":
        bits = []
        position += 1
        while True:
            part, position = parse_expression(tokens, position, module)
            bits.extend(part)
            if tokens[position] == ",":
                position += 1
                continue
            if tokens[position] != "}":
                raise NetlistError(f"{module.name}: bad concatenation near {tokens[position]}")
            return bits, position + 1
    if "'" in token:
        width, value = token.split("'")
        base, digits = value[0].lower(), value[1:].replace("_", "")
        if base == "b":
            text = digits
        elif base == "h":
            text = "".join(format(int(digit, 16), "04b") for digit in digits)
        else:
            text = format(int(digits), "b")
        text = text.rjust(int(width), "0")[-int(width):]
        return [(CONST, bit) for bit in text], position + 1
    name = unescape(token)
    position += 1
    if position < len(tokens) and tokens[position] == "[":
        msb = int(tokens[position + 1])
        if tokens[position + 2] == ":":
            lsb = int(tokens[position + 3])
            step = -1 if msb >= lsb else 1
            return [(name, index) for index in range(msb, lsb + step, step)], position + 5
        return [(name, msb)], position + 3
    return module.expand(name), position


def parse_statement(module, text):
    tokens = TOKEN.findall(text)
    if not tokens:
        return
    head = tokens[0]
    if head in ("input", "output", "inout", "wire"):
        position = 1
        span = None
        if tokens[position] == "[":
            span = (int(tokens[position + 1]), int(tokens[position + 3]))
            position += 5
        for token in tokens[position:]:
            if token == ",":
                continue
            name = unescape(token)
            module.ranges[name] = span
            if head != "wire":
                module.ports.append((name, head))
    elif head == "assign":
        equal = tokens.index("=")
        left, _ = parse_expression(tokens[:equal], 1, module)
        right, _ = parse_expression(tokens, equal + 1, module)
        module.assigns.append((left, right))
    else:
        cell, name = unescape(head), unescape(tokens[1])
        if tokens[2] != "(":
            raise NetlistError(f"{module.name}: cannot read statement {text.strip()[:80]}")
        position = 3
        connections = []
        while tokens[position] == ".":
            pin = unescape(tokens[position + 1])
            position += 3
            bits = []
            if tokens[position] != ")":
                bits, position = parse_expression(tokens, position, module)
            position += 1
            connections.append((pin, bits))
            if tokens[position] == ",":
                position += 1
        module.instances.append((cell, name, connections))


def parse_verilog(text):
    modules = {}
    for match in re.finditer(r"^module\s+(\\\S+|\w+)\s*\(.*?^endmodule", text, re.S | re.M):
        module = Module(unescape(match.group(1)))
        module.start, module.end = match.span()
        body = match.group(0)
        header_end = body.index(";") + 1
        body = re.sub(r"//[^\n]*", "", body[header_end:body.rindex("endmodule")])
        for statement in body.split(";"):
            parse_statement(module, statement)
        modules[module.name] = module
    return modules


# -----------------------------------------------------------------------------
# DEF
# -----------------------------------------------------------------------------

def parse_def(path):
    """Net of every cell pin, as (instance, pin) -> net, and of every port."""
    pin_net = {}
    port_net = {}
    net = None
    in_nets = collecting = False
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            stripped = line.strip()
            if not in_nets:
                in_nets = stripped.startswith("NETS ")
                continue
            if stripped.startswith("END NETS"):
                break
            if stripped.startswith("- "):
                net = stripped.split()[1].replace("\\", "")
                collecting = True
                stripped = stripped[2 + stripped[2:].index(" "):] if " " in stripped[2:] else ""
            if collecting:
                head = stripped.split("+")[0]
                for instance, pin in DEF_PIN.findall(head):
                    instance, pin = instance.replace("\\", ""), pin.replace("\\", "")
                    if instance == "PIN":
                        port_net[pin] = net
                    else:
                        pin_net[(instance, pin)] = net
                if "+" in stripped or stripped.endswith(";"):
                    collecting = False
    if not in_nets:
        raise NetlistError(f"no NETS section in {path}")
    return pin_net, port_net


# -----------------------------------------------------------------------------
# Connections of the written netlist
# -----------------------------------------------------------------------------

class Union:
    def __init__(self):
        self.parent = {}

    def find(self, item):
        parent = self.parent
        root = item
        while parent.get(root, root) != root:
            root = parent[root]
        while item != root:
            parent[item], item = root, parent.get(item, root)
        return root

    def join(self, first, second):
        first, second = self.find(first), self.find(second)
        if first != second:
            self.parent[first] = second


def net_key(path, bit):
    name, index = bit
    if name == CONST:
        return (CONST, index)
    return (path, name, index)


class Design:
    """Nets of the written netlist inside each unit (local) and across the
    whole design (joined through the top module)."""

    def __init__(self, modules, top):
        self.modules = modules
        self.top = modules[top]
        self.local = Union()
        self.joined = Union()
        self.leaf_pins = {}          # (instance path, pin) -> key
        self.unit_ports = []         # (instance, module, port bit, key)
        self.walk(self.top, "")
        self.constants = {self.joined.find((CONST, bit)): bit for bit in "01"}

    def join_local(self, first, second):
        self.local.join(first, second)
        self.joined.join(first, second)

    def walk(self, module, path):
        for left, right in module.assigns:
            for first, second in zip(left, right):
                self.join_local(net_key(path, first), net_key(path, second))
        for cell, name, connections in module.instances:
            child_path = f"{path}/{name}" if path else name
            child = self.modules.get(cell)
            if child is None:
                for pin, bits in connections:
                    width = len(bits)
                    for offset, bit in enumerate(bits):
                        pin_bit = pin if width == 1 else f"{pin}[{width - 1 - offset}]"
                        self.leaf_pins[(child_path, pin_bit)] = net_key(path, bit)
                continue
            outer = dict(connections)
            for pin, _ in child.ports:
                inner = child.expand(pin)
                bits = outer.get(pin, [])
                if bits and len(inner) != len(bits):
                    raise NetlistError(f"{child_path}.{pin}: {len(bits)} bits for {len(inner)}")
                for offset, inner_bit in enumerate(inner):
                    inner_key = net_key(child_path, inner_bit)
                    if bits:
                        self.joined.join(inner_key, net_key(path, bits[offset]))
                    if module is self.top:
                        self.unit_ports.append((name, inner_bit, inner_key))
            self.walk(child, child_path)


# -----------------------------------------------------------------------------
# Top module on the layout's nets
# -----------------------------------------------------------------------------

def layout_nets(design, pin_net, port_net):
    """DEF nets of each local and joined class, and the pins in one file only."""
    local_nets = defaultdict(set)
    joined_nets = defaultdict(set)
    missing = []
    for pin, key in design.leaf_pins.items():
        net = pin_net.get(pin)
        if net is None:
            missing.append(("netlist only", pin))
            continue
        local_nets[design.local.find(key)].add(net)
        joined_nets[design.joined.find(key)].add(net)
    for pin in pin_net:
        if pin not in design.leaf_pins:
            missing.append(("DEF only", pin))
    top = design.top
    for name, _ in top.ports:
        for bit in top.expand(name):
            if bit_name(*bit) not in port_net:
                continue
            joined_nets[design.joined.find(net_key("", bit))].add(port_net[bit_name(*bit)])
    return local_nets, joined_nets, missing


def unit_port_nets(design, local_nets, joined_nets):
    """DEF net of every unit port bit: that of the cells it reaches inside
    the unit, else that of its net through the top module."""
    chosen = {}
    merged = []
    for instance, bit, key in design.unit_ports:
        inside = local_nets.get(design.local.find(key), set())
        through = joined_nets.get(design.joined.find(key), set())
        label = f"{instance}.{bit_name(*bit)}"
        if len(inside) > 1:
            merged.append((label, sorted(inside)))
            continue
        if inside:
            net = next(iter(inside))
        elif len(through) == 1:
            net = next(iter(through))
        elif not through:
            constant = design.constants.get(design.joined.find(key))
            net = (CONST, constant) if constant else None
        else:
            merged.append((label, sorted(through)))
            continue
        chosen[(instance, bit)] = net
    return chosen, merged


def write_top(design, pin_net, port_net, chosen):
    top = design.top
    port_of_net = {}
    assigns = []
    for name, direction in top.ports:
        for bit in top.expand(name):
            label = bit_name(*bit)
            net = port_net.get(label)
            if net is None:
                continue
            expression = f"{verilog_name(name)}[{bit[1]}]" if bit[1] is not None else verilog_name(name)
            if net in port_of_net:
                if direction == "input":
                    assigns.append((port_of_net[net], expression))
                    port_of_net[net] = expression
                else:
                    assigns.append((expression, port_of_net[net]))
            else:
                port_of_net[net] = expression
    port_names = {name for name, _ in top.ports}
    wires = set()
    floating = [0]

    def net_expression(net):
        if net is None:
            floating[0] += 1
            name = f"unconnected_{floating[0]}"
            wires.add(name)
            return name
        if isinstance(net, tuple):
            return f"1'b{net[1]}"
        if net in port_of_net:
            return port_of_net[net]
        name = net if net not in port_names else f"{net}_net"
        wires.add(name)
        return verilog_name(name)

    def connection(bits_nets):
        parts = [net_expression(net) for net in bits_nets]
        return parts[0] if len(parts) == 1 else "{" + ", ".join(parts) + "}"

    lines = []
    for cell, name, connections in top.instances:
        child = design.modules.get(cell)
        pins = []
        if child is not None:
            connections = [(pin, None) for pin, _ in child.ports]
        for pin, bits in connections:
            if child is not None:
                nets = [chosen.get((name, bit)) for bit in child.expand(pin)]
            elif not bits:
                pins.append(f".{verilog_name(pin)}()")
                continue
            else:
                width = len(bits)
                nets = []
                for offset in range(width):
                    pin_bit = pin if width == 1 else f"{pin}[{width - 1 - offset}]"
                    nets.append(pin_net.get((name, pin_bit)))
            pins.append(f".{verilog_name(pin)}({connection(nets)})")
        lines.append(f" {verilog_name(cell)} {verilog_name(name)} (" + ",\n    ".join(pins) + ");")

    header = ["// Top module written by syn/layout_netlist.py on the nets of the layout's DEF",
              f"module {verilog_name(top.name)} (" + ",\n    ".join(verilog_name(n) for n, _ in top.ports) + ");"]
    for name, direction in top.ports:
        span = top.ranges[name]
        width = f" [{span[0]}:{span[1]}]" if span else ""
        header.append(f" {direction}{width} {verilog_name(name)};")
    header.append("")
    header += [f" wire {verilog_name(name)};" for name in sorted(wires)]
    header.append("")
    body = lines + [""] + [f" assign {left} = {right};" for left, right in assigns]
    return "\n".join(header + body + ["endmodule"]) + "\n"


# -----------------------------------------------------------------------------
# Check of the rebuilt netlist
# -----------------------------------------------------------------------------

def differences(design, pin_net, port_net):
    """Pins in one file only, classes of the netlist that join DEF nets, and
    DEF nets that the netlist splits, with the pins of each part."""
    _, joined_nets, missing = layout_nets(design, pin_net, port_net)
    parts = defaultdict(lambda: defaultdict(list))
    for pin, key in design.leaf_pins.items():
        if pin in pin_net:
            parts[pin_net[pin]][design.joined.find(key)].append("/".join(pin))
    for name, _ in design.top.ports:
        for bit in design.top.expand(name):
            if bit_name(*bit) in port_net:
                root = design.joined.find(net_key("", bit))
                parts[port_net[bit_name(*bit)]][root].append(f"port {bit_name(*bit)}")
    joined = [sorted(nets) for nets in joined_nets.values() if len(nets) > 1]
    split = {net: sorted(part.values(), key=len) for net, part in parts.items() if len(part) > 1}
    return missing, joined, split


def main():
    if len(sys.argv) != 5:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    top, def_path, written_path, out_path = sys.argv[1:]
    pin_net, port_net = parse_def(def_path)
    with open(written_path, encoding="utf-8") as handle:
        text = handle.read()
    modules = parse_verilog(text)
    if top not in modules:
        raise NetlistError(f"no module {top} in {written_path}")
    design = Design(modules, top)
    print(f"layout netlist: {len(design.leaf_pins)} cell pins in {written_path}, "
          f"{len(pin_net)} in the DEF")

    # Written netlist against the DEF
    missing, joined, split = differences(design, pin_net, port_net)
    for net, part_pins in sorted(split.items())[:20]:
        print(f"  DEF net {net} split: {' '.join(part_pins[0][:4])} apart from "
              f"{' '.join(part_pins[-1][:4])}")
    print(f"layout netlist: as written, {len(split)} DEF nets split and {len(joined)} joined")

    # Top module on the DEF nets
    local_nets, joined_nets, _ = layout_nets(design, pin_net, port_net)
    chosen, merged = unit_port_nets(design, local_nets, joined_nets)
    for kind, pin in missing[:20]:
        print(f"  pin in the {kind}: {pin[0]}/{pin[1]}")
    for label, nets in merged[:20]:
        print(f"  unit pin {label} reaches DEF nets {', '.join(nets)}")
    if missing or merged:
        print(f"layout netlist: units differ from the layout ({len(missing)} pins in one file, "
              f"{len(merged)} unit pins on several nets)")
        return 1
    top_text = write_top(design, pin_net, port_net, chosen)
    del design, local_nets, joined_nets, chosen

    # Rebuilt netlist against the DEF
    start, end = modules[top].start, modules[top].end
    modules[top] = parse_verilog(top_text)[top]
    missing, joined, split = differences(Design(modules, top), pin_net, port_net)
    if missing or joined or split:
        print(f"layout netlist: the rebuilt netlist differs from the DEF ({len(missing)} pins in "
              f"one file, {len(joined)} nets joined, {len(split)} split), not written")
        return 1
    with open(out_path, "w", encoding="utf-8") as handle:
        handle.write(text[:start] + top_text.rstrip("\n") + text[end:])
    print(f"layout netlist: top module rebuilt on the DEF nets, every pin matches, {out_path}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except NetlistError as error:
        print(f"layout netlist: {error}", file=sys.stderr)
        sys.exit(1)
