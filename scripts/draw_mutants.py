#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py
# Draw mutant lines with shuf and pick their faults
# =============================================================================
"""Append rows to dv/mutants/mutants.tsv. Lines are drawn with shuf, once.

A draw covers every file of rtl/UNIT, or the files that --files names, and
--lines limits a file to ranges of lines, for example the lines that a change
added.
"""

import argparse
import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
HEADER = ("# Deliberate one-line test bugs. Each is applied to a copy of the RTL, never to the\n"
          "# product, and must be caught by the test in its last column.\n"
          "id\tunit\tfile\tline\tclass\told\tnew\ttest\n")

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"\+ 1'b1", "+ 1'b0"),
    (r"- 1'b1", "- 1'b0"),
    (r"(?<![+])\+(?![+:=])", "-"),
    (r"(?<![-])-(?![-:>=])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~(?![&|^])", ""),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
]

SKIP = re.compile(r"assert|assume|cover|property|\$|\|->|\|=>|##|^\s*//|"
                  r"^\s*(input|output|logic|localparam|parameter|typedef|import)\b|"
                  r"^\s*\.\w+\s*\(|genvar|for \(|begin\s*:\s*g_")
CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|credit|take|pop|grant|"
                     r"ack|nak|active|_en\b|enable|count|full|empty|window|seq|"
                     r"<?=\s*1'b[01];|replay|discard|stop|rst")


def first_outside_brackets(pattern, code):
    """First match that is not inside a bit select, where a fault would not build."""
    for match in re.finditer(pattern, code):
        prefix = code[: match.start()]
        if prefix.count("[") == prefix.count("]"):
            return match
    return None


def parse_lines(specs):
    """FILE:FIRST-LAST[,FIRST-LAST...] into a set of line numbers per file."""
    ranges = {}
    for spec in specs:
        name, _, text = spec.rpartition(":")
        if not name or not text:
            sys.exit(f"--lines {spec}: expected FILE:FIRST-LAST[,FIRST-LAST]")
        numbers = ranges.setdefault(str(pathlib.Path(name)), set())
        for part in text.split(","):
            first, _, last = part.partition("-")
            if not first.isdigit() or (last and not last.isdigit()):
                sys.exit(f"--lines {spec}: bad range {part}")
            numbers.update(range(int(first), int(last or first) + 1))
    return ranges


def source_files(unit, globs):
    """Every file of the unit folder, or the files that the globs name."""
    if not globs:
        return sorted(pathlib.Path("rtl", unit).glob("*.sv"))
    paths = set()
    for pattern in globs:
        found = [path for path in pathlib.Path(".").glob(pattern) if path.is_file()]
        if not found:
            sys.exit(f"--files {pattern}: no file matches")
        paths.update(found)
    return sorted(paths)


def candidates(unit, globs=None, ranges=None):
    rows = []
    paths = source_files(unit, globs)
    ranges = ranges or {}
    missing = set(ranges) - {str(path) for path in paths}
    if missing:
        sys.exit(f"--lines names files outside the draw: {' '.join(sorted(missing))}")
    for path in paths:
        checker_depth = 0
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            # Assertion-only logic is not part of the product
            if code.strip().startswith("`ifndef SYNTHESIS"):
                checker_depth += 1
            elif code.strip().startswith("`endif") and checker_depth:
                checker_depth -= 1
            if checker_depth or not code.strip() or SKIP.search(code):
                continue
            if str(path) in ranges and number not in ranges[str(path)]:
                continue
            if "<=" in code and not re.search(r"\bif\b|\?", code):
                rhs = code.split("<=", 1)[1]
            else:
                rhs = code
            for pattern, replacement in OPERATORS:
                match = first_outside_brackets(pattern, rhs)
                if match:
                    start = len(code) - len(rhs) + match.start()
                    end = len(code) - len(rhs) + match.end()
                    new = text[:start] + replacement + text[end:]
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((str(path), number, kind, text.strip(), new.strip()))
                    break
    return rows


def shuf(lines, count):
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(lines),
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--test", required=True)
    # A draw over part of a unit: files by glob, and lines by range
    parser.add_argument("--files", nargs="+", metavar="GLOB",
                        help="draw over these files instead of every file of rtl/UNIT")
    parser.add_argument("--lines", action="append", default=[], metavar="FILE:FIRST-LAST,...",
                        help="draw over these lines of FILE only (repeatable)")
    args = parser.parse_args()

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    existing = [row for row in TABLE.read_text().splitlines()[1:]
                if row and not row.startswith(("#", "id\t"))]
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in existing}
    next_id = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1

    pool = [row for row in candidates(args.unit, args.files, parse_lines(args.lines)) if (row[0], str(row[1])) not in taken]
    out = []
    for kind, count in (("control", args.control), ("data", args.data)):
        keys = [f"{index}" for index, row in enumerate(pool) if row[2] == kind]
        if len(keys) < count:
            sys.exit(f"{args.unit}: only {len(keys)} {kind} candidates")
        for key in shuf(keys, count):
            path, number, kind_, old, new = pool[int(key)]
            out.append(f"M{next_id:02d}\t{args.unit}\t{path}\t{number}\t{kind_}\t{old}\t{new}\t{args.test}")
            next_id += 1
    with TABLE.open("a") as handle:
        handle.write("\n".join(out) + "\n")
    print("\n".join(out))


if __name__ == "__main__":
    main()
