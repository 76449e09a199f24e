#!/usr/bin/env python3
"""RTL mutant draw"""

import argparse
import os
import re
import subprocess
import sys
import tempfile

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "pool", "file", "line", "operator", "old", "new", "test"]
RANDOM_SOURCE = "doc/interface.rst"
DEFAULT_TEST = "random t2b8 dune"
RESET_TEST = "reset_traffic t1b4 kestrel"

# Units and their files
UNITS = {
    "pyr_iq": "iq",
    "pyr_sched": "sched",
    "pyr_sched_age": "sched",
    "pyr_sched_bcast": "sched",
    "pyr_sched_guard": "sched",
    "pyr_arb": "arb",
    "pyr_arb_read": "arb",
    "pyr_arb_write": "arb",
    "pyr_arb_fill": "arb",
    "pyr_repair": "repair",
    "pyr_prf": "prf",
    "pyr_bank_ram": "prf",
    "pyr_byp": "byp",
    "pyr_byp_port": "byp",
    "pyr_byp_fill": "byp",
    "pyr_byp_operand": "byp",
    "pyr_flush": "flush",
    "pyr_top": "top",
}

# Name parts that mark an assignment as control logic, matched as prefixes
CONTROL_STEMS = (
    "valid", "ready", "kill", "flush", "pass", "grant", "claim", "hold",
    "count", "state", "select", "request", "enable", "wake", "withdraw",
    "cancel", "miss", "guard", "active", "pend", "release", "free", "busy",
    "older", "oldest", "match", "last", "pause", "conflict", "live", "lost",
    "wait", "settled", "effective", "demand", "rival", "removed", "drain",
    "watch", "onehot", "keep",
)
CONTROL_WORDS = {"en", "sel", "req", "hit", "win"}

# Files left out of the draw: pyr_top holds wiring and elaboration checks only
EXCLUDED = {"rtl/pyr_top.v"}

KEYWORDS = {
    "always", "assign", "begin", "case", "casez", "default", "else", "end",
    "endcase", "endfunction", "endgenerate", "endmodule", "for", "function",
    "generate", "genvar", "if", "initial", "inout", "input", "integer",
    "localparam", "module", "negedge", "or", "output", "parameter", "posedge",
    "reg", "signed", "wire",
}

DECLARATIONS = {
    "input", "output", "inout", "wire", "reg", "integer", "genvar",
    "localparam", "parameter",
}

# Fault operators, tried in this order on the logic part of a line
OPERATORS = [
    ("&& to ||", r"&&", "||"),
    ("|| to &&", r"\|\|", "&&"),
    ("& to |", r"(?<![&~])&(?!&)", "|"),
    ("| to &", r"(?<![|~])\|(?!\|)", "&"),
    ("== to !=", r"(?<![=!<>])==(?!=)", "!="),
    ("!= to ==", r"!=(?!=)", "=="),
    ("< to <=", r"(?<!<)<(?![<=])", "<="),
    ("<= to <", r"(?<!<)<=", "<"),
    ("> to >=", r"(?<![>-])>(?![>=])", ">="),
    (">= to >", r"(?<!>)>=", ">"),
    ("+ 1 to - 1", r"\+(?= ?1(?![\d']))", "-"),
    ("- 1 to + 1", r"-(?= ?1(?![\d']))", "+"),
    ("~ removed", r"~(?![&|^])", ""),
    ("! removed", r"!(?!=)", ""),
    ("1'b1 to 1'b0", r"1'b1", "1'b0"),
    ("1'b0 to 1'b1", r"1'b0", "1'b1"),
    ("index + 1", r"\[([^\[\]:]+?)( \+:[^\[\]]*)?\]", None),
]


def git(*arguments):
    return subprocess.run(["git", *arguments], check=True, capture_output=True,
                          text=True).stdout


def strip_comments(text):
    """Blank out comments and keep every column in place"""
    out = []
    in_block = False
    for line in text.split("\n"):
        chars = list(line)
        i = 0
        while i < len(chars):
            if in_block:
                if line.startswith("*/", i):
                    chars[i] = chars[i + 1] = " "
                    in_block = False
                    i += 2
                    continue
                chars[i] = " "
            elif line.startswith("//", i):
                for j in range(i, len(chars)):
                    chars[j] = " "
                break
            elif line.startswith("/*", i):
                chars[i] = chars[i + 1] = " "
                in_block = True
                i += 2
                continue
            i += 1
        out.append("".join(chars))
    return out


def depth_change(text):
    return text.count("(") - text.count(")")


