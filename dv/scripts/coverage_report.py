#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : coverage figures of a merged Verilator data file
# =============================================================================

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


# -----------------------------------------------------------------------------
# Input
# -----------------------------------------------------------------------------


def read_points(path):
    points = []
    for line in open(path, encoding="utf-8", errors="replace"):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def read_exclusions(path):
    rules = []
    for line in open(path, encoding="utf-8"):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        pattern, kind, rest = line.split(None, 2)
        names = set()
        if kind == "function":
            names_text, rest = rest.split(None, 1)
            names = set(names_text.split(","))
        elif kind not in ("file", "synthesis-off"):
            sys.exit(f"coverage: unknown exclusion kind {kind}")
        rules.append((pattern, kind, names, rest))
    return rules


# Lines between `ifndef SYNTHESIS and its `else or `endif
def synthesis_off_lines(path):
    lines = set()
    stack = []
    for number, text in enumerate(open(path, encoding="utf-8", errors="replace"), 1):
        word = text.strip().split()
        head = word[0] if word else ""
        if head in ("`ifdef", "`ifndef"):
            stack.append(head == "`ifndef" and len(word) > 1 and word[1] == "SYNTHESIS")
        elif head in ("`else", "`elsif") and stack:
            stack[-1] = False
        elif head == "`endif" and stack:
            stack.pop()
        elif any(stack):
            lines.add(number)
    return lines


# Lines of the named functions
def function_lines(path, names):
    lines = set()
    inside = False
    for number, text in enumerate(open(path, encoding="utf-8", errors="replace"), 1):
        match = re.search(r"\bfunction\b.*?(\w+)\s*\(", text)
        if match and match.group(1) in names:
            inside = True
        if inside:
            lines.add(number)
        if re.search(r"\bendfunction\b", text):
            inside = False
    return lines


# Cover point labels of the testbench's cover module
def cover_labels(path):
    text = open(path, encoding="utf-8").read()
    return re.findall(r"\b(c_\w+)\s*:\s*cover\s+property", text)


# Names in the first column of the known-issues list
def known_names(path):
    names = set()
    for line in open(path, encoding="utf-8"):
        words = line.split("#", 1)[0].split()
        if words:
            names.add(words[0])
    return names


