#!/usr/bin/env python3
"""Check the figures of every laid-out block against the layout targets."""

import argparse
import os
import re
import sys

RESULTS = "flow/reports/asap7/jpm/base"
LOGS = "flow/logs/asap7/jpm/base"
CORNERS = ("WC", "BC")
MAX_CELLS = 40000


def read_synthesis(folder):
    """Return the estimated and the ideal-clock setup slack of synthesis."""
    estimate = ideal = None
    summary = os.path.join(folder, "synth.rpt")
    if os.path.isfile(summary):
        with open(summary) as handle:
            text = handle.read()
        found = re.search(r"^synth: setup slack, estimate, (-?\d+) ps", text, re.M)
        if found:
            estimate = int(found.group(1))
        found = re.search(r"^synth: worst setup slack, ideal clock, (-?\d+) ps", text, re.M)
        if found:
            ideal = int(found.group(1))
    return estimate, ideal


def count_cells(folder):
    """Return the cells that the block would lay out, if synthesis has run."""
    cells = None
    for name, pattern in (("synth.rpt", r"^synth: cells (\d+)"), ("net/cut.rpt", r"^cells (\d+)")):
        path = os.path.join(folder, name)
        if os.path.isfile(path):
            with open(path) as handle:
                found = re.search(pattern, handle.read(), re.M)
            if found:
                cells = int(found.group(1))
    return cells


def read_layout(folder):
    """Return the figures of one block, or the reason they can't be read."""
    figures = {}
    report = os.path.join(folder, RESULTS, "6_layout.rpt")
    if not os.path.isfile(report):
        cells = count_cells(folder)
        if cells is not None and cells > MAX_CELLS:
            return None, f"{cells} cells, over the {MAX_CELLS} of one layout, so not laid out"
        counts = []
        route_log = os.path.join(folder, LOGS, "5_2_route.log")
        if os.path.isfile(route_log):
            with open(route_log) as handle:
                counts = re.findall(r"Number of violations = (\d+)", handle.read())
        if counts:
            return None, f"no layout report, the router left {counts[-1]} DRC violations"
        return None, "no layout report (the layout did not finish)"
    with open(report) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 6 and words[0] == "corner":
                figures[(words[1], "setup")] = float(words[3])
                figures[(words[1], "hold")] = float(words[5])
            elif len(words) == 4 and words[0] == "nets":
                figures["nets"] = int(words[1])
                figures["routed"] = int(words[3])
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in figures:
                return None, f"no {check} slack at {corner} in {report}"
    if "nets" not in figures:
        return None, f"no net count in {report}"

    # Count the violations that the router left
    drc_report = os.path.join(folder, RESULTS, "5_route_drc.rpt")
    if not os.path.isfile(drc_report):
        return None, f"no router DRC report {drc_report}"
    with open(drc_report) as handle:
        figures["drc"] = sum(1 for line in handle if line.startswith("violation type"))

    # Take the router's own last count too, in case the report was cut short
    route_log = os.path.join(folder, LOGS, "5_2_route.log")
    counts = []
    if os.path.isfile(route_log):
        with open(route_log) as handle:
            counts = re.findall(r"Number of violations = (\d+)", handle.read())
    if not counts:
        return None, f"no violation count in {route_log}"
    figures["drc"] = max(figures["drc"], int(counts[-1]))

    # Read the verdict of the equivalence checker
    verdict = os.path.join(folder, "eq", "verdict")
    figures["eq"] = "not run"
    if os.path.isfile(verdict):
        with open(verdict) as handle:
            match = re.match(r"exit (\d+)", handle.readline())
        code = match.group(1) if match else None
        figures["eq"] = {"0": "equal", "1": "different", "2": "no answer"}.get(code, f"failed (exit {code})")
    return figures, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    failures = 0
    header = f"{'block':<14}" + "".join(f"{c + ' ' + k:>11}" for c in CORNERS for k in ("setup", "hold"))
    print(f"{'block':<17}{'synthesis':>10}" + header[14:] + f"{'DRC':>6}{'routed':>15}  equivalence")
    for block in args.blocks:
        folder = os.path.join(args.build, block)
        estimate, _ = read_synthesis(folder)
        synthesis = f"{estimate:>10}" if estimate is not None else f"{'-':>10}"
        figures, problem = read_layout(folder)
        if problem:
            print(f"{block:<17}{synthesis} FAIL {problem}")
            failures += 1
            continue
        misses = []
        row = f"{block:<17}{synthesis}"
        for corner in CORNERS:
            for check in ("setup", "hold"):
                slack = figures[(corner, check)]
                row += f"{slack:>11.1f}"
                if slack < 0:
                    misses.append(f"{check} at {corner}")
        row += f"{figures['drc']:>6}{figures['routed']:>7} of {figures['nets']:<6}  {figures['eq']}"
        if figures["drc"] > 0:
            misses.append("router DRC")
        if figures["routed"] < figures["nets"]:
            misses.append("unrouted nets")
        if figures["eq"] != "equal":
            misses.append("equivalence")
        print(row + ("" if not misses else "  FAIL " + ", ".join(misses)))
        failures += bool(misses)
    passed = len(args.blocks) - failures
    print(f"{passed} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
