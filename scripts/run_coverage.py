#!/usr/bin/env python3
"""Coverage of the RTL over the test lists."""

import argparse
import collections
import concurrent.futures as futures
import fnmatch
import glob
import hashlib
import heapq
import itertools
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import load_known, load_tests  # noqa: E402

TARGET = 90.0
SOURCE_SUFFIXES = (".sv", ".svh", ".v", ".vh")


class Test:
    def __init__(self, name, args, listing):
        self.name = name
        self.listing = listing
        self.build_args = []
        self.top = ""
        self.plusargs = []
        self.seed = None
        self.random_seed = None
        self.problem = ""
        self.group = None
        self.state = "not run"
        self.seconds = 0.0
        self.cpu = 0.0
        self.log = ""
        self.data = ""
        self.folder = name
        self.split(args)

    def split(self, args):
        index = 0
        while index < len(args):
            word = args[index]
            following = args[index + 1] if index + 1 < len(args) else ""
            if word == "-f":
                self.build_args += [word, following]
                index += 2
                continue
            if word == "--top":
                self.top = following
                index += 2
                continue
            if word == "--seed":
                self.seed = following
                index += 2
                continue
            if word == "--random-init":
                self.random_seed = following.partition(":")[0]
                index += 2
                continue
            if word == "--two-state-module":
                index += 2
                continue
            if word.startswith("--two-state=random:"):
                self.random_seed = word.split(":", 1)[1]
            elif word.startswith(("+define+", "+incdir+", "-G")) or word.endswith(SOURCE_SUFFIXES):
                self.build_args.append(word)
            elif word.startswith("+"):
                self.plusargs.append(word)
            else:
                self.problem = f"option {word} has no coverage equivalent"
            index += 1
        if not self.top and not self.problem:
            self.problem = "no --top"


class Group:
    def __init__(self, top, build_args, root):
        self.top = top
        self.build_args = build_args
        digest = hashlib.sha1(" ".join([top] + build_args).encode()).hexdigest()[:8]
        self.name = f"{top}_{digest}"
        self.sources = list_sources(build_args, root)
        self.has_rtl = any(path.startswith("rtl/") for path in self.sources)
        self.tests = []
        self.built = False
        self.seconds = 0.0
        self.cpu = 0.0
        self.log = ""
        self.binary = ""


def list_sources(args, root):
    """Source files named by a test line, with its -f files opened."""
    sources = []
    index = 0
    while index < len(args):
        word = args[index]
        if word == "-f":
            path = args[index + 1]
            words = []
            full = os.path.join(root, path)
            if os.path.exists(full):
                for line in open(full):
                    line = line.split("//")[0].strip()
                    words += shlex.split(line)
            sources += list_sources(words, root)
            index += 2
            continue
        if word.endswith(SOURCE_SUFFIXES):
            sources.append(os.path.normpath(word))
        index += 1
    return sources


def run_command(command, timeout):
    """Run a command in its own process group, which a time-out ends as a whole.

    Returns the output, the exit code and the processor seconds of the command
    and its children, which stay meaningful on a loaded machine.
    """
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, errors="replace", start_new_session=True)
    expired = threading.Event()

    def stop():
        expired.set()
        os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, stop)
    timer.start()
    output = process.stdout.read()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    process.stdout.close()
    cpu = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        return output + f"\nTIMEOUT after {timeout} s\n", -1, cpu
    return output, process.returncode, cpu


def expected_cycles(test):
    """Cycle budget of a test, from its watchdog plusarg, to start long tests first."""
    for word in test.plusargs:
        if word.startswith("+max_cycles="):
            return int(word.split("=", 1)[1])
    return 0


