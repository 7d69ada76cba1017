#!/usr/bin/env python3
# =============================================================================
# synth_report.py : summary of gatesyn and laypnr timing reports
# =============================================================================

"""Prints slack, worst paths, and area and flops by unit from one result folder.

Exits 1 when a report is missing or a line it needs does not parse.
"""

import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def need(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"missing or empty report: {path}")
    return path.read_text()


def need_match(pattern, text, what):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no {what} found")
    return match


# -----------------------------------------------------------------------------
# Cells by module, rolled up over the kept hierarchy
# -----------------------------------------------------------------------------

def read_cells(text):
    modules = {}
    whole = None
    for block in re.split(r"^=== ", text, flags=re.MULTILINE)[1:]:
        name = block.split(" ===", 1)[0].strip()
        if name == "design hierarchy":
            whole = need_match(r"^\s+\d+\s+([\d.]+) cells$", block, "area of the whole design")
            whole = float(whole.group(1))
            continue
        cells = {}
        subs = {}
        in_subs = False
        for line in block.splitlines()[1:]:
            if re.match(r"^\s+\d+\s+-\s+submodules$", line):
                in_subs = True
                continue
            sub = re.match(r"^\s+(\d+)\s+-\s+(\S+)$", line)
            if in_subs and sub:
                subs[sub.group(2)] = subs.get(sub.group(2), 0) + int(sub.group(1))
                continue
            in_subs = False
            cell = re.match(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", line)
            if cell and cell.group(3) != "cells":
                cells[cell.group(3)] = (int(cell.group(1)), float(cell.group(2)))
        modules[name] = (cells, subs)
    used = {sub for _, subs in modules.values() for sub in subs}
    tops = [name for name in modules if name not in used]
    if len(tops) != 1 or whole is None:
        raise ReportError("cell report has no single top module and design total")
    memo = {}
    logic, macro, _, _ = totals(modules, tops[0], memo)
    if abs(logic + macro - whole) > 0.001 * whole:
        raise ReportError(f"module areas add up to {logic + macro:.0f}, the design to {whole:.0f}")
    return modules, tops[0]


def is_flop(cell):
    return cell.startswith(("DFF", "ASYNC_DFF"))


def is_macro(cell):
    return cell.startswith("fake")


def totals(modules, name, memo):
    if name in memo:
        return memo[name]
    if name not in modules:
        raise ReportError(f"cell report lacks module {name}")
    cells, subs = modules[name]
    logic = sum(area for cell, (_, area) in cells.items() if not is_macro(cell))
    macro = sum(area for cell, (_, area) in cells.items() if is_macro(cell))
    flops = sum(count for cell, (count, _) in cells.items() if is_flop(cell))
    macros = sum(count for cell, (count, _) in cells.items() if is_macro(cell))
    for sub, count in subs.items():
        sub_logic, sub_macro, sub_flops, sub_macros = totals(modules, sub, memo)
        logic += count * sub_logic
        macro += count * sub_macro
        flops += count * sub_flops
        macros += count * sub_macros
    memo[name] = (logic, macro, flops, macros)
    return memo[name]


def unit_name(module):
    return re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", module)


# -----------------------------------------------------------------------------
# Paths of the timing reports
# -----------------------------------------------------------------------------

def read_paths(text, what):
    paths = []
    for block in re.split(r"^Startpoint: ", text, flags=re.MULTILINE)[1:]:
        start = block.split()[0]
        end = need_match(r"^Endpoint: (\S+)", block, f"endpoint in a {what} path").group(1)
        slack = need_match(r"^\s*(-?[\d.]+)\s+slack", block, f"slack in a {what} path")
        paths.append((float(slack.group(1)), start, end))
    if not paths:
        raise ReportError(f"no {what} paths found")
    return paths


def read_ends(text, setup_wns):
    """Failing setup endpoints by unit and its first level, as in u_host/u_rd."""
    ends = {}
    for line in text.splitlines():
        match = re.match(r"^(\S+) \(\S+\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \(VIOLATED\)", line)
        if not match:
            continue
        if "/" in match.group(1):
            unit, inner = match.group(1).split("/", 1)
            unit = unit + "/" + inner.split(".", 1)[0] if "." in inner else unit
        else:
            unit = "(top)"
        unit = re.sub(r"\[\d+\]", "[*]", unit)
        count, worst = ends.get(unit, (0, 0.0))
        ends[unit] = (count + 1, min(worst, float(match.group(4))))
    if setup_wns < 0 and not ends:
        raise ReportError("no failing endpoints parsed although the worst slack is negative")
    return ends


def main():
    if len(sys.argv) != 2:
        print("usage: synth_report.py RESULT_FOLDER", file=sys.stderr)
        return 2
    out = Path(sys.argv[1])
    try:
        log = need(out / "synth.log")
        estimate = need_match(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                              r"the clock of (\d+) ps is (met with|missed by) (\d+) ps", log,
                              "synthesis summary (FLOW-040)")
        run = need(out / "run.txt")
        wall = need_match(r"^synth_wall_s (\d+)", run, "synthesis run time")
        memory = need_match(r"^synth_peak_kb (\d+)", run, "synthesis peak memory")
        sta_wall = need_match(r"^sta_wall_s (\d+)", run, "timing run time")
        slack = need(out / "sta_slack.txt")
        setup_wns = float(need_match(r"^setup_wns (\S+)", slack, "setup slack").group(1))
        hold_wns = float(need_match(r"^hold_wns (\S+)", slack, "hold slack").group(1))
        setup_tns = float(need_match(r"^setup_tns (\S+)", slack, "total negative slack").group(1))
        setup_paths = read_paths(need(out / "sta_setup.txt"), "setup")
        ends = read_ends(need(out / "sta_ends.txt"), setup_wns)
        hold_paths = read_paths(need(out / "sta_hold.txt"), "hold")
        modules, top = read_cells(need(out / "cells.txt"))
        memo = {}
        top_logic, top_macro, top_flops, top_macros = totals(modules, top, memo)
    except (ReportError, ValueError) as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 1

    sign = -1 if estimate.group(5) == "missed by" else 1
    print(f"Synthesis: {int(estimate.group(1)):,} cells, {int(estimate.group(2)):,} registers, "
          f"{wall.group(1)} s, peak {int(memory.group(1)) / 1024 / 1024:.1f} GiB; "
          f"static timing {sta_wall.group(1)} s")
    print(f"Clock {estimate.group(4)} ps. Synthesis estimate of the layout: slack "
          f"{sign * int(estimate.group(6))} ps")
    print(f"Static timing, slow corner, ideal clock: worst setup slack {setup_wns:.1f} ps, "
          f"total {setup_tns:.0f} ps, worst hold slack {hold_wns:.1f} ps")
    print()
    print("Worst setup paths")
    print(f"{'slack ps':>9}  {'start':<60}  end")
    for path_slack, start, end in setup_paths[:10]:
        print(f"{path_slack:9.1f}  {start:<60}  {end}")
    print()
    print("Failing setup endpoints by unit")
    print(f"{'unit':<40} {'endpoints':>9} {'worst ps':>9}")
    for unit, (count, worst) in sorted(ends.items(), key=lambda item: item[1][1]):
        print(f"{unit:<40} {count:>9} {worst:>9.1f}")
    print()
    print("Worst hold path")
    path_slack, start, end = hold_paths[0]
    print(f"{path_slack:9.1f}  {start:<60}  {end}")
    print()

    units = {}
    cells, subs = modules[top]
    for sub, count in subs.items():
        logic, macro, flops, macros = totals(modules, sub, memo)
        entry = units.setdefault(unit_name(sub), [0, 0.0, 0.0, 0, 0])
        entry[0] += count
        entry[1] += count * logic
        entry[2] += count * macro
        entry[3] += count * flops
        entry[4] += count * macros
    own = totals({top: (cells, {})}, top, {})
    units["(top glue)"] = [1, own[0], own[1], own[2], own[3]]

    print("Area and flops by unit (area in um2)")
    print(f"{'unit':<18} {'count':>5} {'logic area':>12} {'macro area':>12} {'flops':>9} {'macros':>7}")
    for name in sorted(units):
        count, logic, macro, flops, macros = units[name]
        print(f"{name:<18} {count:>5} {logic:>12.0f} {macro:>12.0f} {flops:>9,} {macros:>7}")
    print(f"{'total':<18} {'':>5} {top_logic:>12.0f} {top_macro:>12.0f} {top_flops:>9,} {top_macros:>7}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
