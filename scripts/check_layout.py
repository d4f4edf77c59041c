#!/usr/bin/env python3
"""Check the figures of every laid-out block against the layout targets."""

import argparse
import math
import os
import re
import sys

REPORTS = "flow/reports/asap7/jpm/base"
RESULTS = "flow/results/asap7/jpm/base"
LOGS = "flow/logs/asap7/jpm/base"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
MAX_CELLS = 40000


class Missing(Exception):
    """A report, or a line of one, that the check needs and can't read."""


def read_lines(path, patterns):
    """Match every non-blank line of a report against one of the patterns."""
    if not os.path.isfile(path):
        raise Missing(f"no report {path}")
    found = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip():
                continue
            for name, pattern in patterns:
                match = re.fullmatch(pattern, line)
                if match:
                    found.append((name, match))
                    break
            else:
                raise Missing(f"unparsed line {number} of {path}: {line[:80]!r}")
    return found


def slack(text):
    """Read a slack, refusing a value that no timed path can give."""
    value = float(text)
    if not math.isfinite(value) or abs(value) >= 1e9:
        raise Missing(f"slack {text} ps, so no path was timed")
    return value


def read_synthesis(folder):
    """Return the estimate, the ideal-clock slack and the cells of synthesis."""
    lines = read_lines(os.path.join(folder, "synth.rpt"), (
        ("estimate", r"synth: setup slack, estimate, (-?\d+) ps"),
        ("ideal", r"synth: worst setup slack, ideal clock, (-?\d+) ps"),
        ("cells", r"synth: cells (\d+)"),
    ))
    figures = {name: int(match.group(1)) for name, match in lines}
    for name in ("estimate", "ideal", "cells"):
        if name not in figures:
            raise Missing(f"no {name} line in {folder}/synth.rpt")
    return figures


def read_commit(folder):
    """Return the RTL commit of the layout, and the latest that gives its netlist again."""
    lines = read_lines(os.path.join(folder, "rtl_commit"), (
        ("commit", r"rtl ([0-9a-f]{7,40})"),
        ("same", r"same netlist at rtl ([0-9a-f]{7,40})"),
        ("modified", r"rtl modified"),
    ))
    commits = [match.group(1) for name, match in lines if name == "commit"]
    if len(commits) != 1:
        raise Missing(f"{folder}/rtl_commit names {len(commits)} commits, not one")
    same = [match.group(1) for name, match in lines if name == "same"]
    modified = any(name == "modified" for name, match in lines)
    return commits[0], (same[-1] if same else commits[0]), modified


def read_box_parameters(folder):
    """Return the parameters of each boxed child, by its name in the netlist."""
    path = os.path.join(folder, "synth.log")
    if not os.path.isfile(path):
        raise Missing(f"no synthesis log {path}")
    boxes = {}
    with open(path) as handle:
        for line in handle:
            match = re.search(r"\[SV-071\] \S+ (\S+) stands for (\w+) #\((.*)\)\s*$", line)
            if not match:
                continue
            parameters = {}
            for name, value in re.findall(r"\.(\w+)\(([^()]*)\)", match.group(3)):
                number = re.fullmatch(r"(?:\d+)?'s?h([0-9a-fA-F]+)|(-?\d+)", value)
                if not number:
                    raise Missing(f"unparsed parameter {name}={value} in {path}")
                parameters[name] = int(number.group(1), 16) if number.group(1) else int(number.group(2))
            boxes[match.group(1)] = parameters
    return boxes


def read_cut(folder):
    """Return the cells of the part and the modules of the boxes cut out."""
    lines = read_lines(os.path.join(folder, "net", "cut.rpt"), (
        ("cells", r"cells (\d+)"),
        ("boxes", r"boxes (\d+)"),
        ("inputs", r"inputs (\d+)"),
        ("outputs", r"outputs (\d+)"),
        ("box", r"box (\S+) (\S+)"),
    ))
    cells = None
    count = None
    boxes = []
    for name, match in lines:
        if name == "cells":
            cells = int(match.group(1))
        elif name == "boxes":
            count = int(match.group(1))
        elif name == "box":
            boxes.append(match.group(2))
    if cells is None or count != len(boxes):
        raise Missing(f"the cut report of {folder} lacks its cell count or boxes")
    return cells, boxes


