#!/usr/bin/env python3
"""Layout summary"""

import argparse
import re
import sys

from synth_summary import ReportError, check_slack, parse_hierarchy, parse_module_cells, read_lines


def parse_layout(path, corners, period):
    number = r"(-?\d+\.\d+)"
    patterns = {
        "units": re.compile(r"^units time (\S+)$"),
        "cells": re.compile(r"^cells (\d+) physical (\d+)$"),
        "area": re.compile(rf"^area {number} core {number}$"),
        "unrouted": re.compile(r"^unrouted (\d+)$"),
        "corner": re.compile(rf"^corner (\S+) setup {number} hold {number} tns {number}$"),
        "end": re.compile(r"^end of report$"),
    }
    result = {"corner": {}}
    for line in read_lines(path):
        for key, pattern in patterns.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}: cannot parse line '{line}'")
        if key == "corner":
            name, setup, hold, tns = match.groups()
            setup = check_slack(float(setup), period, f"corner {name} setup slack", path)
            hold = check_slack(float(hold), period, f"corner {name} hold slack", path)
            tns = float(tns)
            if tns > 0 or tns > min(setup, 0.0) + 0.15 or (setup >= 0 and tns < -0.15):
                raise ReportError(f"{path}: corner {name} setup TNS {tns} does not agree "
                                  f"with its worst slack {setup}")
            result["corner"][name] = (setup, hold, tns)
        else:
            result[key] = match.groups()
    for key in ("units", "cells", "area", "unrouted", "end"):
        if key not in result:
            raise ReportError(f"{path}: no {key} line")
    if result["units"][0] != "ps":
        raise ReportError(f"{path}: time unit is {result['units'][0]}, not ps")
    for corner in corners:
        if corner not in result["corner"]:
            raise ReportError(f"{path}: no slack for corner {corner}")
    return result


def count_drc(report_path, log_path):
    """Count the violations left by detailed routing.

    The report lists one violation per "violation type" line and is empty
    when none is left. The route log states the count after every iteration,
    and its last count must agree.
    """
    listed = sum(1 for line in read_lines(report_path) if line.startswith("violation type"))
    counts = [int(match.group(1)) for line in read_lines(log_path)
              for match in [re.search(r"Number of violations = (\d+)", line)] if match]
    if not counts:
        raise ReportError(f"{log_path}: no violation count")
    if counts[-1] != listed:
        raise ReportError(f"{report_path} lists {listed} violations, "
                          f"{log_path} ends at {counts[-1]}")
    return listed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="pyr_top")
    parser.add_argument("--stat", required=True, help="synth_stat.txt of the flow")
    parser.add_argument("--layout", required=True, help="report of pnr_report.tcl")
    parser.add_argument("--drc", required=True, help="5_route_drc.rpt of the flow")
    parser.add_argument("--route-log", required=True, help="5_2_route.log of the flow")
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--period", type=float, required=True, help="clock period in ps")
    args = parser.parse_args()

    try:
        stat = read_lines(args.stat)
        rows = parse_hierarchy(stat, args.top, args.stat)
        synth_cells = rows[0][0] if rows else parse_module_cells(stat, args.top, args.stat)
        layout = parse_layout(args.layout, args.corners, args.period)
        drc = count_drc(args.drc, args.route_log)
    except ReportError as error:
        print(f"pnr: error: {error}", file=sys.stderr)
        return 1

    logic, physical = (int(value) for value in layout["cells"])
    area, core = (float(value) for value in layout["area"])
    if logic == 0 or not 0 < area < core:
        print(f"pnr: error: {args.layout}: {logic} cells of {area} um2 in a core of "
              f"{core} um2", file=sys.stderr)
        return 1
    print(f"pnr: cells {synth_cells:,} after synthesis, {logic:,} after routing "
          f"(and {physical:,} fill and tap cells)")
    print(f"pnr: cell area {area:,.1f} um2 in a core of {core:,.1f} um2 "
          f"({100 * area / core:.1f}% utilization)")
    for corner in args.corners:
        setup, hold, tns = layout["corner"][corner]
        print(f"pnr: corner {corner}: worst setup slack {setup:.1f} ps, "
              f"worst hold slack {hold:.1f} ps, setup TNS {tns:.1f} ps")
    unrouted = int(layout["unrouted"][0])
    print(f"pnr: DRC violations after detailed routing {drc}")
    print(f"pnr: unrouted nets {unrouted}")

    # Check the layout targets
    missed = []
    if drc:
        missed.append(f"{drc} DRC violations")
    if unrouted:
        missed.append(f"{unrouted} unrouted nets")
    for corner in args.corners:
        setup, hold, _ = layout["corner"][corner]
        if setup < 0:
            missed.append(f"negative setup slack at {corner}")
        if hold < 0:
            missed.append(f"negative hold slack at {corner}")
    if missed:
        print(f"pnr: error: the layout misses its targets: {', '.join(missed)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
