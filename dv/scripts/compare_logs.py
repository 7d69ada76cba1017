#!/usr/bin/env python3
# =============================================================================
# compare_logs.py : netlist test logs against their RTL logs
# =============================================================================
"""Usage: dv/scripts/compare_logs.py [--netlist RE] [--rtl RE] [--both RE]
                                     NETLIST_DIR RTL_DIR NAME...

Compares NETLIST_DIR/NAME.log with RTL_DIR/NAME.log line by line for every
NAME, after dropping the lines that match a --netlist pattern from the
netlist log, a --rtl pattern from the RTL log and a --both pattern from
either. Prints the first differing line of each pair that differs. Exits 1
when a pair differs, or a log is missing or has no line left to compare.
"""

import argparse
import re
import sys


def read_log(path, patterns):
    try:
        with open(path, errors="replace") as log:
            lines = log.read().splitlines()
    except OSError as error:
        return None, str(error)
    kept = [(number, line) for number, line in enumerate(lines, 1)
            if not any(p.search(line) for p in patterns)]
    return kept, len(lines) - len(kept)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", action="append", default=[])
    parser.add_argument("--rtl", action="append", default=[])
    parser.add_argument("--both", action="append", default=[])
    parser.add_argument("netlist_dir")
    parser.add_argument("rtl_dir")
    parser.add_argument("names", nargs="+")
    args = parser.parse_args()

    both = [re.compile(p) for p in args.both]
    netlist_patterns = both + [re.compile(p) for p in args.netlist]
    rtl_patterns = both + [re.compile(p) for p in args.rtl]

    failed = 0
    for name in args.names:
        netlist_path = f"{args.netlist_dir}/{name}.log"
        rtl_path = f"{args.rtl_dir}/{name}.log"
        netlist, netlist_dropped = read_log(netlist_path, netlist_patterns)
        rtl, rtl_dropped = read_log(rtl_path, rtl_patterns)

        # Missing or empty logs
        if netlist is None or rtl is None:
            for log, why in ((netlist, netlist_dropped), (rtl, rtl_dropped)):
                if log is None:
                    print(f"{name:32s} FAIL  no log ({why})")
            failed += 1
            continue
        if not netlist or not rtl:
            print(f"{name:32s} FAIL  no line to compare in "
                  f"{netlist_path if not netlist else rtl_path}")
            failed += 1
            continue

        # First difference
        for index in range(max(len(netlist), len(rtl))):
            netlist_line = netlist[index] if index < len(netlist) else None
            rtl_line = rtl[index] if index < len(rtl) else None
            if netlist_line is None or rtl_line is None or netlist_line[1] != rtl_line[1]:
                break
        else:
            print(f"{name:32s} same  {len(netlist)} lines "
                  f"({netlist_dropped} netlist, {rtl_dropped} RTL lines dropped)")
            continue

        print(f"{name:32s} DIFFERS")
        for kind, path, line in (("netlist", netlist_path, netlist_line),
                                 ("RTL", rtl_path, rtl_line)):
            if line is None:
                print(f"    {kind:7s} {path}: ends after {index} compared lines")
            else:
                print(f"    {kind:7s} {path}:{line[0]}: {line[1]}")
        failed += 1

    print(f"{len(args.names) - failed} logs match, {failed} differ or are missing")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
