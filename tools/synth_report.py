#!/usr/bin/env python3
# =============================================================================
# synth_report.py : summary of gatesyn and laypnr timing reports
# =============================================================================
"""Usage: tools/synth_report.py RESULT_FOLDER TOP"""

import math
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"missing or empty report {path}")
    return path.read_text()


def need(pattern, text, what):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no {what}")
    return match


def figure(text, what):
    """A slack in ps, where an unconstrained timer gives 1e30 or more."""
    value = float(text)
    if not math.isfinite(value) or abs(value) >= 1e29:
        raise ReportError(f"no timed figure for {what} ({text})")
    return value


def paths(text, what):
    found = []
    for block in re.split(r"^Startpoint: ", text, flags=re.MULTILINE)[1:]:
        end = need(r"^Endpoint: (\S+)", block, f"end point of a {what} path").group(1)
        slack = need(r"^\s*(-?[\d.]+)\s+slack", block, f"slack of a {what} path").group(1)
        found.append((float(slack), block.split()[0], end))
    if not found:
        raise ReportError(f"no {what} paths")
    return found


def failing_ends(text):
    """Failing setup end points by unit and its first level, as in u_host/u_rd."""
    ends = {}
    for point, slack in re.findall(r"^(\S+) \(\S+\)\s+\S+\s+\S+\s+(-\S+) \(VIOLATED\)", text,
                                   re.MULTILINE):
        unit, _, inner = point.partition("/")
        unit = f"{unit}/{inner.split('.')[0]}" if "." in inner else (unit if inner else "(top)")
        unit = re.sub(r"\[\d+\]", "[*]", unit)
        count, worst = ends.get(unit, (0, 0.0))
        ends[unit] = (count + 1, min(worst, float(slack)))
    return ends


def units(text, top):
    """Logic area, flops and macros of each unit, times its instances."""
    modules = {}
    for name, block in re.findall(r"^=== (\S+) ===\n(.*?)(?=^=== |\Z)", text,
                                  re.MULTILINE | re.DOTALL):
        rows = re.findall(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", block, re.MULTILINE)
        cells = [(int(count), float(area), cell) for count, area, cell in rows if cell != "cells"]
        subs = re.findall(r"^\s+(\d+)\s+-\s+(\S+)$", block, re.MULTILINE)
        modules[name] = (cells, subs)
    if top not in modules:
        raise ReportError(f"no module {top} in the cell report")
    found = {}
    subs = [(int(count), sub) for count, sub in modules[top][1] if sub in modules]
    for count, name in [(1, top)] + subs:
        if name not in modules or (name != top and not modules[name][0]):
            raise ReportError(f"no cells of module {name}")
        cells = modules[name][0]
        unit = "(top glue)" if name == top else re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", name)
        totals = found.setdefault(unit, [0, 0.0, 0, 0])
        totals[0] += count
        totals[1] += count * sum(area for _, area, cell in cells if not cell.startswith("fake"))
        totals[2] += count * sum(n for n, _, cell in cells if cell.startswith(("DFF", "ASYNC_DFF")))
        totals[3] += count * sum(n for n, _, cell in cells if cell.startswith("fake"))
    return found


def main():
    if len(sys.argv) != 3:
        print(__doc__, file=sys.stderr)
        return 2
    out = Path(sys.argv[1])
    try:
        estimate = need(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area [\d.]+; "
                        r"the clock of (\d+) ps is (met with|missed by) (\d+) ps",
                        read(out / "synth.log"), "FLOW-040 summary")
        run = read(out / "run.txt")
        wall = need(r"^synth_wall_s (\d+)", run, "synthesis run time").group(1)
        peak = int(need(r"^synth_peak_kb (\d+)", run, "synthesis peak memory").group(1))
        sta_wall = need(r"^sta_wall_s (\d+)", run, "timing run time").group(1)
        slack = read(out / "sta_slack.txt")
        setup_wns, setup_tns, hold_wns = (
            figure(need(rf"^{key}\s+(\S+)$", slack, key).group(1), key)
            for key in ("setup_wns", "setup_tns", "hold_wns"))
        setup = paths(read(out / "sta_setup.txt"), "setup")
        ends = failing_ends((out / "sta_ends.txt").read_text())
        if setup_wns < 0 and not ends:
            raise ReportError("no failing end points read although the worst slack is negative")
        hold = paths(read(out / "sta_hold.txt"), "hold")
        modules = units(read(out / "cells.txt"), sys.argv[2])
    except (ReportError, ValueError, OSError) as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 1

    sign = -1 if estimate.group(4) == "missed by" else 1
    print(f"Synthesis: {int(estimate.group(1)):,} cells, {int(estimate.group(2)):,} registers, "
          f"{wall} s, peak {peak / 1048576:.1f} GiB; static timing {sta_wall} s")
    print(f"Clock {estimate.group(3)} ps. Synthesis estimate of the layout: slack "
          f"{sign * int(estimate.group(5))} ps")
    print(f"Static timing, slow corner, ideal clock: worst setup slack {setup_wns:.1f} ps, "
          f"total {setup_tns:.0f} ps, worst hold slack {hold_wns:.1f} ps")
    print("\nWorst setup paths")
    print(f"{'slack ps':>9}  {'start':<60}  end")
    for path_slack, start, end in setup[:10]:
        print(f"{path_slack:9.1f}  {start:<60}  {end}")
    print("\nFailing setup end points by unit")
    print(f"{'unit':<40} {'end points':>10} {'worst ps':>9}")
    for unit, (count, worst) in sorted(ends.items(), key=lambda item: item[1][1]):
        print(f"{unit:<40} {count:>10} {worst:>9.1f}")
    print("\nWorst hold path")
    print(f"{hold[0][0]:9.1f}  {hold[0][1]:<60}  {hold[0][2]}")
    print("\nArea (um2) and flops by unit")
    print(f"{'unit':<18} {'count':>5} {'logic area':>12} {'flops':>9} {'macros':>7}")
    for name in sorted(modules):
        count, area, flops, macros = modules[name]
        print(f"{name:<18} {count:>5} {area:>12.0f} {flops:>9,} {macros:>7}")

    # Hold is timed with an ideal clock before any hold repair, so it is shown
    # and left to the layout's own check
    checks = [
        ("worst setup slack >= 0 ps", setup_wns >= 0),
    ]
    print()
    for name, met in checks:
        print(f"{'met' if met else 'MISSED':7s} {name}")
    return 0 if all(met for _, met in checks) else 1


if __name__ == "__main__":
    sys.exit(main())
