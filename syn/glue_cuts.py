#!/usr/bin/env python3
# =============================================================================
# glue_cuts.py : unit inputs without a pin in the layout, tied for the top
# =============================================================================
"""usage: glue_cuts.py REFERENCE BOXES CANDIDATE UNITS NET_DIR OUT_REFERENCE
                    OUT_CANDIDATE
"""

import re
import sys

NET = re.compile(r"^(\\\S+|[A-Za-z_][\w$]*)$")


class CutError(Exception):
    pass


def read(path):
    with open(path, encoding="utf-8") as handle:
        return handle.read()


def box_ports(text):
    """Ports of each box module: name -> {port: (direction, msb, lsb)}."""
    boxes = {}
    for match in re.finditer(r"^module\s+(\S+?)\s*\((.*?)^endmodule", text, re.S | re.M):
        ports = {}
        for decl in re.finditer(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;",
                                match.group(2), re.M):
            msb = int(decl.group(2)) if decl.group(2) else 0
            lsb = int(decl.group(3)) if decl.group(3) else 0
            ports[decl.group(4)] = (decl.group(1), msb, lsb)
        boxes[match.group(1)] = ports
    return boxes


def strip_escape(name):
    return name[1:] if name.startswith("\\") else name


def closing(text, opening):
    """Offset of the parenthesis that closes the one at opening."""
    depth = 0
    for position in range(opening, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position
    raise CutError(f"unbalanced parenthesis at offset {opening}")


def instances(text, modules):
    """(module, instance, start, end) of every instance of the given modules,
    with start the offset of its first connection."""
    found = []
    pattern = re.compile(r"^\s*(\S+)\s+(\\\S+|\w+)\s*\(", re.M)
    for match in pattern.finditer(text):
        if match.group(1) in modules:
            end = closing(text, match.end() - 1) + 1
            found.append((match.group(1), strip_escape(match.group(2)), match.end(), end))
    return found


def connections(body):
    """Named connections of an instance body: [(port, expr, start, end)] with
    start and end the offsets of expr in body."""
    result = []
    for match in re.finditer(r"\.(\w+)\s*\(", body):
        end = closing(body, match.end() - 1)
        result.append((match.group(1), body[match.end():end].strip(), match.end(), end))
    return result


def bit_at(msb, lsb, index):
    """Bit number of the index-th element of a connection, most significant first."""
    return msb - index if msb >= lsb else msb + index


def bits_of(expr, width):
    """Elements of a bit-blasted connection, most significant first."""
    if expr.startswith("{"):
        if not expr.endswith("}") or "{" in expr[1:]:
            raise CutError(f"connection {expr[:60]} is not a flat concatenation")
        elements = [element.strip() for element in expr[1:-1].split(",")]
    else:
        elements = [expr]
    if len(elements) != width:
        raise CutError(f"connection of {width} bits has {len(elements)} elements")
    return elements


def unit_body(net_text):
    """A unit's netlist module without its header and port declarations."""
    body = re.sub(r"^\s*(input|output|inout)\b[^;]*;", "", net_text, flags=re.M)
    return body.split(");", 1)[1] if ");" in body else body


def unit_reads(body, port, bit, width):
    """True when the unit's body names the bit."""
    if re.search(rf"(?<![\w\\]){re.escape(port)}\s*\[\s*{bit}\s*\]", body):
        return True
    whole = rf"(?<![\w\\]){re.escape(port)}(?!\s*\[)(?!\w)"
    if width > 1 and re.search(whole, body):
        return True
    if width == 1 and re.search(rf"(?<![\w\\]){re.escape(port)}(?!\w)", body):
        return True
    return False


def main(argv):
    if len(argv) != 8:
        print(__doc__.strip().splitlines()[-2], file=sys.stderr)
        return 2
    reference_path, boxes_path, candidate_path, units_path, net_dir, out_reference, out_candidate = argv[1:]
    boxes = box_ports(read(boxes_path))
    units = {}
    for line in read(units_path).splitlines():
        instance, ref_module, net_module = line.split()
        units[instance] = (ref_module, net_module)

    candidate = read(candidate_path)
    reference = read(reference_path)

    # A wire named once besides its declaration, at a unit input, has no driver
    uses = {}
    for match in re.finditer(r"\\\S+|(?<![\w$])[A-Za-z_][\w$]*", candidate):
        uses[match.group(0)] = uses.get(match.group(0), 0) + 1

    cuts = []
    edits = []
    bodies = {}
    for module, instance, start, end in instances(candidate, set(boxes)):
        body = candidate[start:end]
        for port, expr, expr_start, expr_end in connections(body):
            direction, msb, lsb = boxes[module][port]
            if direction != "input":
                continue
            width = abs(msb - lsb) + 1
            elements = bits_of(expr, width)
            changed = False
            for index, element in enumerate(elements):
                if not NET.match(element) or uses.get(element) != 2:
                    continue
                bit = bit_at(msb, lsb, index)
                net_module = units[instance][1]
                if net_module not in bodies:
                    bodies[net_module] = unit_body(read(f"{net_dir}/net.{net_module}.v"))
                if unit_reads(bodies[net_module], port, bit, width):
                    raise CutError(f"{instance}.{port}[{bit}] has no driver but the unit reads it")
                cuts.append((instance, port, bit, element))
                elements[index] = "1'b0"
                changed = True
            if changed:
                joined = "{" + ", ".join(elements) + "}" if width > 1 else elements[0]
                edits.append((start + expr_start, start + expr_end, joined))
    for first, last, text in sorted(edits, reverse=True):
        candidate = candidate[:first] + text + candidate[last:]

    # The reference takes the same ties, through a copy of each cut port
    by_port = {}
    for instance, port, bit, _ in cuts:
        by_port.setdefault((instance, port), set()).add(bit)
    edits = []
    done = set()
    for module, instance, start, end in instances(reference, set(boxes)):
        line_start = reference.rfind("\n", 0, start) + 1
        body = reference[start:end]
        for port, expr, expr_start, expr_end in connections(body):
            bits = by_port.get((instance, port))
            if not bits:
                continue
            direction, msb, lsb = boxes[module][port]
            width = abs(msb - lsb) + 1
            copy = "glue_cut_" + re.sub(r"\W", "_", f"{instance}_{port}")
            elements = []
            for index in range(width):
                bit = bit_at(msb, lsb, index)
                elements.append("1'b0" if bit in bits else f"{copy}[{width - 1 - index}]")
            declaration = f"  wire [{width - 1}:0] {copy};\n  assign {copy} = {expr};\n"
            edits.append((line_start, line_start, declaration))
            edits.append((start + expr_start, start + expr_end, "{" + ", ".join(elements) + "}"))
            done.add((instance, port))
    missing = set(by_port) - done
    if missing:
        raise CutError(f"reference has no connection for {sorted(missing)[0]}")
    for first, last, text in sorted(edits, key=lambda edit: (edit[0], edit[1]), reverse=True):
        reference = reference[:first] + text + reference[last:]

    with open(out_candidate, "w", encoding="utf-8") as handle:
        handle.write(candidate)
    with open(out_reference, "w", encoding="utf-8") as handle:
        handle.write(reference)
    for instance, port, bit, element in sorted(cuts):
        print(f"tied {instance}.{port}[{bit}] ({element})")
    print(f"unit input bits tied in both top netlists: {len(cuts)}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main(sys.argv))
    except (CutError, KeyError, OSError) as error:
        print(f"glue_cuts: {error}", file=sys.stderr)
        sys.exit(1)
