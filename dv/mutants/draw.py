#!/usr/bin/env python3
"""RTL mutant draw"""

import argparse
import collections
import os
import re
import subprocess
import tempfile

TABLE = "dv/mutants/mutants.tsv"
PER_POOL, PER_UNIT = 15, 5

# Words of an assigned name that put its line in the control pool, as prefixes
CONTROL_STEMS = tuple("valid ready kill flush pass grant claim hold count state select request "
                      "enable wake withdraw cancel miss guard active pend release free busy older "
                      "oldest match last pause conflict live lost wait settled effective demand "
                      "rival removed drain watch onehot keep".split())
CONTROL_WORDS = {"en", "sel", "req", "hit", "win"}
BLOCKS = ("regfile", "rename")

# Test filled in by the draw, by block and for a reset value
DEFAULT_TEST = {"regfile": {False: "random t2b8 dune", True: "reset_traffic t1b4 kestrel"},
                "rename": {False: "random ren_t1w2 bluebell", True: "random ren_t1w2 bluebell"}}
KEYWORDS = {"assign", "begin", "case", "casez", "default", "else", "end", "if"}
NAME = r"(?<![\w'$`])([A-Za-z_][\w$]*)(\s*\()?"

# Fault operators, the first that applies wins
OPERATORS = [
    ("&& to ||", r"&&", "||"), ("|| to &&", r"\|\|", "&&"),
    ("& to |", r"(?<![&~])&(?!&)", "|"), ("| to &", r"(?<![|~])\|(?!\|)", "&"),
    ("== to !=", r"(?<![=!<>])==(?!=)", "!="), ("!= to ==", r"!=(?!=)", "=="),
    ("< to <=", r"(?<!<)<(?![<=])", "<="), ("<= to <", r"(?<!<)<=", "<"),
    ("> to >=", r"(?<![>-])>(?![>=])", ">="), (">= to >", r"(?<!>)>=", ">"),
    ("+ 1 to - 1", r"\+(?= ?1(?![\d']))", "-"), ("- 1 to + 1", r"-(?= ?1(?![\d']))", "+"),
    ("~ removed", r"~(?![&|^])", ""), ("! removed", r"!(?!=)", ""),
    ("1'b1 to 1'b0", r"1'b1", "1'b0"), ("1'b0 to 1'b1", r"1'b0", "1'b1"),
    ("index + 1", r"\[([^\[\]:]+?)( \+:[^\[\]]*)?\]", None)]


def git(*arguments):
    return subprocess.run(["git", *arguments], check=True, capture_output=True,
                          text=True).stdout


def depth(text):
    return text.count("(") - text.count(")")


def scan(text):
    """Yield number, line, logic columns, pool and reset flag of every logic line"""
    blank = lambda match: re.sub(r"[^\n]", " ", match.group(0))
    code = [re.sub(r"//.*", blank, line)
            for line in re.sub(r"/\*.*?\*/", blank, text, flags=re.S).split("\n")]
    locals_ = {name.split("=")[0].strip() for line in code
               for match in [re.match(r"\s*(genvar|integer)\b(.*);", line)] if match
               for name in match.group(2).split(",")}
    statement = reset = None
    blocks = 0
    for index, line in enumerate(code):
        stripped, found = line.strip(), None

        # Follow the reset branch of a clocked block
        for token in re.findall(r"\b(begin|end)\b", line):
            blocks += 1 if token == "begin" else -1
            if token == "end" and reset is not None and blocks <= reset:
                reset = None
        if re.search(r"\bif\s*\(\s*rst\s*\)\s*begin\b", line):
            reset = blocks - 1

        # Take the rest of a statement, a condition or an assignment after an optional label
        word = (re.match(r"[`$]?\w+", stripped) or [""])[0]
        condition = re.search(r"\b(if|case|casez)\s*\(", line)
        label = re.match(r"\s*([\w']+(\s*,\s*[\w']+)*)\s*:(?!\s*begin)", line)
        offset = label.end() if label and word != "assign" else 0
        assignment = re.match(r"\s*(assign\s+)?(?P<lhs>[\w.$]+(\s*\[([^\[\]]|\[[^\[\]]*\])*\])*"
                              r"|\{[^}]*\})\s*(<=|=)(?!=)", line[offset:])
        if statement and stripped:
            kind, pool, level = statement
            found = (len(line) - len(line.lstrip()), len(line), pool, False)
            level += depth(line)
            done = level <= 0 and (kind == "condition" or ";" in stripped)
            statement = None if done else (kind, pool, level)
        elif condition and word in ("if", "else", "end", "case", "casez"):
            start = line.index("(", condition.start())
            ends = [i + 1 for i in range(start, len(line)) if depth(line[start:i + 1]) == 0]
            found = (start, ends[0] if ends else len(line), "control", False)
            statement = None if ends else ("condition", "control", depth(line[start:]))
        elif assignment:
            words = [part.lower() for name, _ in re.findall(NAME, assignment["lhs"])
                     for part in name.split("_")]
            control = any(part in CONTROL_WORDS or part.startswith(CONTROL_STEMS) for part in words)
            start = offset + assignment.end()
            found = (start, len(line), "control" if control else "data", True)
            if ";" not in line[start:] or depth(line[start:]) > 0:
                statement = ("assign", found[2], depth(line[start:]))

        # Keep lines that read a signal, and leave out reset values of data
        if found:
            start, end, pool, whole = found
            names = re.findall(NAME, line if whole else line[start:end])
            if (pool == "control" or reset is None) and line[start:end].strip() and any(
                    name[0].islower() or name[0] == "_" for name, call in names
                    if not call and name not in KEYWORDS | locals_):
                yield index + 1, text.split("\n")[index], start, end, pool, reset is not None


