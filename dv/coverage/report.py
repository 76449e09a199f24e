#!/usr/bin/env python3
# Coverage report

import argparse
import os
import re
import shutil
import subprocess
import sys

LINE_LIMIT = 90.0
BRANCH_LIMIT = 90.0
COVER_FILE = "dv/coverage/pyr_cover.sv"


def fail(message):
    print(f"coverage: error: {message}")
    sys.exit(1)


# Read the exclusions, one per line: file, text of the excluded lines, reason
def read_exclusions(path):
    exclusions = []
    if not os.path.isfile(path):
        fail(f"{path} missing")
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 3 or not all(field.strip() for field in fields):
                fail(f"{path}:{number}: expected file, text and reason separated by tabs")
            exclusions.append((fields[0].strip(), fields[1].strip(), fields[2].strip(), number))
    return exclusions


# Find the source lines each exclusion names. Text of the form "first ...
# last" names every line from one containing first to the next containing last.
def excluded_lines(exclusions, path):
    lines = {}
    for source, text, reason, number in exclusions:
        if not os.path.isfile(source):
            fail(f"{path}:{number}: {source} does not exist")
        with open(source) as handle:
            content = handle.read().split("\n")
        first, _, last = text.partition(" ... ")
        found = []
        index = 0
        while index < len(content):
            if first in content[index]:
                end = index
                if last:
                    while end < len(content) and last not in content[end]:
                        end += 1
                    if end == len(content):
                        fail(f"{path}:{number}: no line of {source} after '{first}' contains '{last}'")
                found.extend(range(index + 1, end + 2))
                index = end
            index += 1
        if not found:
            fail(f"{path}:{number}: no line of {source} contains '{first}'")
        for line_number in found:
            lines[(source, line_number)] = reason
    return lines


# Read the RTL files of the block from its file list
def list_files(path):
    if not os.path.isfile(path):
        fail(f"file list {path} missing")
    files = []
    with open(path) as handle:
        for raw in handle:
            entry = raw.strip()
            if entry and not entry.startswith(("+", "-", "#", "//")):
                if not os.path.isfile(entry):
                    fail(f"{path} names {entry}, which does not exist")
                files.append(entry)
    if not files:
        fail(f"{path} names no file")

    # Add the files they include, whose functions carry points too
    for source in list(files):
        with open(source) as handle:
            for name in re.findall(r'^\s*`include\s+"([^"]+)"', handle.read(), re.M):
                included = os.path.join(os.path.dirname(source), name)
                if not os.path.isfile(included):
                    fail(f"{source} includes {name}, which is not in {os.path.dirname(source)}")
                if included not in files:
                    files.append(included)
    return files


# Name the modules defined in the block's files
def rtl_modules(files):
    names = set()
    for source in files:
        with open(source) as handle:
            names.update(re.findall(r"^\s*module\s+(\w+)", handle.read(), re.M))
    return names


# List the block's files that hold an always block, each of which must carry
# points in an instrumented build
def procedural_files(files):
    found = []
    for source in files:
        with open(source) as handle:
            if re.search(r"^\s*always", handle.read(), re.M):
                found.append(source)
    return found


# Read the records of a coverage data file as key dictionaries with counts
def read_data(path):
    records = []
    with open(path, encoding="latin-1") as handle:
        for raw in handle:
            if raw.startswith("#") or not raw.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)\s*$", raw)
            items = match.group(1).split("\x01")[1:] if match else []
            if not items or not all("\x02" in item for item in items):
                fail(f"{path}: unparsed line '{raw.strip()}'")
            keys = dict(item.split("\x02", 1) for item in items)
            records.append((keys, int(match.group(2))))
    return records


# Sum the line and branch points of the RTL over every parameter set. Points
# of a file included into a checker or the cover module are left out.
def rtl_points(records, files):
    modules = rtl_modules(files)
    lines = {}
    branches = {}
    for keys, count in records:
        kind = keys.get("t")
        if kind not in ("line", "branch") or keys.get("f", "") not in files:
            continue
        module = keys.get("page", "").split("/", 1)[-1].split("__", 1)[0]
        if module not in modules:
            continue
        source = keys["f"]
        if kind == "branch":
            key = (source, int(keys["l"]), keys.get("n", ""), keys.get("o", ""))
            branches[key] = branches.get(key, 0) + count
            continue
        for span in keys.get("S", keys["l"]).split(","):
            first, _, last = span.partition("-")
            for number in range(int(first), int(last or first) + 1):
                lines[(source, number)] = lines.get((source, number), 0) + count
    return lines, branches


