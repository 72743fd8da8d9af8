#!/usr/bin/env python3
# =============================================================================
# coverage_report.py
# RTL line, branch and cover point figures
# =============================================================================
"""Read a merged Verilator coverage file and report the RTL's line and
branch coverage and every cover point bin. Exit status 1 when a figure is
below its target, a bin is never hit, or a line of either input cannot be
read."""

import argparse
import re
import sys
from collections import defaultdict
from fnmatch import fnmatch

TARGET_PERCENT = 90.0
POINT = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: an exclusion needs a file, lines and a reason")
            pattern, lines, reason = fields
            if lines == "*":
                low, high = 0, 1 << 30
            else:
                match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
                if not match:
                    sys.exit(f"{path}:{number}: lines must read N, N-M or *: {lines}")
                low = int(match.group(1))
                high = int(match.group(2) or low)
            rules.append((pattern, low, high, reason, number))
    return rules


def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if not part:
            continue
        if "\x02" not in part:
            raise ValueError(f"field without a value: {part!r}")
        name, value = part.split("\x02", 1)
        fields[name] = value
    return fields


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if line.startswith("#") or not line:
                continue
            match = POINT.match(line)
            if not match:
                sys.exit(f"{path}:{number}: unparsed line: {line[:120]!r}")
            try:
                fields = parse_key(match.group("key"))
            except ValueError as error:
                sys.exit(f"{path}:{number}: {error}")
            points.append((fields, int(match.group("count"))))
    return points


def line_set(fields):
    """Source lines of a point: its S ranges, else its own line."""
    spec = fields.get("S")
    if not spec:
        return {int(fields.get("l", "0"))}
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--uncovered", help="write uncovered RTL lines here")
    args = parser.parse_args()

    rules = read_exclusions(args.exclusions)
    used_rules = set()

    def excluded(path, line):
        for pattern, low, high, _reason, number in rules:
            if fnmatch(path, pattern) and low <= line <= high:
                used_rules.add(number)
                return True
        return False

    lines = defaultdict(int)
    branches = defaultdict(int)
    bins = {}
    kinds = set()
    for fields, count in read_points(args.coverage):
        page = fields.get("page", "")
        kind = page.split("/", 1)[0]
        kinds.add(kind)
        path = fields.get("f", "")
        index = path.find(args.rtl)
        if kind == "v_covergroup":
            name = fields.get("h", "") + " " + fields.get("bin", "")
            bins[name] = bins.get(name, 0) + count
            continue
        if index < 0:
            continue
        path = path[index:]
        if kind == "v_line":
            for line in line_set(fields):
                if not excluded(path, line):
                    lines[(path, line)] = max(lines[(path, line)], count)
        elif kind == "v_branch":
            line = int(fields.get("l", "0"))
            if not excluded(path, line):
                key = (path, line, fields.get("n", ""), fields.get("o", ""))
                branches[key] += count
        else:
            sys.exit(f"{args.coverage}: coverage kind {kind!r} not handled")

    failed = False
    for kind, table in (("lines", lines), ("branches", branches)):
        total = len(table)
        hit = sum(1 for count in table.values() if count > 0)
        percent = 100.0 * hit / total if total else 0.0
        verdict = "ok" if total and percent >= TARGET_PERCENT else "BELOW TARGET"
        print(f"RTL {kind}: {hit} of {total} covered, {percent:.1f} % ({verdict}, target {TARGET_PERCENT:.0f} %)")
        failed |= verdict != "ok"

    # Lines and branches of each file
    file_counts = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _line), count in lines.items():
        file_counts[path][0] += count > 0
        file_counts[path][1] += 1
    for (path, *_rest), count in branches.items():
        file_counts[path][2] += count > 0
        file_counts[path][3] += 1
    print("Lines and branches by file:")
    for path in sorted(file_counts):
        line_hit, line_total, branch_hit, branch_total = file_counts[path]
        print(f"  {path:44s} lines {line_hit:5d} of {line_total:5d}"
              f"  branches {branch_hit:4d} of {branch_total:4d}")

    # Uncovered lines by file, the largest first
    per_file = defaultdict(list)
    for (path, line), count in lines.items():
        if count == 0:
            per_file[path].append(line)
    print("Uncovered RTL lines by file:")
    for path, missed in sorted(per_file.items(), key=lambda item: -len(item[1])):
        print(f"  {len(missed):5d}  {path}")
    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            for path in sorted(per_file):
                for line in sorted(per_file[path]):
                    handle.write(f"{path}:{line}\n")

    if not bins:
        print("no cover point bins found")
        failed = True
    never = sorted(name for name, count in bins.items() if count == 0)
    print(f"Cover point bins: {len(bins) - len(never)} of {len(bins)} hit")
    for name in never:
        print(f"  never hit: {name}")
    failed |= bool(never)

    for pattern, low, high, reason, number in rules:
        if number not in used_rules:
            print(f"exclusion on line {number} matches nothing: {pattern} {low}-{high}")
            failed = True

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