def read_layout(folder):
    """Return the slack of each check at each corner and the net counts."""
    lines = read_lines(os.path.join(folder, REPORTS, "6_layout.rpt"), (
        ("corner", r"corner (\S+) setup (\S+) hold (\S+)"),
        ("nets", r"nets (\d+) routed (\d+)"),
        ("instances", r"instances (\d+)"),
    ))
    figures = {}
    for name, match in lines:
        if name == "corner":
            figures[(match.group(1), "setup")] = slack(match.group(2))
            figures[(match.group(1), "hold")] = slack(match.group(3))
        elif name == "nets":
            figures["nets"] = int(match.group(1))
            figures["routed"] = int(match.group(2))
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures:
                raise Missing(f"no {check} slack at {corner} in {folder}/{REPORTS}/6_layout.rpt")
    if "nets" not in figures:
        raise Missing(f"no net count in {folder}/{REPORTS}/6_layout.rpt")
    return figures


def read_area(folder):
    """Return the placed area of the block, macros included, in square microns."""
    report_log = os.path.join(folder, LOGS, "6_report.log")
    if not os.path.isfile(report_log):
        raise Missing(f"no final report log {report_log}")
    with open(report_log) as handle:
        areas = re.findall(r"^Design area ([0-9.]+) um\^2 ", handle.read(), re.MULTILINE)
    if not areas:
        raise Missing(f"no design area in {report_log}")
    return float(areas[-1])


def read_violations(folder):
    """Return the router's DRC count, the larger of its report and its log."""
    report = os.path.join(folder, REPORTS, "5_route_drc.rpt")
    if not os.path.isfile(report):
        raise Missing(f"no router DRC report {report}")
    with open(report) as handle:
        listed = sum(1 for line in handle if line.startswith("violation type"))
    route_log = os.path.join(folder, LOGS, "5_2_route.log")
    if not os.path.isfile(route_log):
        raise Missing(f"no router log {route_log}")
    with open(route_log) as handle:
        counts = re.findall(r"Number of violations = (\d+)", handle.read())
    if not counts:
        raise Missing(f"no violation count in {route_log}")
    return max(listed, int(counts[-1]))


def read_verdict(folder):
    """Return the equivalence result, which is equal only for a proof."""
    lines = read_lines(os.path.join(folder, "eq", "verdict"), (
        ("exit", r"exit (\d+)"),
        ("job", r"job (every state|from reset)"),
        ("verdict", r".*\bVerdict: ([A-Z-]+) \(exit (\d+)\).*"),
    ))
    routed = os.path.join(folder, RESULTS, "6_final.v")
    if not os.path.isfile(routed):
        raise Missing(f"no routed netlist {routed}")
    if os.path.getmtime(os.path.join(folder, "eq", "verdict")) < os.path.getmtime(routed):
        raise Missing(f"the verdict of {folder} is older than its routed netlist")
    found = {name: match for name, match in lines}
    if "exit" not in found or "job" not in found:
        raise Missing(f"the verdict of {folder} lacks its exit or job line")
    code = found["exit"].group(1)
    job = found["job"].group(1)
    if "verdict" not in found:
        return f"no verdict (exit {code})", False
    word = found["verdict"].group(1)
    proved = code == "0" and word == "EQUIVALENT" and found["verdict"].group(2) == "0"
    if proved:
        return ("equal" if job == "every state" else "equal from reset"), True
    names = {"NOT-EQUIVALENT": "different", "INCONCLUSIVE": "no answer"}
    return f"{names.get(word, word.lower())} (exit {code})", False


def read_settings(folder):
    """Return the module and parameters that the block was synthesized at."""
    lines = read_lines(os.path.join(folder, "settings"), (
        ("settings", r"module (\S+) params ?(.*?) cut ?(.*)"),
    ))
    if len(lines) != 1:
        raise Missing(f"{folder}/settings holds {len(lines)} lines, not one")
    match = lines[0][1]
    return match.group(1), parse_parameters(match.group(2))


def parse_parameters(text):
    """Turn NAME=VALUE words into a dictionary of integers."""
    parameters = {}
    for word in text.split():
        name, _, value = word.partition("=")
        parameters[name] = int(value, 0)
    return parameters


def box_misses(folder, boxes, children):
    """Name each boxed child whose parameters no block lays it out at."""
    misses = []
    parameters = read_box_parameters(folder)
    for box in sorted(set(boxes)):
        module = re.sub(r"__[0-9a-f]+$", "", box)
        if module not in children:
            misses.append(f"child {module} is cut out but no block lays it out")
            continue
        if box != module and box not in parameters:
            misses.append(f"the synthesis log of {folder} does not give the parameters of {box}")
            continue
        wanted = parameters.get(box, {})
        blocks = children[module]
        if any(given == wanted for given, stand_in in blocks if not stand_in):
            continue
        if any(stand_in for given, stand_in in blocks):
            continue
        misses.append(f"child {module} at {wanted} is laid out at other parameters")
    return misses


