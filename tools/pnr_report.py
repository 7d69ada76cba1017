#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures and targets from the flow's reports
# =============================================================================
"""Usage: tools/pnr_report.py WORK_DIR RUN_NAME"""

import glob
import os
import re
import sys

TARGET_SLACK_PS = 0.0


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def sections(text):
    found = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"^== (.+)$", line)
        if match:
            name = match.group(1).strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    return found


def end_slacks(lines):
    """Slack column of report_checks -format end rows."""
    slacks = []
    for line in lines:
        match = re.match(r"^\s*\S+.*\s(-?\d+\.\d+)\s+\((MET|VIOLATED)\)\s*$", line)
        if match:
            slacks.append(float(match.group(1)))
    return slacks


def path_points(lines):
    """Start and end points of the path with the least slack among the
    groups of a report_checks -format full section."""
    paths = []
    start = end = None
    for line in lines:
        match = re.match(r"^Startpoint:\s+(\S+)", line)
        if match:
            start, end = match.group(1), None
        match = re.match(r"^Endpoint:\s+(\S+)", line)
        if match:
            end = match.group(1)
        match = re.match(r"^\s*(-?\d+\.\d+)\s+slack\s+\((MET|VIOLATED)\)", line)
        if match and start is not None:
            paths.append((float(match.group(1)), start, end))
            start = end = None
    if not paths:
        return None, None
    _, start, end = min(paths)
    return start, end


def corner_figures(found, corner):
    figures = {}
    for kind in ("setup worst", "setup violators", "hold worst"):
        key = f"{corner} {kind}"
        if key not in found:
            raise ReportError(f"corner {corner}: no section '{kind}'")
    setup = end_slacks(found[f"{corner} setup worst"])
    hold = end_slacks(found[f"{corner} hold worst"])
    if not setup or not hold:
        raise ReportError(f"corner {corner}: no slack row in the worst-path sections")
    violators = end_slacks(found[f"{corner} setup violators"])
    figures["setup_ws"] = min(setup)
    figures["setup_tns"] = sum(s for s in violators if s < 0)
    figures["setup_violators"] = sum(1 for s in violators if s < 0)
    figures["hold_ws"] = min(hold)
    figures["setup_path"] = path_points(found.get(f"{corner} setup path", []))
    figures["hold_path"] = path_points(found.get(f"{corner} hold path", []))
    return figures


def path_slack_and_clocks(lines):
    """Slack and propagated clock delays, in order, of one full path."""
    slack = None
    clocks = []
    for line in lines:
        match = re.match(r"^\s*(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+clock network delay \((\w+)\)", line)
        if match:
            clocks.append((float(match.group(1)), match.group(3)))
        match = re.match(r"^\s*(-?\d+\.\d+)\s+slack\s+\((MET|VIOLATED)\)", line)
        if match and slack is None:
            slack = float(match.group(1))
    return slack, clocks


def port_figures(found, corner):
    """Worst port paths of a corner and the far side's clock, which the
    constraints take from the tree at the port's reference flop."""
    figures = {}
    for direction in ("input", "output"):
        for kind in ("setup", "hold"):
            key = f"{corner} {direction} {kind} path"
            if key not in found:
                raise ReportError(f"corner {corner}: no section '{direction} {kind} path'")
            slack, clocks = path_slack_and_clocks(found[key])
            if slack is None or len(clocks) != 2:
                raise ReportError(f"corner {corner}: {direction} {kind} path not read")
            if any(mode != "propagated" for _, mode in clocks):
                raise ReportError(f"corner {corner}: {direction} {kind} path has an ideal clock")
            figures[f"{direction}_{kind}"] = slack
            # the far side is the launch of an input and the capture of an output
            figures[f"{direction}_{kind}_far"] = clocks[0 if direction == "input" else 1][0]
    return figures


def route_drc(log_dir, report_dir):
    log = read(os.path.join(log_dir, "5_2_route.log"))
    counts = re.findall(r"Number of violations\s*=\s*(\d+)", log)
    if not counts:
        raise ReportError("no violation count in 5_2_route.log")
    listed = read(os.path.join(report_dir, "5_route_drc.rpt")).count("violation type:")
    return int(counts[-1]), listed


