#!/usr/bin/env python3
"""Draw and run one-line RTL mutants. These are deliberate test bugs."""

import argparse
import concurrent.futures as futures
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.csv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "note"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"),
    (r"\^", "&"),
    (r"~", ""),
    (r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|full|empty|busy|fail|stop|grant|pop|push|done|credit|ack|seq|lock)\b|_valid|_ready|_state|_pop|_push|_done|_fail|_grant")


def units():
    return {
        "lane": "rtl/link/jpm_lane*.sv",
        "ltsm": "rtl/link/jpm_ltsm*.sv",
        "frx": "rtl/link/jpm_frx*.sv",
        "ftx": "rtl/link/jpm_ftx*.sv",
        "msg": "rtl/core/jpm_msg*.sv",
        "dec": "rtl/core/jpm_dec*.sv",
        "trk": "rtl/core/jpm_trk*.sv",
        "mem": "rtl/core/jpm_mem*.sv",
        "ecc": "rtl/core/jpm_ecc*.sv",
        "scrub": "rtl/core/jpm_scrub*.sv",
        "csr": "rtl/core/jpm_csr*.sv",
        "coh": "rtl/core/jpm_coh*.sv",
    }


def changed_lines(relative, since):
    """Line numbers of a file that are new or changed since a revision, None for every line."""
    result = subprocess.run(["git", "diff", "-U0", "--no-color", since, "--", relative],
                            cwd=ROOT, capture_output=True, text=True, check=True)
    if not result.stdout:
        return set()
    if re.search(r"^new file mode", result.stdout, re.M):
        return None
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        length = 1 if count == "" else int(count)
        numbers.update(range(int(start), int(start) + length))
    return numbers


def follow(relative, number, since):
    """Line number in the work tree of a file's line `number` at revision `since`, or None
    where that line was changed or removed since."""
    result = subprocess.run(["git", "diff", "-U0", "--no-color", since, "--", relative],
                            cwd=ROOT, capture_output=True, text=True, check=True)
    shift = 0
    for old_start, old_count, new_start, new_count in re.findall(
            r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        old_start = int(old_start)
        old_count = 1 if old_count == "" else int(old_count)
        new_count = 1 if new_count == "" else int(new_count)
        # A pure insertion is placed after its old line, a change covers its old lines
        first = old_start + 1 if old_count == 0 else old_start
        if number < first:
            break
        if old_count and number < old_start + old_count:
            return None
        shift += new_count - old_count
    return number + shift


def spread(count, names):
    """Deal the rows over the named units in turn, and alternate control and data over them."""
    shares = {name: count // len(names) + (1 if index < count % len(names) else 0)
              for index, name in enumerate(names)}
    plan = []
    turn = 0
    for name in names:
        for _ in range(shares[name]):
            plan.append((name, "control" if turn % 2 == 0 else "data"))
            turn += 1
    return plan


def candidate_lines(path):
    """Lines of logic outside assertions, comments and declarations."""
    lines = []
    in_assertions = False
    for number, text in enumerate(open(path), 1):
        stripped = text.strip()
        if stripped.startswith("// Assertions"):
            in_assertions = True
        if in_assertions or not stripped or stripped.startswith("//"):
            continue
        if re.match(r"(input|output|logic|localparam|parameter|typedef|import|module|endmodule|`)", stripped):
            continue
        if "assert" in stripped or "$" in stripped:
            continue
        code = stripped.split("//")[0]
        if mutate(code) is None:
            continue
        lines.append((number, text.rstrip("\n")))
    return lines


def mutate(text):
    """Apply the first operator of the fixed list that matches."""
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():] + sep + comment
    return None


