#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures and targets from the flow's reports
# =============================================================================
"""Usage: syn/pnr_report.py WORK_DIR RUN_NAME"""

import glob
import json
import math
import os
import re
import sys


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        raise ReportError(f"missing or empty report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def need(pattern, text, what):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise ReportError(f"no {what}")
    return found


# -----------------------------------------------------------------------------
# Corner report
# -----------------------------------------------------------------------------

def figure(text, what):
    """A slack in ps, where an unconstrained timer gives 1e30 or more."""
    value = float(text)
    if not math.isfinite(value) or abs(value) >= 1e29:
        raise ReportError(f"no timed figure for {what} ({text})")
    return value


def corner_slacks(text):
    slacks = {}
    for line in need(r"^slack .*$", text, "slack lines"):
        match = re.fullmatch(r"slack (\w+)\s+(setup|hold)\s+ws\s+(\S+) tns\s+(\S+)", line)
        if not match:
            raise ReportError(f"unparsed line '{line}'")
        corner, kind, worst, total = match.groups()
        what = f"{kind} at {corner}"
        slacks[(corner, kind)] = (figure(worst, what), figure(total, what))
    return slacks


def every_net_routed(text):
    answer = need(r"^every net routed (yes|no)$", text, "routing state")
    return answer[-1] == "yes"


def worst_paths(text):
    """Slack, start and end point, and the clock network delays of each path
    section, which holds the worst path of one corner, check and kind."""
    paths = {}
    for head, body in re.findall(r"^path (\w+ \w+ \w+)\n(.*?)(?=^path |\Z)", text,
                                 re.MULTILINE | re.DOTALL):
        start = need(r"^Startpoint: (\S+)", body, f"start point of {head}")[0]
        end = need(r"^Endpoint: (\S+)", body, f"end point of {head}")[0]
        slack = float(need(r"^\s*(-?\d+\.\d+)\s+slack \(", body, f"slack of {head}")[0])
        clocks = re.findall(r"^\s*(-?\d+\.\d+)\s+\S+\s+clock network delay \((\w+)\)", body,
                            re.MULTILINE)
        paths[head] = (slack, start, end, clocks)
    return paths


# -----------------------------------------------------------------------------
# Logs and netlist
# -----------------------------------------------------------------------------

def route_drc(log_dir, report_dir):
    counts = need(r"Number of violations\s*=\s*(\d+)",
                  read(os.path.join(log_dir, "5_2_route.log")), "violation count of the router")
    # The router leaves its list empty when it ends without violations
    listed = 0
    drc_report = os.path.join(report_dir, "5_route_drc.rpt")
    if os.path.isfile(drc_report):
        with open(drc_report, encoding="utf-8", errors="replace") as handle:
            listed = handle.read().count("violation type:")
    return int(counts[-1]), listed


def run_costs(log_dir):
    wall, peak_kb, steps = 0.0, 0, 0
    for path in sorted(glob.glob(os.path.join(log_dir, "*.log"))):
        for hours, minutes, seconds, peak in re.findall(
                r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*?"
                r"Peak memory: (\d+)KB", read(path)):
            wall += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
            peak_kb = max(peak_kb, int(peak))
            steps += 1
    if steps == 0:
        raise ReportError(f"no step times in {log_dir}")
    return wall, peak_kb, steps


def cell_counts(netlist):
    """Cells, flops and macros of the netlist, summed over its module tree."""
    modules = {}
    for name, body in re.findall(r"^module (\S+)\s*\((.*?)^endmodule", read(netlist),
                                 re.MULTILINE | re.DOTALL):
        counts = [0, 0, 0, []]
        for master in re.findall(r"^\s+(\\?\S+)\s+\\?\S+\s+\(\.", body, re.MULTILINE):
            if master.endswith("_ASAP7_75t_R"):
                counts[0] += 1
                counts[1] += master.startswith(("DFF", "ASYNC_DFF"))
            elif master.startswith("fake"):
                counts[2] += 1
            else:
                counts[3].append(master)
        modules[name] = counts
    children = {child for counts in modules.values() for child in counts[3]}
    tops = [name for name in modules if name not in children]
    if len(tops) != 1:
        raise ReportError(f"no single top module in {netlist}")

    def total(name):
        if name not in modules:
            raise ReportError(f"module {name} of {netlist} is not defined")
        cells, flops, macros, subs = modules[name]
        for sub in subs:
            sub_cells, sub_flops, sub_macros = total(sub)
            cells, flops, macros = cells + sub_cells, flops + sub_flops, macros + sub_macros
        return cells, flops, macros

    cells, flops, macros = total(tops[0])
    if cells == 0:
        raise ReportError(f"no cells in {netlist}")
    return cells, flops, macros


def main():
    if len(sys.argv) != 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    work, run = sys.argv[1], sys.argv[2]
    report_dir = os.path.join(work, "reports", "asap7", run, "base")
    log_dir = os.path.join(work, "logs", "asap7", run, "base")
    result_dir = os.path.join(work, "results", "asap7", run, "base")

    corners = read(os.path.join(report_dir, "6_corners.rpt"))
    slacks = corner_slacks(corners)
    paths = worst_paths(corners)
    routed = every_net_routed(corners)
    metrics = json.loads(read(os.path.join(log_dir, "6_report.json")))
    drc, listed = route_drc(log_dir, report_dir)
    wall, peak_kb, steps = run_costs(log_dir)
    cells, flops, macros = cell_counts(os.path.join(result_dir, "6_final.v"))

    rows = []
    for corner in ("WC", "BC"):
        for kind in ("setup", "hold"):
            if (corner, kind) not in slacks:
                raise ReportError(f"no {kind} slack at {corner}")
            worst, total = slacks[(corner, kind)]
            rows.append((f"{kind} slack, {corner}", f"{worst:.1f} ps, TNS {total:.1f} ps"))
            for name in ("design", "input", "output"):
                head = f"{corner} {kind} {name}"
                if head not in paths:
                    raise ReportError(f"no path section '{head}'")
                slack, start, end, clocks = paths[head]
                if name == "design":
                    rows.append((f"  worst {kind} path", f"{start} -> {end}"))
                    continue
                # the far side launches an input and captures an output
                if len(clocks) != 2 or any(mode != "propagated" for _, mode in clocks):
                    raise ReportError(f"{head} path is not timed from the built tree")
                far = clocks[0 if name == "input" else 1][0]
                rows.append((f"  {name} ports", f"{slack:.1f} ps, far side's clock {far} ps"))
    try:
        rows += [
            ("routing DRC violations", f"{drc} ({listed} listed)"),
            ("every net routed", "yes" if routed else "no"),
            ("die and core area", f"{metrics['finish__design__die__area']:.0f} um2, "
             f"{metrics['finish__design__core__area']:.0f} um2"),
            ("utilization", f"{100 * metrics['finish__design__instance__utilization']:.1f}%"),
            ("pins over the slew limit", f"{metrics['finish__timing__drv__max_slew']}, worst "
             f"slack {100 * metrics['finish__timing__drv__max_slew_limit']:.1f}% of the limit"),
        ]
    except KeyError as error:
        raise ReportError(f"no metric {error} in 6_report.json") from error
    rows += [
        ("cells, flops, macros", f"{cells}, {flops}, {macros}"),
        ("flow run time", f"{wall / 60:.1f} min over {steps} steps"),
        ("flow peak memory", f"{peak_kb / 1048576:.1f} GiB"),
    ]
    for name, value in rows:
        print(f"{name:28s} {value}")

    checks = [(f"{kind} slack at {corner} >= 0 ps", slacks[(corner, kind)][0] >= 0)
              for corner in ("WC", "BC") for kind in ("setup", "hold")]
    checks += [
        ("no routing DRC violations", drc == 0 and listed == 0),
        ("every net routed", routed),
    ]
    for name, met in checks:
        print(f"{'met' if met else 'MISSED':7s} {name}")
    return 0 if all(met for _, met in checks) else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, ValueError) as error:
        print(f"pnr report: {error}", file=sys.stderr)
        sys.exit(1)