def closing_paren(text, start):
    """Column of the parenthesis that closes the one at start, or None"""
    depth = 0
    for i in range(start, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return None


def names_of(text):
    return re.findall(r"(?<![\w'$`])[A-Za-z_][\w$]*", text)


def has_signal(region, locals_):
    for match in re.finditer(r"(?<![\w'$`])([a-z_][\w$]*)(\s*\()?", region):
        name, call = match.group(1), match.group(2)
        if call or name in KEYWORDS or name in locals_:
            continue
        return True
    return False


def is_control(target):
    for name in names_of(target):
        for word in name.lower().split("_"):
            if word in CONTROL_WORDS or word.startswith(CONTROL_STEMS):
                return True
    return False


class Candidate:
    def __init__(self, path, number, text, start, end, pool, reset):
        self.path = path
        self.reset = reset
        self.number = number
        self.text = text
        self.start = start
        self.end = end
        self.pool = pool


def scan_file(path, text):
    """Logic lines of one file, with the columns that hold logic"""
    raw = text.split("\n")
    code = strip_comments(text)
    locals_ = set()
    for line in code:
        match = re.match(r"\s*(genvar|integer)\b(.*);", line)
        if match:
            for name in match.group(2).split(","):
                locals_.add(name.strip().split("=")[0].strip())

    found = []
    skip_depth = None
    statement = None
    blocks = 0
    reset_depth = None

    def add(index, start, end, pool, whole=False):
        region = code[index][start:end]
        context = code[index] if whole else region
        # Reset values of data registers are unspecified, so a change there is no fault
        if pool == "data" and reset_depth is not None:
            return
        if region.strip() and has_signal(context, locals_):
            found.append(Candidate(path, index + 1, raw[index], start, end, pool,
                                   reset_depth is not None))

    for index, line in enumerate(code):
        stripped = line.strip()
        if not stripped:
            continue
        indent = len(line) - len(line.lstrip())

        # Track begin and end, and the reset branch of a clocked block
        for token in re.findall(r"\b(begin|end)\b", line):
            if token == "begin":
                blocks += 1
            else:
                blocks -= 1
                if reset_depth is not None and blocks <= reset_depth:
                    reset_depth = None
        if re.search(r"\bif\s*\(\s*rst\s*\)\s*begin\b", line):
            reset_depth = blocks - 1

        # Finish a skipped construct
        if skip_depth is not None:
            skip_depth += depth_change(line)
            if skip_depth <= 0 and stripped.endswith(";"):
                skip_depth = None
            continue

        # Continue a statement
        if statement is not None:
            kind, pool, depth = statement
            add(index, indent, len(line), pool)
            depth += depth_change(line)
            if kind == "assign" and depth <= 0 and ";" in stripped:
                statement = None
            elif kind == "condition" and depth <= 0:
                statement = None
            else:
                statement = (kind, pool, depth)
            continue

        word = re.match(r"[`$]?\w+", stripped)
        word = word.group(0) if word else ""

        # Skip headers, declarations and instances
        if word == "module" or word in DECLARATIONS:
            if not (depth_change(line) <= 0 and stripped.endswith(";")):
                skip_depth = depth_change(line)
            continue
        if word in ("function", "for", "always", "generate", "endgenerate",
                    "begin", "end", "endcase", "endmodule", "endfunction",
                    "`include", "`define", "`ifdef", "`ifndef", "`else",
                    "`endif"):
            if word == "end" and re.search(r"\belse\s+if\b", stripped):
                pass
            else:
                continue
        if re.match(r"\w+\s*(#\s*\(|\w+\s*\()", stripped) and word not in KEYWORDS:
            if not (depth_change(line) <= 0 and stripped.endswith(";")):
                skip_depth = depth_change(line)
            continue

        # Conditions and case selectors
        condition = re.search(r"\b(if|case|casez)\s*\(", line)
        if condition and word in ("if", "else", "end", "case", "casez"):
            open_column = line.index("(", condition.start())
            close_column = closing_paren(line, open_column)
            if close_column is None:
                add(index, open_column, len(line), "control")
                statement = ("condition", "control", depth_change(line[open_column:]))
            else:
                add(index, open_column, close_column + 1, "control")
            continue

        # Assignments, with an optional case label in front
        body = line
        offset = 0
        label = re.match(r"\s*([\w']+(\s*,\s*[\w']+)*)\s*:(?!\s*begin)", line)
        if label and word not in ("assign",):
            offset = label.end()
            body = line[offset:]
        assignment = re.match(
            r"\s*(assign\s+)?(?P<lhs>[\w.$]+(\s*\[([^\[\]]|\[[^\[\]]*\])*\])*|\{[^}]*\})"
            r"\s*(<=|=)(?!=)",
            body)
        if assignment:
            pool = "control" if is_control(assignment.group("lhs")) else "data"
            start = offset + assignment.end()
            add(index, start, len(line), pool, whole=True)
            if ";" not in line[start:] or depth_change(line[start:]) > 0:
                statement = ("assign", pool, depth_change(line[start:]))
            continue

    return found


def in_range(text, column):
    """True inside a range such as [N-1:0], where a change alters a width"""
    depth = 0
    for i in range(column - 1, -1, -1):
        if text[i] == "]":
            depth += 1
        elif text[i] == "[":
            if depth == 0:
                close = text.find("]", column)
                inside = text[i + 1:close if close >= 0 else len(text)]
                return re.search(r"(?<![+-]):", inside) is not None
            depth -= 1
    return False


def in_replication_count(text, column):
    """True inside the count of a replication such as {(N - 1) {1'b0}}"""
    depth = 0
    for i in range(column - 1, -1, -1):
        if text[i] == ")":
            depth += 1
        elif text[i] == "(":
            if depth == 0:
                return text[:i].rstrip().endswith("{")
            depth -= 1
    return False


def applies(name, region, match):
    # Leave widths alone, so that a mutant still builds
    if name in ("+ 1 to - 1", "- 1 to + 1"):
        return not (in_replication_count(region, match.start())
                    or in_range(region, match.start()))

    # Shift only indices that depend on a variable
    if name == "index + 1":
        return re.search(r"[a-z]", match.group(1)) is not None
    return True


def mutate(candidate):
    """First operator of the list that applies, with the new line"""
    line = candidate.text
    region = line[candidate.start:candidate.end]
    for name, pattern, replacement in OPERATORS:
        match = next((found for found in re.finditer(pattern, region)
                      if applies(name, region, found)), None)
        if not match:
            continue
        if replacement is None:
            new_region = (region[:match.start()] + "[" + match.group(1) + " + 1'b1"
                          + (match.group(2) or "") + "]" + region[match.end():])
        else:
            new_region = region[:match.start()] + replacement + region[match.end():]
        new_line = line[:candidate.start] + new_region + line[candidate.end:]
        if new_line != line:
            return name, new_line
    return None


def read_table():
    """Rows of the table, with the removed ones kept as comments"""
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("# removed\t"):
                line = line[len("# removed\t"):]
            elif line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants")
    parser.add_argument("--rev", default="HEAD", help="commit to draw from")
    parser.add_argument("--count", type=int, default=15, help="lines per pool")
    parser.add_argument("--cap", type=int, default=5,
                        help="lines per unit and pool at most")
    parser.add_argument("--list", action="store_true",
                        help="print every candidate line and stop")
    parser.add_argument("--write", action="store_true",
                        help="append the draw to the table")
    options = parser.parse_args()

    os.chdir(git("rev-parse", "--show-toplevel").strip())
    commit = git("rev-parse", options.rev).strip()
    print(f"draw: commit {commit}")

    # Collect candidate lines
    files = sorted(path for path in git("ls-tree", "--name-only", commit, "rtl/").split()
                   if path.endswith(".v"))
    pools = {"control": [], "data": []}
    for path in files:
        if path in EXCLUDED:
            continue
        for candidate in scan_file(path, git("show", f"{commit}:{path}")):
            fault = mutate(candidate)
            if fault:
                pools[candidate.pool].append((candidate, fault))
    for pool, entries in pools.items():
        print(f"draw: {pool} pool has {len(entries)} lines")

    if options.list:
        for pool, entries in pools.items():
            for candidate, (name, _) in entries:
                print(f"{pool}\t{candidate.path}:{candidate.number}\t{name}\t"
                      f"{candidate.text.strip()}")
        return 0

    # Lines already in the table are not drawn again
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)

    # Shuffle each pool with a fixed random source from the same commit
    with tempfile.NamedTemporaryFile("w", delete=False) as source:
        source.write(git("show", f"{commit}:{RANDOM_SOURCE}"))
    drawn = []
    try:
        for pool in ("control", "data"):
            entries = pools[pool]
            keys = "".join(f"{index}\n" for index in range(len(entries)))
            order = subprocess.run(["shuf", f"--random-source={source.name}"], input=keys,
                                   check=True, capture_output=True, text=True).stdout.split()
            per_unit = {}
            chosen = 0
            for key in order:
                candidate, (name, new_line) = entries[int(key)]
                unit = UNITS.get(os.path.basename(candidate.path)[:-2], "other")
                if (candidate.path, candidate.text.strip()) in taken:
                    continue
                if per_unit.get(unit, 0) >= options.cap:
                    continue
                per_unit[unit] = per_unit.get(unit, 0) + 1
                drawn.append({
                    "id": f"m{next_id:02d}",
                    "pool": pool,
                    "file": candidate.path,
                    "line": str(candidate.number),
                    "operator": name,
                    "old": candidate.text.strip(),
                    "new": new_line.strip(),
                    "test": RESET_TEST if candidate.reset else DEFAULT_TEST,
                })
                next_id += 1
                chosen += 1
                if chosen == options.count:
                    break
            if chosen < options.count:
                print(f"draw: only {chosen} lines left in the {pool} pool")
    finally:
        os.unlink(source.name)

    # Print the draw
    for row in drawn:
        print(f"{row['id']} {row['pool']:7} {row['file']}:{row['line']} ({row['operator']})")
        print(f"    old: {row['old']}")
        print(f"    new: {row['new']}")

    # Append it to the table
    if options.write:
        new_file = not os.path.exists(TABLE)
        with open(TABLE, "a") as handle:
            if new_file:
                handle.write("# Deliberate test bugs, applied only to copies of rtl/ "
                             "by dv/mutants/run.sh\n")
            handle.write(f"# draw of commit {commit}\n")
            if new_file:
                handle.write("\t".join(COLUMNS) + "\n")
            for row in drawn:
                handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
        print(f"draw: {len(drawn)} rows added to {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