def draw(args):
    import glob
    if os.path.exists(TABLE) and not args.add:
        sys.exit("the table exists; later draws only add rows (use --add)")
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    names = args.units.split(",") if args.units else list(units())
    unknown = [name for name in names if name not in units()]
    if unknown:
        sys.exit("unknown units: " + " ".join(unknown))
    pool = {(name, kind): [] for name in names for kind in ("control", "data")}
    for unit in names:
        for path in sorted(glob.glob(os.path.join(ROOT, units()[unit]))):
            relative = os.path.relpath(path, ROOT)
            fresh = changed_lines(relative, args.since) if args.since else None
            for number, text in candidate_lines(path):
                if (relative, str(number)) in taken:
                    continue
                if fresh is not None and number not in fresh:
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pool[(unit, kind)].append(f"{unit}\t{relative}\t{number}")
    if args.since:
        print(f"lines new or changed since {args.since}: " + ", ".join(
            f"{unit} {len(pool[(unit, 'control')])} control {len(pool[(unit, 'data')])} data"
            for unit in names))

    # Ask for each group's share: per unit and kind when spread, else per kind over every unit
    if args.spread:
        plan = spread(args.count, names)
        groups = [((unit, kind), plan.count((unit, kind))) for unit in names
                  for kind in ("control", "data") if (unit, kind) in plan]
    else:
        kinds = (args.kind,) if args.kind else ("control", "data")
        groups = []
        for kind in kinds:
            if args.kind:
                need = args.count
            else:
                need = args.count // 2 if kind == "control" else args.count - args.count // 2
            groups.append((kind, need))
    picked = []
    for group, need in groups:
        if isinstance(group, tuple):
            kind = group[1]
            entries = pool[group]
        else:
            kind = group
            entries = [entry for (unit, each), found in pool.items() if each == kind
                       for entry in found]
        if len(entries) < need:
            sys.exit(f"only {len(entries)} {kind} lines to draw {need} from in {group}")
        source = "\n".join(entries) + "\n"
        result = subprocess.run(["shuf", "-n", str(need), f"--random-source={args.seed_file}"],
                                input=source, capture_output=True, text=True, check=True)
        for entry in result.stdout.strip().splitlines():
            unit, relative, number = entry.split("\t")
            picked.append((unit, relative, int(number), kind))
    next_id = max([int(r["id"][1:]) for r in rows], default=0) + 1
    for unit, relative, number, kind in picked:
        old = open(os.path.join(ROOT, relative)).read().splitlines()[number - 1]
        new = mutate(old)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": relative, "line": str(number),
                     "kind": kind, "old": old.strip(), "new": new.strip(), "test": "", "note": ""})
        next_id += 1
        print(f"drew M{next_id - 1:02d} {relative}:{number} ({kind})")
    write_table(rows)


