#!/usr/bin/env python3
"""Run every proof task and mutant equivalence row in parallel"""

import argparse
import concurrent.futures
import importlib.util
import json
import os
import re
import signal
import subprocess
import sys
import threading
import time

# Put this Python first on the path, so that the script steps of each job
# (python3 sva_single.py) run in the same environment as this runner
ENV = dict(os.environ, PATH=os.path.dirname(sys.executable) + os.pathsep + os.environ.get("PATH", ""))

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
EQUIV = os.path.join(ROOT, "formal", "mutant", "equiv.py")

# Start these first when no earlier times are known, because they take longest
HEAVY = ["owner", "coh_filter", "replay", "equiv", "wbq"]
SUMMARY = re.compile(r"DONE \(|failed assertion|reached cover|successful proof|"
                     r"counterexample trace")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


# Read the sections of a job file as lists of lines
def sections(path):
    found = {}
    name = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip("\n")
            header = re.match(r"^\[(\w+)\]\s*$", line)
            if header:
                name = header.group(1)
                found.setdefault(name, [])
            elif name is not None and line.strip() and not line.startswith("#"):
                found[name].append(line)
    return found


# Apply the task tags of one option line ("task:", "~task:" or none)
def applies(line, task):
    tagged = re.match(r"^(~?)(\w+):\s*(.*)$", line)
    if tagged is None:
        return line.strip()
    negate, tag, rest = tagged.groups()
    if (tag == task) != bool(negate):
        return rest.strip()
    return None


# Mode, depth and engine of one task, for the report
def kind(options, engines, task):
    settings = {"mode": "?", "depth": "20"}
    for line in options:
        setting = applies(line, task)
        if setting:
            key, _, value = setting.partition(" ")
            settings[key] = value.strip()
    engine = " ".join(filter(None, (applies(line, task) for line in engines)))
    mode = settings["mode"]
    if mode == "prove" and engine.startswith("abc pdr"):
        return "prove, PDR"
    if mode == "prove":
        return f"prove, k-induction depth {settings['depth']}"
    if mode == "bmc":
        return f"bounded to {settings['depth']} cycles"
    if mode == "cover":
        return f"cover to {settings['depth']} cycles"
    return mode


# One entry for every task of every job, and one for every equivalence row
def collect(jobs, build, sby, yosys, with_equiv):
    items = []
    for path in jobs:
        job = os.path.splitext(os.path.basename(path))[0]
        parts = sections(path)
        tasks = [line.split()[0] for line in parts.get("tasks", [])] or [None]
        for task in tasks:
            name = f"{job}_{task}" if task else job
            # Tasks of one job get folders of their own, because sby's status database
            # in a shared folder is not safe for tasks started at the same moment
            command = [sby, "-f", "--prefix", os.path.join(build, name, job),
                       os.path.basename(path)]
            if task:
                command.append(task)
            items.append({"name": name, "job": job, "command": command,
                          "folder": os.path.dirname(os.path.abspath(path)),
                          "kind": kind(parts.get("options", []), parts.get("engines", []), task)})
    if with_equiv:
        spec = importlib.util.spec_from_file_location("equiv", EQUIV)
        module = importlib.util.module_from_spec(spec)
        sys.path.insert(0, os.path.join(ROOT, "scripts"))
        sys.path.insert(0, os.path.join(ROOT, "formal"))
        spec.loader.exec_module(module)
        for row in sorted(module.ROWS):
            items.append({"name": f"equiv_{row}", "job": "equiv",
                          "command": [sys.executable, EQUIV, row, "--yosys", yosys,
                                      "--build", os.path.join(build, "equiv")],
                          "folder": ROOT, "kind": "equivalence, induction"})
    return items


# Longest first by the last run's times, else the known heavy jobs first
def order(items, times):
    def weight(item):
        if item["name"] in times:
            return -times[item["name"]]
        rank = HEAVY.index(item["job"]) if item["job"] in HEAVY else len(HEAVY)
        return -1000.0 * (len(HEAVY) - rank)
    return sorted(items, key=weight)


# Run one item under the time limit, its whole process group killed at the limit
def run(item, build, timeout):
    log_path = os.path.join(build, item["name"] + ".log")
    say(f"formal: start {item['name']} ({item['kind']})")
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        process = subprocess.Popen(item["command"], cwd=item["folder"], stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True, env=ENV)
        try:
            code = process.wait(timeout=timeout)
            result = "PASS" if code == 0 else f"FAIL (exit {code})"
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            result = f"FAIL (time limit of {timeout} s)"
    seconds = time.monotonic() - start
    with open(log_path, encoding="utf-8", errors="replace") as log:
        lines = [line.rstrip() for line in log
                 if SUMMARY.search(line) or line.startswith("equiv: ")]
    detail = "\n".join("    " + re.sub(r"^SBY [0-9:]+ (\[[^]]*\] )?", "", line)
                        for line in lines[-8:])
    say(f"formal: {item['name']} {result} in {seconds:.0f} s\n{detail}".rstrip())
    return item, result, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("jobs", nargs="*", help="job files, every formal/*/*.sby by default")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--parallel", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="seconds for each task")
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--no-equiv", action="store_true", help="leave out the mutant rows")
    args = parser.parse_args()

    jobs = args.jobs or sorted(
        os.path.join(folder, name)
        for folder, _, names in os.walk(os.path.join(ROOT, "formal"))
        for name in names if name.endswith(".sby"))
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    times_path = os.path.join(build, "times.json")
    times = {}
    if os.path.exists(times_path):
        with open(times_path, encoding="utf-8") as handle:
            times = json.load(handle)

    items = order(collect(jobs, build, args.sby, args.yosys, not args.no_equiv), times)
    say(f"formal: {len(items)} tasks on {args.parallel} parallel jobs, "
        f"{args.timeout} s limit each, logs in {build}")
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
        results = list(pool.map(lambda item: run(item, build, args.timeout), items))
    total = time.monotonic() - start

    for item, _, seconds in results:
        times[item["name"]] = round(seconds)
    with open(times_path, "w", encoding="utf-8") as handle:
        json.dump(times, handle, indent=1, sort_keys=True)

    say("formal: summary")
    for item, result, seconds in sorted(results, key=lambda entry: entry[0]["name"]):
        say(f"  {item['name']:<18} {result:<10} {seconds:6.0f} s  {item['kind']}")
    say(f"formal: all tasks in {total:.0f} s")
    failed = [item["name"] for item, result, _ in results if result != "PASS"]
    if failed:
        say(f"formal: FAILED: {' '.join(failed)}")
        sys.exit(1)
    say("formal: every proof passed")


if __name__ == "__main__":
    main()