def run_costs(log_dir):
    wall = 0.0
    peak_kb = 0
    steps = 0
    for path in sorted(glob.glob(os.path.join(log_dir, "*.log"))):
        with open(path, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
        for match in re.finditer(
                r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*?"
                r"Peak memory: (\d+)KB", text):
            hours, minutes, seconds, peak = match.groups()
            wall += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
            peak_kb = max(peak_kb, int(peak))
            steps += 1
    if steps == 0:
        raise ReportError(f"no step times in {log_dir}")
    return wall, peak_kb, steps


def main():
    if len(sys.argv) != 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    work, run = sys.argv[1], sys.argv[2]
    report_dir = os.path.join(work, "reports", "asap7", run, "base")
    log_dir = os.path.join(work, "logs", "asap7", run, "base")

    found = sections(read(os.path.join(report_dir, "6_corners.rpt")))
    wc = corner_figures(found, "WC")
    bc = corner_figures(found, "BC")
    ports = {corner: port_figures(found, corner) for corner in ("WC", "BC")}
    floor = {}
    for line in found.get("floorplan", []):
        match = re.match(r"^(\w+)\s+(-?\d+(?:\.\d+)?)$", line.strip())
        if match:
            floor[match.group(1)] = float(match.group(2))
    for key in ("die_area_um2", "core_area_um2", "utilization_pct", "std_cells", "flops",
                "macros"):
        if key not in floor:
            raise ReportError(f"no line {key} in the floorplan section")
    drc, drc_listed = route_drc(log_dir, report_dir)
    wall, peak_kb, steps = run_costs(log_dir)

    # Figures
    rows = [
        ("setup worst slack, WC", f"{wc['setup_ws']:.1f} ps"),
        ("setup total negative slack, WC", f"{wc['setup_tns']:.1f} ps"
         f" ({wc['setup_violators']} endpoints)"),
        ("setup worst path, WC", "{} -> {}".format(*wc["setup_path"])),
        ("hold worst slack, BC", f"{bc['hold_ws']:.1f} ps"),
        ("hold worst path, BC", "{} -> {}".format(*bc["hold_path"])),
        ("setup worst slack, BC", f"{bc['setup_ws']:.1f} ps"),
        ("hold worst slack, WC", f"{wc['hold_ws']:.1f} ps"),
    ]
    for corner in ("WC", "BC"):
        for direction in ("input", "output"):
            figures = ports[corner]
            rows.append((f"{direction} ports, {corner}",
                         f"setup {figures[direction + '_setup']:.1f} ps, hold "
                         f"{figures[direction + '_hold']:.1f} ps, far clock "
                         f"{figures[direction + '_setup_far']:.1f} / "
                         f"{figures[direction + '_hold_far']:.1f} ps"))
    rows += [
        ("routing DRC violations", f"{drc} ({drc_listed} listed)"),
        ("die area", f"{floor['die_area_um2']:.1f} um2"),
        ("core area", f"{floor['core_area_um2']:.1f} um2"),
        ("utilization", f"{floor['utilization_pct']:.1f}%"),
        ("standard cells", f"{int(floor['std_cells'])}"),
        ("flops", f"{int(floor['flops'])}"),
        ("macros", f"{int(floor['macros'])}"),
        ("flow run time", f"{wall / 60:.1f} min over {steps} steps"),
        ("flow peak memory", f"{peak_kb / 1048576:.2f} GiB"),
    ]
    for name, value in rows:
        print(f"{name:34s} {value}")

    # Targets
    checks = [
        ("setup slack at WC >= 0 ps", wc["setup_ws"] >= TARGET_SLACK_PS),
        ("hold slack at BC >= 0 ps", bc["hold_ws"] >= TARGET_SLACK_PS),
        ("no routing DRC violations", drc == 0 and drc_listed == 0),
    ]
    for name, met in checks:
        print(f"{'met' if met else 'MISSED':7s} {name}")
    return 0 if all(met for _, met in checks) else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"pnr report: {error}", file=sys.stderr)
        sys.exit(1)