def build_group(group, options, folder):
    """Compile one testbench top once for all of its tests."""
    target = os.path.join(folder, "obj", group.name)
    os.makedirs(target, exist_ok=True)
    group.log = os.path.join(target, "build.log")
    command = (shlex.split(options.compile) + ["--top-module", group.top, "--Mdir", target,
                                               "-o", "Vsim"] + group.build_args)
    start = time.time()
    output, code, group.cpu = run_command(command, options.build_timeout)
    with open(group.log, "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in command) + "\n" + output)
    group.seconds = time.time() - start
    group.binary = os.path.join(target, "Vsim")
    group.built = code == 0 and os.path.exists(group.binary)
    return group


def run_test(test, group, options, folder):
    """Run one test binary and keep its coverage data if it passes."""
    target = os.path.join(folder, "run", test.folder)
    os.makedirs(target, exist_ok=True)
    test.log = os.path.join(target, "sim.log")
    data = os.path.join(target, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    command = [group.binary] + test.plusargs
    if test.seed is not None:
        command += shlex.split(options.seed_fmt.format(seed=test.seed))
    if test.random_seed is not None:
        command += shlex.split(options.random_fmt.format(seed=test.random_seed))
    command += shlex.split(options.data_fmt.format(file=data))
    start = time.time()
    output, code, test.cpu = run_command(command, options.timeout)
    with open(test.log, "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in command) + "\n" + output)
    test.seconds = time.time() - start
    passed = code == 0 and "TEST PASSED" in output and "TEST FAILED" not in output
    if passed and os.path.exists(data):
        test.state = "pass"
        test.data = data
    elif "TIMEOUT after" in output:
        test.state = "timeout"
    else:
        test.state = f"fail (exit {code})"
    if test.state != "pass" and test.name in options.known:
        test.state = f"known issue, {test.state}"
    return test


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


def load_exclusions(path):
    rules = []
    if not os.path.exists(path):
        return rules
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 5 or fields[3] not in ("line", "branch", "all") or not fields[4]:
            sys.exit(f"{path}:{number}: expected 'files | from | to | line|branch|all | reason'")
        rules.append({"where": f"{os.path.basename(path)}:{number}", "files": fields[0],
                      "from": fields[1], "to": fields[2], "kind": fields[3], "reason": fields[4],
                      "lines": 0, "branches": 0})
    return rules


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
    files = []
    for line in open(os.path.join(root, "rtl", "jpm.f")):
        line = line.split("//")[0].strip()
        if line.endswith(SOURCE_SUFFIXES):
            files.append(os.path.normpath(line))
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


def write_report(out, rows, cover, rules, groups, tests, seconds, options):
    def say(text=""):
        print(text)
        out.write(text + "\n")

    say(f"coverage of rtl/ over {sum(1 for t in tests if t.state == 'pass')} passing tests, "
        f"target {TARGET:.0f}% of lines and branches")
    say()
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
        say(f"{row['file']:38s} {file_figures(row)}")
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
    line_hit = sum(u[0] for u in units.values())
    line_total = sum(u[1] for u in units.values())
    branch_hit = sum(u[2] for u in units.values())
    branch_total = sum(u[3] for u in units.values())
    say(f"{'total':38s} {line_hit:6d}/{line_total:<6d} {percent(line_hit, line_total):6.1f} "
        f"{branch_hit:6d}/{branch_total:<6d} {percent(branch_hit, branch_total):6.1f}")

    say()
    say("exclusions")
    for rule in rules:
        say(f"  {rule['where']}: {rule['files']} excluded {rule['lines']} lines and "
            f"{rule['branches']} branches ({rule['reason']})")
    if not rules:
        say("  none")

    # Cover points by group, then the holes
    say()
    hit = sum(1 for count in cover.values() if count)
    say(f"cover points: {hit} of {len(cover)} hit")
    if not cover:
        say("  NONE in the measured sources")
    groups_seen = collections.OrderedDict()
    for (path, line, name), count in sorted(cover.items(), key=lambda item: (item[0][0], item[0][2])):
        group, _, point = name.rpartition(".")
        groups_seen.setdefault((path, group), []).append((point, count))
    for (path, group), points in groups_seen.items():
        text = ", ".join(f"{point} {count}" for point, count in points)
        say(f"  {os.path.basename(path)} {group}: {text}")
    holes = [(path, line, name) for (path, line, name), count in sorted(cover.items()) if not count]
    say()
    say(f"cover holes: {len(holes)}")
    for path, line, name in holes:
        say(f"  HOLE {path}:{line} {name}")

    say()
    say("builds")
    for group in groups:
        if not group.has_rtl:
            state = "skipped, no RTL"
        else:
            state = "built" if group.built else f"BUILD FAILED, see {group.log}"
        say(f"  {group.name}: {state} in {group.seconds:.0f} s ({group.cpu:.0f} s of processor), "
            f"{len(group.tests)} tests")

    say()
    say("test run times")
    timed = sorted((t for t in tests if t.seconds), key=lambda t: -t.seconds)
    for test in timed:
        say(f"  {test.seconds:7.1f} s ({test.cpu:7.1f} s of processor) {test.name} ({test.state})")

    bad = [t for t in tests if t.state not in ("pass", "skipped, no RTL")
           and not t.state.startswith("known issue")]
    known = [t for t in tests if t.state.startswith("known issue")]
    say()
    say("known issues left out of the figures")
    for test in known:
        say(f"  {test.name}: {test.state} {test.log} ({options.known[test.name]})")
    if not known:
        say("  none")
    say()
    say("tests not counted")
    for test in bad:
        reason = test.problem or test.state
        say(f"  {test.name}: {reason} {test.log}")
    if not bad:
        say("  none")

    missed = [row for row in rows if row["missed_lines"] or row["missed_branches"]]
    if missed and options.details:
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
    met = (percent(line_hit, line_total) >= TARGET and percent(branch_hit, branch_total) >= TARGET
           and line_total > 0 and not unmeasured)
    say()
    say(f"run time {seconds:.0f} s on {options.jobs} jobs")
    say(f"line coverage {percent(line_hit, line_total):.1f}%, "
        f"branch coverage {percent(branch_hit, branch_total):.1f}%, "
        f"{'target met' if met else 'TARGET NOT MET'}")
    return met and not bad


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(),
                        help="builds and tests run at once")
    parser.add_argument("--compile", required=True,
                        help="command that builds a test binary with coverage")
    parser.add_argument("--merge", required=True, help="command that merges coverage data")
    parser.add_argument("--seed-fmt", required=True, help="run options for the seed, with {seed}")
    parser.add_argument("--random-fmt", required=True,
                        help="run options for a random initial state, with {seed}")
    parser.add_argument("--data-fmt", required=True,
                        help="run option naming the coverage data file, with {file}")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--known", action="append", default=[],
                        help="list of tests whose failure does not fail the run, one a line with "
                             "its reason (dv/known_issues.list unless given, and repeatable)")
    parser.add_argument("--subset", default="", help="file of test names to run, one a line")
    parser.add_argument("--filter", default="", help="run only tests whose name contains this")
    parser.add_argument("--skip-top", action="append", default=[],
                        help="leave out every test of this testbench top")
    parser.add_argument("--skip-test", action="append", default=[],
                        help="leave out this test, which the report then names")
    parser.add_argument("--build-slots", type=int, default=0,
                        help="builds at once, each on --jobs cores (a quarter of --jobs by default)")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--details", action="store_true", help="list every missed line and branch")
    options = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    os.chdir(root)
    known = {}
    for path in options.known or ["dv/known_issues.list"]:
        if not os.path.exists(path):
            sys.exit(f"known issue list {path} not found")
        known.update(load_known(path))
    options.known = known
    folder = os.path.abspath(options.build)
    os.makedirs(folder, exist_ok=True)
    started = time.time()

    # Read the test lists
    tests = [Test(name, args, listing) for name, args, listing in load_tests(root)]
    if options.subset:
        wanted = {line.split("#")[0].strip() for line in open(options.subset)} - {""}
        unknown = wanted - {t.name for t in tests}
        if unknown:
            sys.exit("subset names unknown tests: " + " ".join(sorted(unknown)))
        tests = [t for t in tests if t.name in wanted]
    if options.filter:
        tests = [t for t in tests if options.filter in t.name]
    skipped = [t.name for t in tests if t.top in options.skip_top]
    if skipped:
        print(f"coverage: leaving out {len(skipped)} tests of " + " ".join(options.skip_top))
        tests = [t for t in tests if t.top not in options.skip_top]
    unknown = set(options.skip_test) - {t.name for t in tests}
    if unknown:
        sys.exit("skip names unknown tests: " + " ".join(sorted(unknown)))
    if options.skip_test:
        print("coverage: leaving out " + " ".join(sorted(options.skip_test)), flush=True)
        tests = [t for t in tests if t.name not in options.skip_test]
    if not tests:
        sys.exit("no test selected")

    # Give tests of one name their own folders
    seen = collections.Counter()
    for test in tests:
        seen[test.name] += 1
        test.folder = test.name if seen[test.name] == 1 else f"{test.name}__{seen[test.name]}"
        if seen[test.name] > 1:
            print(f"coverage: test name {test.name} appears more than once", flush=True)

    # Group the tests by testbench build
    groups = collections.OrderedDict()
    for test in tests:
        if test.problem:
            test.state = "not run"
            continue
        key = (test.top, tuple(test.build_args))
        if key not in groups:
            groups[key] = Group(test.top, test.build_args, root)
        test.group = groups[key]
        test.group.tests.append(test)
    groups = list(groups.values())
    for group in groups:
        if not group.has_rtl:
            for test in group.tests:
                test.state = "skipped, no RTL"
    wanted_groups = [g for g in groups if g.has_rtl]
    wanted_groups.sort(key=lambda g: -len(g.sources))
    print(f"coverage: {len(tests)} tests in {len(wanted_groups)} builds on {options.jobs} jobs",
          flush=True)

    # Build each testbench once, the largest first, then run its tests, the longest first
    durations_file = os.path.join(folder, "durations.json")
    durations = {}
    if os.path.exists(durations_file):
        with open(durations_file) as handle:
            durations = json.load(handle)
    order = itertools.count()
    build_queue = list(wanted_groups)
    test_queue = []
    running = {}
    building = 0
    build_slots = options.build_slots or max(1, options.jobs // 4)
    print(f"coverage: at most {build_slots} builds at once", flush=True)
    with futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        while build_queue or test_queue or running:
            while len(running) < options.jobs:
                if build_queue and building < build_slots:
                    group = build_queue.pop(0)
                    running[pool.submit(build_group, group, options, folder)] = group
                    building += 1
                elif test_queue:
                    _, _, test = heapq.heappop(test_queue)
                    running[pool.submit(run_test, test, test.group, options, folder)] = test
                else:
                    break
            done, _ = futures.wait(running, return_when=futures.FIRST_COMPLETED)
            for job in done:
                item = running.pop(job)
                if isinstance(item, Group):
                    building -= 1
                    group = job.result()
                    state = "built" if group.built else f"BUILD FAILED ({group.log})"
                    print(f"coverage: {state} {group.name} in {group.seconds:.0f} s "
                          f"({group.cpu:.0f} s of processor)", flush=True)
                    for test in group.tests:
                        if group.built:
                            expected = durations.get(test.name, expected_cycles(test) / 1e4)
                            heapq.heappush(test_queue, (-expected, next(order), test))
                        else:
                            test.state = "build failed"
                else:
                    test = job.result()
                    print(f"coverage: {test.state:5s} {test.name} ({test.seconds:.0f} s)",
                          flush=True)

    # Keep the run times to order the next run
    for test in tests:
        if test.state == "pass":
            durations[test.name] = round(test.seconds, 1)
    with open(durations_file, "w") as handle:
        json.dump(durations, handle, indent=1, sort_keys=True)

    # Merge the data of the passing tests
    data = [t.data for t in tests if t.state == "pass"]
    merged = os.path.join(folder, "merged.dat")
    info = os.path.join(folder, "merged.info")
    if not data:
        print("coverage: no passing test left any coverage data")
        return 1
    list_file = os.path.join(folder, "merged.list")
    with open(list_file, "w") as handle:
        handle.write("\n".join(data) + "\n")
    print(f"coverage: merging {len(data)} data files", flush=True)
    for command in (shlex.split(options.merge) + ["--write", merged] + data,
                    shlex.split(options.merge) + ["--write-info", info, merged]):
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True)
        if result.returncode:
            print(result.stdout)
            print("coverage: merge failed")
            return 1

    # Report per file and unit
    rules = load_exclusions(options.exclusions)
    # A file of a passing build with no points holds only instances and plain
    # assignments, which Verilator does not instrument
    built = set()
    for group in groups:
        if any(test.state == "pass" for test in group.tests):
            built.update(group.sources)
    rows, cover = summarize(read_points(merged), rtl_file_list(root), rules, root, built)
    with open(os.path.join(folder, "report.txt"), "w") as out:
        ok = write_report(out, rows, cover, rules, groups, tests, time.time() - started, options)
    print(f"coverage: report in {os.path.join(options.build, 'report.txt')}, "
          f"annotated data in {os.path.relpath(info, root)}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
