#!/usr/bin/env python3
"""Synthesis and timing summary"""

import argparse
import re
import sys


class ReportError(Exception):
    pass


def check_slack(value, period, what, path):
    """Reject a slack too large to be real.

    A slack printed from an unconstrained or misread path comes out near
    infinity or in the wrong unit, so anything past ten clock periods is
    taken as a misread line.
    """
    if abs(value) > 10 * period:
        raise ReportError(f"{path}: {what} {value} ps is more than ten clock periods")
    return value


def read_lines(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error.strerror}")


def parse_hierarchy(lines, top, path):
    """Return (cells, name, depth) rows of the design hierarchy section.

    Yosys lists each module's own cells there, indented after the area
    column by two spaces a level, with the units of the top at the top's
    own indent. The top row holds the total.
    """
    try:
        start = lines.index("=== design hierarchy ===")
    except ValueError:
        return None
    rows = []
    row_pattern = re.compile(r"^ +(\d+) +\S+ ( *)(\S+)$")
    for line in lines[start + 1:]:
        if not line.strip():
            if rows:
                break
            continue
        if line.lstrip().startswith(("+", "|")):
            continue
        match = row_pattern.match(line)
        if not match or len(match.group(2)) % 2:
            raise ReportError(f"{path}: cannot parse hierarchy line '{line}'")
        depth = len(match.group(2)) // 2 + (1 if rows else 0)
        rows.append((int(match.group(1)), match.group(3), depth))
    if not rows or rows[0][1] != top or rows[0][2] != 0:
        raise ReportError(f"{path}: hierarchy does not start with {top}")
    return rows


def unit_totals(rows, path):
    """Return (instance, module, cells with submodules, depth) per unit."""
    units = []
    for index, (own, name, depth) in enumerate(rows[1:], start=1):
        total = own
        for below, _, below_depth in rows[index + 1:]:
            if below_depth <= depth:
                break
            total += below
        module, _, instance = name.partition("$")
        units.append((instance.partition(".")[2] or module, module, total, depth))
    top_own = rows[0][0] - sum(own for own, _, _ in rows[1:])
    if top_own < 0:
        raise ReportError(f"{path}: unit cells add up to more than the total")
    return units, top_own


def parse_module_cells(lines, top, path):
    """Return the cell count of a module without submodules."""
    header = f"=== {top} ==="
    if header not in lines:
        raise ReportError(f"{path}: no section for {top}")
    cells_pattern = re.compile(r"^ +(\d+) +\S+ +cells$")
    for line in lines[lines.index(header) + 1:]:
        if line.startswith("==="):
            break
        match = cells_pattern.match(line)
        if match:
            return int(match.group(1))
    raise ReportError(f"{path}: no cell count for {top}")


def parse_timing(path, period):
    lines = read_lines(path)
    result = {"budgets": [], "paths": []}
    number = r"(-?\d+\.\d+)"
    patterns = {
        "units": re.compile(r"^units time (\S+)$"),
        "default": re.compile(r"^budget default (\d\.\d+)$"),
        "budget": re.compile(r"^budget (in|out) (\S+) (\d\.\d+)$"),
        "wns": re.compile(rf"^wns {number}$"),
        "tns": re.compile(rf"^tns {number}$"),
        "path": re.compile(rf"^path {number} (\S+) (\S+)$"),
        "end": re.compile(r"^end of report$"),
    }
    for line in lines:
        for key, pattern in patterns.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}: cannot parse line '{line}'")
        if key == "budget":
            result["budgets"].append(match.groups())
        elif key == "path":
            slack, start, end = match.groups()
            result["paths"].append((float(slack), start, end))
        elif key in ("wns", "tns"):
            result[key] = float(match.group(1))
        else:
            result[key] = match.group(1) if match.groups() else True

    # Check every section
    for key, name in (("units", "time unit"), ("wns", "worst slack"),
                      ("tns", "total negative slack"), ("end", "end line")):
        if key not in result:
            raise ReportError(f"{path}: no {name}")
    if result["units"] != "ps":
        raise ReportError(f"{path}: time unit is {result['units']}, not ps")
    if not result["paths"]:
        raise ReportError(f"{path}: no timing paths")
    if len(result["paths"]) > 10:
        raise ReportError(f"{path}: more than ten paths")
    check_slack(result["wns"], period, "worst slack", path)
    for slack, _, end in result["paths"]:
        check_slack(slack, period, f"slack at {end}", path)
    if abs(result["paths"][0][0] - result["wns"]) > 0.15:
        raise ReportError(f"{path}: worst path slack {result['paths'][0][0]} "
                          f"differs from worst slack {result['wns']}")
    if result["tns"] > 0 or (result["wns"] < 0 and result["tns"] > result["wns"] + 0.15):
        raise ReportError(f"{path}: total negative slack {result['tns']} does not "
                          f"agree with worst slack {result['wns']}")
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--stat", required=True, help="synth_stat.txt of the flow")
    parser.add_argument("--timing", required=True, help="report of report_timing.tcl")
    parser.add_argument("--period", type=float, required=True, help="clock period in ps")
    parser.add_argument("--hierarchy", action="store_true",
                        help="list the cell count of every unit")
    args = parser.parse_args()

    try:
        stat = read_lines(args.stat)
        rows = parse_hierarchy(stat, args.top, args.stat)
        if args.hierarchy and rows is None:
            raise ReportError(f"{args.stat}: no design hierarchy section")
        cells = rows[0][0] if rows else parse_module_cells(stat, args.top, args.stat)
        if rows:
            units, top_own = unit_totals(rows, args.stat)
        timing = parse_timing(args.timing, args.period)
    except ReportError as error:
        print(f"synth: error: {error}", file=sys.stderr)
        return 1

    top = args.top
    print(f"synth {top}: cells {cells:,}")
    if args.hierarchy:
        print(f"synth {top}: cells per unit, submodules included")
        for instance, module, total, depth in units:
            print(f"  {total:>10,}  {'  ' * (depth - 1)}{instance} ({module})")
        print(f"  {top_own:>10,}  {top} own logic, with any unit the flow flattened")
    print(f"synth {top}: worst setup slack {timing['wns']:.1f} ps "
          f"against {args.period:.0f} ps at the slow corner")
    print(f"synth {top}: total negative slack {timing['tns']:.1f} ps")
    if "default" in timing:
        default = timing["default"]
        crossing = sorted({(port, fraction) for _, port, fraction in timing["budgets"]
                           if fraction != default})
        listed = ", ".join(f"{port} {fraction}" for port, fraction in crossing)
        print(f"synth {top}: unit ports arrive at {default} of the period, "
              f"except {listed or 'none'}")
    print(f"synth {top}: {len(timing['paths'])} worst paths")
    print(f"  {'slack (ps)':>10}  startpoint -> endpoint")
    for slack, start, end in timing["paths"]:
        print(f"  {slack:>10.1f}  {start} -> {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
