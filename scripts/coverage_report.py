#!/usr/bin/env python3
"""Coverage report of the merged data"""

import argparse
import collections
import fnmatch
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TARGET = 90.0
SOURCE_SUFFIXES = (".sv", ".svh", ".v", ".vh")


def read_points(path):
    """Coverage points of a merged data file as (fields, count)."""
    points = []
    for line in open(path, errors="replace"):
        if not line.startswith("C '"):
            continue
        end = line.rindex("'")
        fields = {}
        for part in line[3:end].split("\x01"):
            if "\x02" in part:
                key, value = part.split("\x02", 1)
                fields[key] = value
        points.append((fields, int(line[end + 1:].strip())))
    return points


def span_lines(text, first):
    """Source lines of a point, from its span field such as '114-119,121'."""
    lines = set()
    for part in (text or str(first)).split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def load_required(path):
    """Cover points that must be in the data, as (file glob, point name pattern) pairs."""
    required = []
    if not os.path.exists(path):
        sys.exit(f"{path}: missing, the report needs its list of required cover points")
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 2:
            sys.exit(f"{path}:{number}: expected 'file-glob point-pattern'")
        required.append((fields[0], fields[1]))
    return required


def load_exclusions(path):
    rules = []
    if not os.path.exists(path):
        return rules
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 5 or fields[3] not in ("line", "branch", "all", "cover") or not fields[4]:
            sys.exit(f"{path}:{number}: expected 'files | from | to | line|branch|all|cover | reason'")
        rules.append({"where": f"{os.path.basename(path)}:{number}", "files": fields[0],
                      "from": fields[1], "to": fields[2], "kind": fields[3], "reason": fields[4],
                      "lines": 0, "branches": 0, "points": {}})
    return rules


def cover_rule(rules, path, name):
    """The cover exclusion that names this point by its file, instance path and name."""
    instance, _, point = name.rpartition(".")
    for rule in rules:
        if rule["kind"] == "cover" and fnmatch.fnmatch(path, rule["files"]) and \
                instance == rule["from"] and point == rule["to"]:
            return rule
    return None


def match_line(pattern, text, number):
    if pattern.isdigit():
        return number == int(pattern)
    return re.search(pattern, text) is not None


def excluded_lines(rule, path, root):
    """Line numbers of a file that fall in one exclusion's ranges."""
    if not fnmatch.fnmatch(path, rule["files"]):
        return set()
    full = os.path.join(root, path)
    if not os.path.exists(full):
        return set()
    lines = set()
    start = None
    for number, text in enumerate(open(full, errors="replace"), 1):
        if start is None and match_line(rule["from"], text, number):
            start = number
        if start is not None:
            lines.add(number)
            if match_line(rule["to"], text, number):
                start = None
    return lines


UNIT_NAMES = {"crc16": "link", "crc64": "link", "frx": "link", "ftx": "link", "ltsm": "lane",
              "port": "top"}