def check_block(block, folder, children):
    """Return the row of one block and the misses found in it."""
    row = {"block": block}
    misses = []
    try:
        synthesis = read_synthesis(folder)
        row["estimate"] = synthesis["estimate"]
        row["cells"] = synthesis["cells"]
        row["laid_out_at"], row["commit"], modified = read_commit(folder)
        if modified:
            misses.append(f"synthesized from RTL changed since {row['commit']}")
        if os.path.isfile(os.path.join(folder, "net", "cut.rpt")):
            row["cells"], boxes = read_cut(folder)
            misses += box_misses(folder, boxes, children)
        if row["cells"] > MAX_CELLS:
            misses.append(f"{row['cells']} cells, over the {MAX_CELLS} of one layout, so not laid out")
            return row, misses
        row.update(read_layout(folder))
        row["area"] = read_area(folder)
        row["drc"] = read_violations(folder)
        row["eq"], proved = read_verdict(folder)
    except Missing as problem:
        misses.append(str(problem))
        return row, misses
    for corner in CORNERS:
        for check in CHECKS:
            if row[(corner, check)] < 0:
                misses.append(f"{check} at {corner}")
    if row["drc"] > 0:
        misses.append("router DRC")
    if row["routed"] < row["nets"]:
        misses.append("unrouted nets")
    if not proved:
        misses.append("equivalence")
    return row, misses


def format_row(row):
    """Lay out one row of the table, with a dash for a missing figure."""
    def figure(key, width, form="{}"):
        return f"{form.format(row[key]) if key in row else '-':>{width}}"
    text = f"{row['block']:<18}" + figure("cells", 7) + figure("area", 9, "{:.0f}") + figure("estimate", 10)
    for corner in CORNERS:
        for check in CHECKS:
            text += figure((corner, check), 10, "{:.1f}")
    text += figure("drc", 6)
    routed = f"{row['routed']} of {row['nets']}" if "nets" in row else "-"
    return text + f"{routed:>16}  {row.get('commit', '-'):<9}{row.get('eq', '-')}"


def write_table(path, rows):
    """Write the rows as a reStructuredText list table."""
    columns = ("Block", "Cells", "Area (um\\ :sup:`2`)", "Synthesis (ps)", "WC setup (ps)", "WC hold (ps)",
               "BC setup (ps)", "BC hold (ps)", "DRC", "Routed nets", "RTL", "Equivalence")
    with open(path, "w") as out:
        out.write(".. list-table::\n   :header-rows: 1\n\n")
        out.write("".join(f"   {'*' if i == 0 else ' '} - {name}\n" for i, name in enumerate(columns)))
        for row in rows:
            cells = [f"``{row['block']}``", f"{row['cells']:,}" if "cells" in row else "-",
                     f"{row['area']:,.0f}" if "area" in row else "-", str(row.get("estimate", "-"))]
            cells += [f"{row[(c, k)]:.1f}" if (c, k) in row else "-" for c in CORNERS for k in CHECKS]
            cells.append(str(row.get("drc", "-")))
            cells.append(f"{row['routed']:,} of {row['nets']:,}" if "nets" in row else "-")
            if "commit" not in row:
                cells.append("-")
            elif row["commit"] == row["laid_out_at"]:
                cells.append(f"``{row['commit']}``")
            else:
                cells.append(f"``{row['commit']}`` (laid out at ``{row['laid_out_at']}``)")
            cells.append(row.get("eq", "-"))
            out.write("".join(f"   {'*' if i == 0 else ' '} - {text}\n" for i, text in enumerate(cells)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--stand-in", action="append", default=[], metavar="BLOCK",
                        help="a block that stands in for its parent's boxes at other parameters")
    parser.add_argument("--table", help="also write the figures as a reStructuredText table")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    children = {}
    unread = {}
    for block in args.blocks:
        try:
            module, parameters = read_settings(os.path.join(args.build, block))
        except Missing as problem:
            unread[block] = str(problem)
            continue
        children.setdefault(module, []).append((parameters, block in args.stand_in))

    print(f"{'block':<18}{'cells':>7}{'area':>9}{'synthesis':>10}"
          + "".join(f"{corner + ' ' + check:>10}" for corner in CORNERS for check in CHECKS)
          + f"{'DRC':>6}{'routed':>16}  {'RTL':<9}equivalence")
    rows = []
    failures = 0
    for block in args.blocks:
        row, misses = check_block(block, os.path.join(args.build, block), children)
        if block in unread:
            misses.insert(0, unread[block])
        rows.append(row)
        print(format_row(row))
        if misses:
            print(f"{'':<18}FAIL " + "; ".join(misses))
            failures += 1
    if args.table:
        write_table(args.table, rows)
    print(f"{len(args.blocks) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