TABLE_NOTE = ("# Deliberate test bugs: each row is a one-line fault that scripts/mutants.py applies to "
              "a copy of the tree, never to the product, and the test named must fail on it.\n")


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write(TABLE_NOTE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def locate(lines, row):
    """Find the drawn line, which edits above it may have moved by a few lines."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines)
               if text.strip() == row["old"] and abs(number - index) <= 20]
    if not matches:
        return None
    return min(matches, key=lambda number: abs(number - index))


def run_mutant(row, args):
    """Apply one mutant to a copy of the tree and run its test there."""
    work = tempfile.mkdtemp(prefix=f"mutant_{row['id']}_", dir=args.build)
    try:
        for folder in ("rtl", "dv", "scripts", "tools", "formal"):
            shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder))
        target = os.path.join(work, row["file"])
        lines = open(target).read().splitlines(keepends=True)
        index = locate(lines, row)
        if index is None:
            return row, "gone", f"{row['file']}:{row['line']} no longer holds the drawn text"
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        open(target, "w").writelines(lines)
        command = [sys.executable, os.path.join(work, "scripts", "run_tests.py"),
                   "--build", os.path.join(work, "build"), "--jobs", "1",
                   "--filter", row["test"], "--exact", "--no-known"]
        if args.sim:
            command += ["--sim", args.sim]
        result = subprocess.run(command, cwd=work, capture_output=True, text=True)
        log = result.stdout
        if "no test matched" in log:
            return row, "error", f"test {row['test']} not found"
        if "BUILD ERROR" in log:
            return row, "error", "does not build"
        if result.returncode == 0:
            return row, "survived", ""
        if "TIMEOUT after" in log:
            return row, "error", "wall-clock time-out, not a kill"
        # Count a kill only where the test ran and failed, so a build that fails with a
        # message the runner does not know is an error, not a kill
        sim_log = os.path.join(work, "build", row["test"], "sim.log")
        text = open(sim_log, errors="replace").read() if os.path.exists(sim_log) else ""
        if "TEST FAILED" not in text and "Scope:" not in text:
            return row, "error", "the test did not run"
        return row, "killed", ""
    finally:
        if not args.keep:
            shutil.rmtree(work, ignore_errors=True)


UNIT_TESTS = {
    "lane": ["lane_"], "ltsm": ["lane_"], "frx": ["flit_"], "ftx": ["flit_"],
    "msg": ["msg_"], "dec": ["dec_"], "csr": ["csr_"], "scrub": ["scrub_"],
    "trk": ["trk_"], "mem": ["mgr_"], "ecc": ["ecc_cases_", "ecc_unit_"], "coh": ["filter_"],
}


def unit_tests(unit):
    sys.path.insert(0, os.path.join(ROOT, "scripts"))
    from testlist import read_tests
    names = [name for name, _ in read_tests()]
    return [n for n in names for prefix in UNIT_TESTS[unit]
            if n.startswith(prefix) and "random_init" not in n and "double" not in n]


def find(args):
    """Record, for each mutant without one, the first unit test that kills it."""
    rows = read_table()
    pending = [r for r in rows if not r["test"] and not r["note"]]

    def search(row):
        for name in unit_tests(row["unit"]):
            trial = dict(row, test=name)
            _, state, _ = run_mutant(trial, args)
            if state == "killed":
                return row, name
        return row, ""

    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, name in pool.map(search, pending):
            row["test"] = name
            row["note"] = "" if name else "survived every unit test"
            print(f"{row['id']} {row['file']}:{row['line']} -> {name or 'SURVIVED'}", flush=True)
    write_table(rows)
    return 0


def run(args):
    rows = read_table()
    joined = set(args.units.split(",")) if args.units else None
    named = set(args.rows.split(",")) if args.rows else None
    chosen = [r for r in rows if (joined is None or r["unit"] in joined) and
              (named is None or r["id"] in named)]
    for row in chosen:
        if row["note"].startswith(("waived", "open", "equivalent")):
            print(f"not run  {row['id']} {row['note']}")
    selected = [r for r in chosen if not r["note"].startswith(("waived", "open", "equivalent"))]
    missing = [r["id"] for r in selected if not r["test"]]
    if missing:
        print("mutants without a test: " + " ".join(missing))
        return 1
    if not selected:
        print("no mutant selected")
        return 1
    print(f"running {len(selected)} mutants on {args.jobs} jobs (deliberate test bugs)", flush=True)
    outcome = {"killed": [], "survived": [], "gone": [], "error": []}
    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_mutant, row, args) for row in selected]
        for job in futures.as_completed(jobs):
            row, state, detail = job.result()
            outcome[state].append(row["id"])
            print(f"{state:8s} {row['id']} {row['file']}:{row['line']} by {row['test']} {detail}", flush=True)
    print(f"{len(outcome['killed'])} killed, {len(outcome['survived'])} survived, "
          f"{len(outcome['gone']) + len(outcome['error'])} errors")
    return 0 if not outcome["survived"] and not outcome["gone"] and not outcome["error"] else 1


def check(args):
    """Report every row whose drawn text is not at its recorded file and line."""
    rows = read_table()
    joined = set(args.units.split(",")) if args.units else None
    chosen = [r for r in rows if joined is None or r["unit"] in joined]
    moved = 0
    updated = 0
    for row in chosen:
        path = os.path.join(ROOT, row["file"])
        lines = open(path).read().splitlines() if os.path.exists(path) else []
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index].strip() == row["old"]:
            continue
        found = [number + 1 for number, text in enumerate(lines) if text.strip() == row["old"]]
        where = "lines " + ", ".join(map(str, found)) if found else "nowhere"
        print(f"moved    {row['id']} {row['file']}:{row['line']} holds other text, drawn text at {where}")
        moved += 1
        # Move the row where git shows its line went, else to the nearest line with its text
        if args.update and found:
            if args.since:
                nearest = follow(row["file"], index + 1, args.since)
                if nearest not in found:
                    print(f"changed  {row['id']} its line was changed or removed since {args.since}")
                    continue
            else:
                nearest = min(found, key=lambda number: abs(number - index - 1))
            print(f"updated  {row['id']} line {row['line']} -> {nearest}")
            row["line"] = str(nearest)
            updated += 1
    print(f"checked {len(chosen)} rows, {moved} not at their recorded line, {updated} updated")
    if updated:
        write_table(rows)
    return 1 if moved > updated else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed-file", default=os.path.join(ROOT, "dv", "mutants", "seed"))
    p_draw.add_argument("--add", action="store_true")
    p_draw.add_argument("--kind", choices=["control", "data"], default="")
    p_draw.add_argument("--since", default="",
                        help="draw only from lines new or changed since this revision")
    p_draw.add_argument("--units", default="", help="draw only from these units, in this order")
    p_draw.add_argument("--spread", action="store_true",
                        help="deal the rows over the units in turn, control and data alternating")
    p_find = sub.add_parser("find")
    p_find.add_argument("--sim", default=os.environ.get("SIM", ""))
    p_find.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    p_find.add_argument("--keep", action="store_true")
    p_find.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    p_run = sub.add_parser("run")
    p_run.add_argument("--units", default="")
    p_run.add_argument("--rows", default="", help="run only these rows, such as M33,M34")
    p_run.add_argument("--sim", default=os.environ.get("SIM", ""))
    p_run.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    p_run.add_argument("--keep", action="store_true")
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    p_check = sub.add_parser("check", help="every row's drawn text is at its file and line")
    p_check.add_argument("--units", default="")
    p_check.add_argument("--update", action="store_true",
                         help="move each row to the nearest line that holds its drawn text")
    p_check.add_argument("--since", default="",
                         help="with --update, follow each line through git diff from this revision, "
                              "at which the table's line numbers were right")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "check":
        return check(args)
    os.makedirs(args.build, exist_ok=True)
    return find(args) if args.command == "find" else run(args)


if __name__ == "__main__":
    sys.exit(main())