def opening(text, column, left, right):
    level = 0
    for i in range(column - 1, -1, -1):
        level += (text[i] == right) - (text[i] == left)
        if level < 0:
            return i
    return None


def mutate(line, start, end):
    """First operator that applies, at its first place in the logic columns"""
    region = line[start:end]
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, region):
            # Leave widths and replication counts alone, so that the mutant builds
            if name in ("+ 1 to - 1", "- 1 to + 1"):
                paren = opening(region, match.start(), "(", ")")
                square = opening(region, match.start(), "[", "]")
                close = region.find("]", match.start())
                if (paren is not None and region[:paren].rstrip().endswith("{")) or (
                        square is not None and re.search(
                            r"(?<![+-]):", region[square + 1:close if close >= 0 else None])):
                    continue

            # Shift only indices that depend on a variable
            if name == "index + 1":
                if not re.search(r"[a-z]", match.group(1)):
                    continue
                replacement = f"[{match.group(1)} + 1'b1{match.group(2) or ''}]"
            new = line[:start] + region[:match.start()] + replacement + region[match.end():]
            if new + line[end:] != line:
                return name, (new + line[end:]).strip()
            break
    return None


def unit_of(path):
    words = os.path.basename(path)[:-2].split("_")
    return words[2] if words[1] == "ren" else words[1].replace("bank", "prf")


def block_files(commit, block):
    """RTL files of a block at a commit, without the top of the block"""
    if block == "rename":
        listed = git("show", f"{commit}:rtl/pyr_rename.f").split()
        return [path for path in listed if path.endswith(".v") and path != "rtl/pyr_rename.v"]
    return [path for path in sorted(git("ls-tree", "--name-only", commit, "rtl/").split())
            if path.endswith(".v") and path != "rtl/pyr_top.v"
            and not os.path.basename(path).startswith("pyr_ren")]


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants")
    parser.add_argument("--rev", default="HEAD", help="commit to draw from")
    parser.add_argument("--list", action="store_true", help="print every candidate line")
    parser.add_argument("--write", action="store_true", help="append the draw to the table")
    parser.add_argument("--block", choices=BLOCKS, default="regfile",
                        help="register file (default) or rename engine")
    options = parser.parse_args()
    os.chdir(git("rev-parse", "--show-toplevel").strip())
    commit = git("rev-parse", options.rev).strip()

    # Collect the candidates of each pool
    pools = {"control": [], "data": []}
    for path in block_files(commit, options.block):
        for number, line, start, end, pool, in_reset in scan(git("show", f"{commit}:{path}")):
            fault = mutate(line, start, end)
            if fault:
                pools[pool].append((path, str(number), *fault, line.strip(), in_reset))
                if options.list:
                    print(f"{pool}\t{path}:{number}\t{fault[0]}\t{line.strip()}")
    print(f"draw: {options.block} block, commit {commit}, "
          + ", ".join(f"{len(v)} {k} lines" for k, v in pools.items()))
    if options.list:
        return

    # Leave out lines already in the table, removed ones included, and count the live rows
    table = [line.rstrip("\n") for line in open(TABLE)]
    rows = [line.removeprefix("# removed\t").split("\t") for line in table
            if line.startswith(("m", "# removed\tm"))]
    live = [row for row in (line.split("\t") for line in table if line.startswith("m"))
            if (os.path.basename(row[2]).startswith("pyr_ren")) == (options.block == "rename")]
    taken = {(row[2], row[5]) for row in rows}
    next_id = 1 + max((int(row[0][1:]) for row in rows), default=0)
    drawn = []

    # Shuffle each pool with shuf, reading its random bytes from the commit
    with tempfile.NamedTemporaryFile("w") as source:
        source.write(git("show", f"{commit}:doc/interface.rst"))
        source.flush()
        for pool, entries in pools.items():
            keys = "".join(f"{i}\n" for i in range(len(entries)))
            order = subprocess.run(["shuf", f"--random-source={source.name}"], input=keys,
                                   check=True, capture_output=True, text=True).stdout.split()
            per_unit = collections.Counter(unit_of(row[2]) for row in live if row[1] == pool)
            for path, number, operator, new, old, in_reset in (entries[int(k)] for k in order):
                if (path, old) in taken or per_unit[unit_of(path)] == PER_UNIT \
                        or per_unit.total() == PER_POOL:
                    continue
                per_unit[unit_of(path)] += 1
                test = DEFAULT_TEST[options.block][in_reset]
                drawn.append([f"m{next_id + len(drawn):02d}", pool, path, number, operator, old,
                              new, test])
                print("\t".join(drawn[-1]))
            if per_unit.total() < PER_POOL:
                print(f"draw: only {per_unit.total()} live rows in the {pool} pool")

    # Append the draw under the commit it came from
    if options.write:
        with open(TABLE, "a") as table:
            table.write(f"# draw of commit {commit}\n")
            table.writelines("\t".join(row) + "\n" for row in drawn)
        print(f"draw: {len(drawn)} rows added to {TABLE}")


if __name__ == "__main__":
    main()
