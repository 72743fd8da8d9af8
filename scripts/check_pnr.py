#!/usr/bin/env python3
# =============================================================================
# check_pnr.py
# Sign-off check of one layout's flow reports
# =============================================================================
"""Read the reports of one layout and fail on any violation or gap."""

import argparse
import glob
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SIGNOFF_LINES = [
    (re.compile(r"^timing (\w+) (setup|hold) wns (\S+) tns (\S+)$"), "timing"),
    (re.compile(r"^ports checked (\d+)$"), "ports"),
    (re.compile(r"^ports unconstrained (max|min) (\d+)$"), "open"),
    (re.compile(r"^ports without path (\d+)$"), "pathless"),
    (re.compile(r"^nets unrouted (\d+)$"), "unrouted"),
    (re.compile(r"^die (\S+) (\S+)$"), "die"),
    (re.compile(r"^utilization (\S+)$"), "utilization"),
    (re.compile(r"^instances (\d+)$"), "instances"),
]


def one_file(pattern, errors, what):
    found = glob.glob(pattern)
    if len(found) != 1:
        errors.append(f"{what}: expected one file {pattern}, found {len(found)}")
        return None
    return found[0]


def read_signoff(path, errors):
    figures = {"timing": {}, "open": {}}
    with open(path, encoding="utf-8") as report:
        for number, line in enumerate(report, 1):
            line = line.strip()
            if not line:
                continue
            for regex, kind in SIGNOFF_LINES:
                match = regex.match(line)
                if match:
                    break
            else:
                errors.append(f"{path}:{number}: unparsed line: {line}")
                continue
            try:
                if kind == "timing":
                    corner, check, wns, tns = match.groups()
                    figures["timing"][(corner, check)] = (float(wns), float(tns))
                elif kind == "open":
                    figures["open"][match.group(1)] = int(match.group(2))
                elif kind == "die":
                    figures["die"] = (float(match.group(1)), float(match.group(2)))
                elif kind == "utilization":
                    figures["utilization"] = float(match.group(1))
                else:
                    figures[kind] = int(match.group(1))
            except ValueError:
                errors.append(f"{path}:{number}: bad number: {line}")
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("layout", help="layout folder, build/pnr/<name>")
    parser.add_argument("--name", help="name printed in the summary line")
    args = parser.parse_args()

    errors = []
    violations = []
    name = args.name or os.path.basename(os.path.normpath(args.layout))
    reports = os.path.join(args.layout, "reports", "asap7", "*", "base")
    logs = os.path.join(args.layout, "logs", "asap7", "*", "base")

    # Per-corner timing, ports, routing and size
    figures = {"timing": {}, "open": {}}
    signoff = one_file(os.path.join(reports, "pnr_signoff.rpt"), errors, "sign-off report")
    if signoff:
        figures = read_signoff(signoff, errors)
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures["timing"]:
                errors.append(f"no {check} slack at corner {corner}")
                continue
            wns, tns = figures["timing"][(corner, check)]
            if wns < 0 or tns < 0:
                violations.append(f"{check} at {corner} wns {wns:.1f} ps tns {tns:.1f} ps")
    for delay in ("max", "min"):
        if delay not in figures["open"]:
            errors.append(f"no port check for {delay} delays")
        elif figures["open"][delay] > 0:
            violations.append(f"{figures['open'][delay]} ports without a {delay} delay")
    for item in ("ports", "pathless", "unrouted", "die", "utilization", "instances"):
        if item not in figures:
            errors.append(f"no {item} line in the sign-off report")
    if figures.get("unrouted", 0) > 0:
        violations.append(f"{figures['unrouted']} unrouted nets")

    # The flow's own final report gives the worst setup slack over both
    # corners, which must agree with the figures per corner.
    finish = one_file(os.path.join(reports, "6_finish.rpt"), errors, "final report")
    setup = [figures["timing"][(corner, "setup")][0] for corner in CORNERS
             if (corner, "setup") in figures["timing"]]
    if finish:
        with open(finish, encoding="utf-8", errors="replace") as report:
            match = re.search(r"^worst slack max (\S+)$", report.read(), re.MULTILINE)
        if not match:
            errors.append(f"{finish}: no worst slack max line")
        elif len(setup) == len(CORNERS) and abs(float(match.group(1)) - min(setup)) > 0.01:
            errors.append(f"{finish}: worst slack {match.group(1)} differs from the corners")

    # Router DRC: the last count in the detailed route log and the report
    drc = None
    route_log = one_file(os.path.join(logs, "5_2_route.log"), errors, "detailed route log")
    if route_log:
        with open(route_log, encoding="utf-8", errors="replace") as log:
            counts = re.findall(r"Number of violations = (\d+)", log.read())
        if counts:
            drc = int(counts[-1])
        else:
            errors.append(f"{route_log}: no violation count")
    drc_report = one_file(os.path.join(reports, "5_route_drc.rpt"), errors, "DRC report")
    if drc_report:
        with open(drc_report, encoding="utf-8", errors="replace") as report:
            listed = sum(1 for line in report if line.strip().startswith("violation type:"))
        if drc is not None and listed != drc:
            errors.append(f"DRC report lists {listed} violations, the log counts {drc}")
    if drc:
        violations.append(f"{drc} DRC violations")

    # Final report of the flow and the run time
    one_file(os.path.join(logs, "6_report.log"), errors, "final report log")
    runtime = None
    runtime_file = os.path.join(args.layout, "runtime.txt")
    if os.path.isfile(runtime_file):
        with open(runtime_file, encoding="utf-8") as text:
            match = re.match(r"^runtime_s (\d+)$", text.read().strip())
        if match:
            runtime = int(match.group(1))
        else:
            errors.append(f"{runtime_file}: unparsed")
    else:
        errors.append(f"no {runtime_file}")

    # Summary line
    fields = []
    if "utilization" in figures:
        fields.append(f"util {figures['utilization']:.1f} %")
    if "die" in figures:
        fields.append(f"die {figures['die'][0]:.1f}x{figures['die'][1]:.1f} um")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) in figures["timing"]:
                wns, tns = figures["timing"][(corner, check)]
                fields.append(f"{corner} {check} {wns:+.1f}/{tns:.1f}")
    if "unrouted" in figures:
        fields.append(f"unrouted {figures['unrouted']}")
    if drc is not None:
        fields.append(f"drc {drc}")
    if runtime is not None:
        fields.append(f"time {runtime} s")

    status = "PASS" if not errors and not violations else "FAIL"
    print(f"{status} {name}: " + ", ".join(fields))
    for error in errors:
        print(f"  error: {error}")
    for violation in violations:
        print(f"  violation: {violation}")
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