# Sum the cover points of the cover module over every parameter set
def cover_points(records, cover_file):
    points = {}
    for keys, count in records:
        if keys.get("t") not in ("user", "covergroup") or keys.get("f") != cover_file:
            continue
        name = keys["o"] if keys["t"] == "user" else keys["h"]
        points[name] = points.get(name, 0) + count
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merge coverage data and check the limits")
    parser.add_argument("--out", required=True, help="folder for the merged data and report")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.tsv")
    parser.add_argument("--files", default="rtl/pyr.f", help="file list of the block's RTL")
    parser.add_argument("--cover", default=COVER_FILE, help="cover module of the block")
    parser.add_argument("--builds", default="",
                        help="builds that must each have data, named in the data file names")
    parser.add_argument("data", nargs="*", help="coverage data files of the test runs")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    if not args.data:
        fail("no coverage data file given")
    if not os.path.isfile(args.cover):
        fail(f"cover module {args.cover} missing")
    for path in args.data:
        if not os.path.isfile(path) or os.path.getsize(path) == 0:
            fail(f"coverage data {path} missing or empty")

    # Check every data file line by line, because verilator_coverage passes
    # some malformed lines on into the merged file
    for path in args.data:
        read_data(path)
    if not shutil.which("verilator_coverage"):
        fail("verilator_coverage not found on PATH")

    # Count the data files of each build
    runs = {}
    for build in args.builds.split():
        runs[build] = [path for path in args.data if f"_{build}_" in os.path.basename(path)]
        if not runs[build]:
            fail(f"no coverage data of build {build}")

    # Merge the runs and write the lcov file
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    print(f"coverage: merging {len(args.data)} data files")
    for command in (["verilator_coverage", "--write", merged] + args.data,
                    ["verilator_coverage", "--write-info", info, merged]):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            fail(f"{command[0]} {command[1]} exited with {result.returncode}")

    exclusions = read_exclusions(args.exclusions)
    excluded = excluded_lines(exclusions, args.exclusions)
    records = read_data(merged)
    files = list_files(args.files)
    lines, branches = rtl_points(records, files)
    if not lines:
        fail(f"{merged} holds no line of rtl/")
    covered_files = {source for source, _ in lines} | {key[0] for key in branches}
    for source in procedural_files(files):
        if source not in covered_files:
            fail(f"{source} holds an always block but no coverage point, so it was not instrumented")

    # Count lines and branches per file, leaving out the exclusions
    report = []
    totals = {"line": [0, 0], "branch": [0, 0]}
    applied = {"line": 0, "branch": 0}
    per_file = {}
    missed = []
    points = [("line", source, number, count) for (source, number), count in lines.items()]
    points += [("branch", key[0], key[1], count) for key, count in branches.items()]
    for kind, source, number, count in points:
        if (source, number) in excluded:
            applied[kind] += 1
            continue
        entry = per_file.setdefault(source, {"line": [0, 0], "branch": [0, 0]})
        entry[kind][1] += 1
        totals[kind][1] += 1
        if count > 0:
            entry[kind][0] += 1
            totals[kind][0] += 1
        else:
            missed.append((source, number, kind))

    report.append("Line and branch coverage of rtl/")
    for build, paths in runs.items():
        report.append(f"build {build}: {len(paths)} runs")
    report.append(f"files with points: {len(per_file)}, source lines with a line point:"
                  f" {totals['line'][1]}, branch points: {totals['branch'][1]}")
    silent = []
    for source in files:
        if source not in per_file:
            silent.append(source)
    if silent:
        report.append(f"files of rtl/ without a counted point: {' '.join(silent)}")
    report.append(f"{'file':32} {'lines':>15} {'branches':>15}")
    for source in sorted(per_file):
        entry = per_file[source]
        report.append(
            f"{source:32} {entry['line'][0]:>6}/{entry['line'][1]:<6}"
            f"{percent(*entry['line']):5.1f}% {entry['branch'][0]:>6}/{entry['branch'][1]:<6}"
            f"{percent(*entry['branch']):5.1f}%")
    line_percent = percent(*totals["line"])
    branch_percent = percent(*totals["branch"])
    report.append(f"lines    {totals['line'][0]}/{totals['line'][1]} {line_percent:.1f}%"
                  f" (limit {LINE_LIMIT:.0f}%, {applied['line']} excluded)")
    report.append(f"branches {totals['branch'][0]}/{totals['branch'][1]} {branch_percent:.1f}%"
                  f" (limit {BRANCH_LIMIT:.0f}%, {applied['branch']} excluded)")

    # List the exclusions and the points missed
    report.append("")
    report.append(f"Exclusions ({len(exclusions)}, from {args.exclusions})")
    for source, text, reason, _ in exclusions:
        report.append(f"  {source}: '{text}': {reason}")
    report.append("")
    report.append(f"Missed lines and branches ({len(missed)})")
    for source, number, kind in sorted(set(missed)):
        report.append(f"  {source}:{number} {kind}")

    # List the cover points
    covers = cover_points(records, args.cover)
    report.append("")
    report.append(f"Cover points ({len(covers)}, from {args.cover})")
    never = []
    for name in sorted(covers):
        count = covers[name]
        report.append(f"  {count:>10}  {name}")
        if count == 0:
            never.append(name)

    text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")

    # Judge the run
    errors = []
    if line_percent < LINE_LIMIT:
        errors.append(f"line coverage {line_percent:.1f}% is below {LINE_LIMIT:.0f}%")
    if branch_percent < BRANCH_LIMIT:
        errors.append(f"branch coverage {branch_percent:.1f}% is below {BRANCH_LIMIT:.0f}%")
    if not covers:
        errors.append(f"no cover point of {args.cover} in the data")
    for name in never:
        errors.append(f"cover point {name} never hit")
    for error in errors:
        print(f"coverage: error: {error}")
    status = "FAIL" if errors else "PASS"
    print(f"coverage: {status} lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"{len(covers) - len(never)} of {len(covers)} cover points hit")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