def span(point):
    lines = set()
    for part in point.get("S", point["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--known", type=int, default=0)
    parser.add_argument("--covers", required=True)
    parser.add_argument("--known-list", required=True)
    args = parser.parse_args()

    rules = read_exclusions(args.exclude)
    points = read_points(args.dat)
    skipped = defaultdict(int)
    off_cache = {}

    # Points of one source position are merged over instances
    line_count = defaultdict(lambda: defaultdict(int))
    branch_count = defaultdict(dict)
    covers = {}
    for point in points:
        path = os.path.normpath(point["f"])
        if point["t"] == "user":
            name = point["h"].replace("__DOT__", ".").replace("__BRA__", "[").replace("__KET__", "]")
            covers[name] = covers.get(name, 0) + point["count"]
            continue
        if not path.startswith("rtl/"):
            continue
        excluded = None
        for pattern, kind, names, reason in rules:
            if not fnmatch.fnmatch(path, pattern):
                continue
            if kind == "file":
                excluded = reason
            else:
                key = (path, kind, frozenset(names))
                if key not in off_cache:
                    if kind == "function":
                        off_cache[key] = function_lines(path, names)
                    else:
                        off_cache[key] = synthesis_off_lines(path)
                if int(point["l"]) in off_cache[key]:
                    excluded = reason
            if excluded:
                break
        if excluded:
            skipped[excluded] += 1
            continue
        for number in span(point):
            line_count[path][number] = max(line_count[path][number], point["count"])
        if point["t"] == "branch" or point.get("o") in BRANCH_KINDS:
            key = (int(point["l"]), point["n"], point.get("o", ""))
            branch_count[path][key] = branch_count[path].get(key, 0) + point["count"]

    # Per file and per folder
    folders = defaultdict(lambda: [0, 0, 0, 0])
    files = {}
    for path in sorted(set(line_count) | set(branch_count)):
        lines = line_count[path]
        branches = branch_count[path]
        figures = [
            sum(1 for c in lines.values() if c),
            len(lines),
            sum(1 for c in branches.values() if c),
            len(branches),
        ]
        files[path] = figures
        parts = path.split("/")
        for folder in ("/".join(parts[:2]) if len(parts) > 2 else "rtl", "total"):
            for index in range(4):
                folders[folder][index] += figures[index]

    # lcov data
    with open(os.path.join(args.out, "coverage.info"), "w") as info:
        info.write("TN:verilator\n")
        for path in files:
            info.write(f"SF:{os.path.abspath(path)}\n")
            for number in sorted(line_count[path]):
                info.write(f"DA:{number},{line_count[path][number]}\n")
            for index, (key, count) in enumerate(sorted(branch_count[path].items())):
                info.write(f"BRDA:{key[0]},0,{index},{count}\n")
            hit_lines, all_lines, hit_branches, all_branches = files[path]
            info.write(f"LF:{all_lines}\nLH:{hit_lines}\nBRF:{all_branches}\nBRH:{hit_branches}\n")
            info.write("end_of_record\n")

    # Summary
    report = []
    report.append(f"{'folder':<24} {'lines':>18} {'branches':>18}")
    for folder in sorted(folders, key=lambda f: (f == "total", f)):
        hit_lines, all_lines, hit_branches, all_branches = folders[folder]
        report.append(
            f"{folder:<24} {hit_lines:>6}/{all_lines:<6} {percent(hit_lines, all_lines):5.1f}%"
            f" {hit_branches:>6}/{all_branches:<6} {percent(hit_branches, all_branches):5.1f}%"
        )
    report.append("")
    report.append("excluded points by reason")
    for reason, count in sorted(skipped.items()):
        report.append(f"  {count:6}  {reason}")
    report.append("")
    report.append("cover points of the test plan")
    known = known_names(args.known_list)
    labels = cover_labels(args.covers)
    missed_points = []
    for label in labels:
        counts = [count for name, count in covers.items() if name.split(".")[-1] == label]
        if not counts:
            state = "ABSENT"
        elif sum(counts):
            state = "hit"
        else:
            state = "MISS"
        if state != "hit":
            missed_points.append(label)
        note = " (known issue)" if state != "hit" and label in known else ""
        report.append(f"  {state:<6}  {sum(counts):8}  {label}{note}")
    hit_count = len(labels) - len(missed_points)
    report.append(f"  {hit_count} of {len(labels)} cover points hit")
    print("\n".join(report))

    detail = ["", "files", f"{'file':<40} {'lines':>8} {'branches':>9}"]
    for path, (hit_lines, all_lines, hit_branches, all_branches) in files.items():
        detail.append(
            f"{path:<40} {percent(hit_lines, all_lines):7.1f}% {percent(hit_branches, all_branches):8.1f}%"
        )
    detail += ["", "lines never run"]
    for path in files:
        missed = sorted(n for n, c in line_count[path].items() if not c)
        if missed:
            detail.append(f"  {path}: {' '.join(map(str, missed))}")
    with open(os.path.join(args.out, "summary.txt"), "w") as summary:
        summary.write("\n".join(report + detail) + "\n")

    # Verdict
    total = folders["total"]
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"\ncoverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, target {args.target:.0f}%")
    if total[1] == 0:
        print("coverage: no RTL line was measured")
        return 1
    if not labels:
        print(f"coverage: no cover point found in {args.covers}")
        return 1
    unexplained = [label for label in missed_points if label not in known]
    if unexplained:
        print(f"coverage: cover points missed and not in the known issues: {' '.join(unexplained)}")
        return 1
    if line_pct >= args.target and branch_pct >= args.target:
        print("coverage passed")
        return 0
    if args.known:
        print("coverage below target (known issue)")
        return 0
    print("coverage below target")
    return 1


if __name__ == "__main__":
    sys.exit(main())