def unit_of(path):
    folder = os.path.basename(os.path.dirname(path))
    if folder in ("common", "pkg"):
        return folder
    parts = os.path.splitext(os.path.basename(path))[0].split("_")
    name = parts[1] if len(parts) > 1 and parts[0] == "jpm" else parts[0]
    return UNIT_NAMES.get(name, name)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(points, rtl_files, rules, root, built=frozenset()):
    """Line and branch figures per RTL file, after the exclusions."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    cover = {}
    for fields, count in points:
        path = os.path.normpath(fields.get("f", ""))
        kind = fields.get("t", "")
        if kind in ("user", "covergroup"):
            if fields.get("bin_type") in ("default", "ignore", "illegal"):
                continue
            name = fields.get("h", fields.get("o", ""))
            key = (path, int(fields.get("l", 0)), name)
            rule = cover_rule(rules, path, name)
            if rule:
                rule["points"][key] = rule["points"].get(key, 0) + count
                continue
            cover[key] = cover.get(key, 0) + count
            continue
        if not path.startswith("rtl/"):
            continue
        number = int(fields.get("l", 0))
        if kind == "line":
            for line in span_lines(fields.get("S"), number):
                lines[path][line] = lines[path].get(line, 0) + count
        if kind == "branch" or (kind == "line" and fields.get("o") == "case"):
            key = (number, fields.get("n", ""), fields.get("o", ""))
            branches[path][key] = branches[path].get(key, 0) + count

    rows = []
    for path in sorted(set(rtl_files) | set(lines) | set(branches)):
        measured = path in lines or path in branches
        drop_lines, drop_branches = set(), set()
        for rule in rules:
            if rule["kind"] == "cover":
                continue
            region = excluded_lines(rule, path, root)
            if not region:
                continue
            if rule["kind"] in ("line", "all"):
                hit = {line for line in lines[path] if line in region} - drop_lines
                rule["lines"] += len(hit)
                drop_lines |= hit
            if rule["kind"] in ("branch", "all"):
                hit = {key for key in branches[path] if key[0] in region} - drop_branches
                rule["branches"] += len(hit)
                drop_branches |= hit
        kept_lines = {k: v for k, v in lines[path].items() if k not in drop_lines}
        kept_branches = {k: v for k, v in branches[path].items() if k not in drop_branches}
        rows.append({
            "file": path,
            "package": is_package(os.path.join(root, path)),
            "structural": path in built,
            "unit": unit_of(path),
            "measured": measured,
            "lines": len(kept_lines),
            "lines_hit": sum(1 for v in kept_lines.values() if v),
            "branches": len(kept_branches),
            "branches_hit": sum(1 for v in kept_branches.values() if v),
            "missed_lines": sorted(k for k, v in kept_lines.items() if not v),
            "missed_branches": sorted((k[0], k[2]) for k, v in kept_branches.items() if not v),
        })
    return rows, cover


def is_package(path):
    """True for a file that holds only a package, which has no coverage points."""
    if not os.path.exists(path):
        return False
    text = re.sub(r"/\*.*?\*/", "", open(path, errors="replace").read(), flags=re.S)
    text = re.sub(r"//.*", "", text)
    return re.search(r"^\s*package\b", text, re.M) is not None and \
        re.search(r"^\s*(module|interface)\b", text, re.M) is None


def rtl_file_list(root):
    """Every file of rtl/jpm.f, and any RTL source the list has missed."""
    files = []
    for line in open(os.path.join(root, "rtl", "jpm.f")):
        line = line.split("//")[0].strip()
        if line.endswith(SOURCE_SUFFIXES):
            files.append(os.path.normpath(line))
    for folder, _, names in os.walk(os.path.join(root, "rtl")):
        for name in names:
            path = os.path.relpath(os.path.join(folder, name), root)
            if name.endswith((".sv", ".v")) and path not in files:
                files.append(path)
    return files


def compress(numbers):
    ranges = []
    for number in numbers:
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in ranges)


def file_figures(row):
    return (f"{row['lines_hit']:6d}/{row['lines']:<6d} {percent(row['lines_hit'], row['lines']):6.1f} "
            f"{row['branches_hit']:6d}/{row['branches']:<6d} "
            f"{percent(row['branches_hit'], row['branches']):6.1f}")


def below_target(row):
    return percent(row["lines_hit"], row["lines"]) < TARGET or \
        percent(row["branches_hit"], row["branches"]) < TARGET


def write_report(out, rows, cover, rules, details, required=()):
    """Print the figures and write them to out; True when every file meets the target, every
    required cover point is present, no cover point is a hole and no excluded one was hit."""
    def say(text=""):
        print(text, flush=True)
        out.write(text + "\n")

    say(f"{'file':38s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    units = collections.OrderedDict()
    for row in rows:
        if not row["measured"]:
            if row["package"]:
                state = "package, no points"
            elif row["structural"]:
                state = "no points, built into passing tests"
            else:
                state = "NOT MEASURED"
            say(f"{row['file']:38s} {state:>20s}")
            continue
        flag = "  BELOW TARGET" if below_target(row) else ""
        say(f"{row['file']:38s} {file_figures(row)}{flag}")
        unit = units.setdefault(row["unit"], [0, 0, 0, 0])
        for index, field in enumerate(("lines_hit", "lines", "branches_hit", "branches")):
            unit[index] += row[field]

    # Rank the files by their lower figure
    measured = [row for row in rows if row["measured"] and (row["lines"] or row["branches"])]
    measured.sort(key=lambda row: (min(percent(row["lines_hit"], row["lines"]),
                                       percent(row["branches_hit"], row["branches"])), row["file"]))
    say()
    say("lowest ten files")
    for row in measured[:10]:
        say(f"  {row['file']:36s} {file_figures(row)}")

    say()
    say(f"{'unit':38s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    for unit, (lh, lt, bh, bt) in sorted(units.items()):
        say(f"{unit:38s} {lh:6d}/{lt:<6d} {percent(lh, lt):6.1f} {bh:6d}/{bt:<6d} "
            f"{percent(bh, bt):6.1f}")
    line_hit, line_total, branch_hit, branch_total = (sum(u[i] for u in units.values())
                                                      for i in range(4))
    say(f"{'total':38s} {line_hit:6d}/{line_total:<6d} {percent(line_hit, line_total):6.1f} "
        f"{branch_hit:6d}/{branch_total:<6d} {percent(branch_hit, branch_total):6.1f}")

    say()
    say("exclusions")
    for rule in rules:
        if rule["kind"] == "cover":
            count = len(rule["points"])
            say(f"  {rule['where']}: {rule['files']} excluded {count} cover "
                f"point{'' if count == 1 else 's'} "
                f"({rule['from']}.{rule['to']}: {rule['reason']})")
        else:
            say(f"  {rule['where']}: {rule['files']} excluded {rule['lines']} lines and "
                f"{rule['branches']} branches ({rule['reason']})")
    if not rules:
        say("  none")

    # Flag an excluded cover point that was hit, which disproves its exclusion
    disproved = [(rule, key) for rule in rules for key, count in rule["points"].items() if count]
    for rule, (path, line, name) in disproved:
        say(f"  EXCLUDED BUT HIT {path}:{line} {name} ({rule['where']})")

    # List the cover points by group, then the holes
    say()
    hit = sum(1 for count in cover.values() if count)
    say(f"cover points: {hit} of {len(cover)} hit")
    if not cover:
        say("  NONE in the measured sources")
    groups = collections.OrderedDict()
    for (path, line, name), count in sorted(cover.items(), key=lambda item: (item[0][0], item[0][2])):
        group, _, point = name.rpartition(".")
        groups.setdefault((path, group), []).append((point, count))
    for (path, group), points in groups.items():
        text = ", ".join(f"{point} {count}" for point, count in points)
        say(f"  {os.path.basename(path)} {group}: {text}")
    holes = [(path, line, name) for (path, line, name), count in sorted(cover.items()) if not count]
    say()
    say(f"cover holes: {len(holes)}")
    for path, line, name in holes:
        say(f"  HOLE {path}:{line} {name}")

    # Check that every required point is in the data, so a lost group or build shows
    missing = []
    for pattern, point in required:
        if not any(fnmatch.fnmatch(path, pattern) and fnmatch.fnmatch(name, point)
                   for path, _, name in cover):
            missing.append((pattern, point))
    say()
    say(f"required cover points: {len(required)} patterns, {len(missing)} missing")
    for pattern, point in missing:
        say(f"  MISSING {pattern} {point}")

    missed = [row for row in rows if row["missed_lines"] or row["missed_branches"]]
    if missed and details:
        say()
        say("missed lines and branches")
        for row in missed:
            if row["missed_lines"]:
                say(f"  {row['file']}: lines {compress(row['missed_lines'])}")
            if row["missed_branches"]:
                say(f"  {row['file']}: branches " + " ".join(
                    f"{line}:{kind}" for line, kind in row["missed_branches"]))

    unmeasured = [row["file"] for row in rows
                  if not row["measured"] and not row["package"] and not row["structural"]]
    low = [row["file"] for row in measured if below_target(row)]
    met = (percent(line_hit, line_total) >= TARGET and percent(branch_hit, branch_total) >= TARGET
           and line_total > 0 and not unmeasured and not low)
    say()
    for path in low:
        say(f"BELOW TARGET {path}, under {TARGET:.0f}% of its lines or branches")
    for path in unmeasured:
        say(f"NOT MEASURED {path}")
    say(f"line coverage {percent(line_hit, line_total):.1f}%, "
        f"branch coverage {percent(branch_hit, branch_total):.1f}%, "
        f"{'target met in every file' if met else 'TARGET NOT MET'}")
    if holes:
        say(f"COVER HOLES, {len(holes)} point{'' if len(holes) == 1 else 's'} not hit")
    if missing or not cover:
        say(f"COVER POINTS MISSING, {len(missing)} required pattern{'' if len(missing) == 1 else 's'} "
            f"not in the data")
    if disproved:
        say(f"EXCLUSION WRONG, {len(disproved)} excluded cover "
            f"point{' was' if len(disproved) == 1 else 's were'} hit")
    return met and not disproved and not holes and not missing and bool(cover)


def report(merged, out_path, built=(), exclusions="dv/coverage/exclusions.txt", details=True,
           required="dv/coverage/required.txt"):
    """Write the report of a merged data file; built lists the sources of passing builds."""
    rules = load_exclusions(os.path.join(ROOT, exclusions))
    needed = load_required(os.path.join(ROOT, required))
    rows, cover = summarize(read_points(merged), rtl_file_list(ROOT), rules, ROOT, set(built))
    with open(out_path, "w") as out:
        return write_report(out, rows, cover, rules, details, needed)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged", help="merged coverage data")
    parser.add_argument("--out", default="build/coverage/report.txt")
    parser.add_argument("--built", default="", help="file of the sources of passing builds, one a line")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--required", default="dv/coverage/required.txt")
    parser.add_argument("--details", action="store_true", help="list every missed line and branch")
    options = parser.parse_args()
    built = open(options.built).read().split() if options.built else []
    return 0 if report(options.merged, options.out, built, options.exclusions, options.details,
                       options.required) else 1


if __name__ == "__main__":
    sys.exit(main())
