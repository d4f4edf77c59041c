#!/usr/bin/env python3
"""Coverage runner under Verilator"""

import argparse
import collections
import concurrent.futures as futures
import hashlib
import os
import shlex
import subprocess
import sys
import time

from coverage_report import SOURCE_SUFFIXES, report
from testlist import ROOT, Times, passed, read_known, read_tests, run, say


def split_line(words):
    """Split a test line into its build options and its run options."""
    build, plusargs, seed, random_seed, top = [], [], None, None, ""
    index = 0
    while index < len(words):
        word = words[index]
        following = words[index + 1] if index + 1 < len(words) else ""
        if word in ("-f", "--top", "--seed", "--random-init", "--two-state-module"):
            if word == "-f":
                build += [word, following]
            top = following if word == "--top" else top
            seed = following if word == "--seed" else seed
            if word == "--random-init":
                random_seed = following.partition(":")[0]
            index += 2
            continue
        if word.startswith("--two-state=random:"):
            random_seed = word.split(":", 1)[1]
        elif word.startswith(("+define+", "+incdir+", "-G")) or word.endswith(SOURCE_SUFFIXES):
            build.append(word)
        elif word.startswith("+"):
            plusargs.append(word)
        else:
            sys.exit(f"coverage: option {word} has no equivalent under Verilator")
        index += 1
    if not top:
        sys.exit("coverage: a test line has no --top")
    return top, build, plusargs, seed, random_seed


def sources(words):
    """Source files of a test line, with its -f files opened."""
    found = []
    index = 0
    while index < len(words):
        if words[index] == "-f":
            listed = []
            for line in open(os.path.join(ROOT, words[index + 1])):
                listed += shlex.split(line.split("//")[0])
            found += sources(listed)
            index += 2
            continue
        if words[index].endswith(SOURCE_SUFFIXES):
            found.append(os.path.normpath(words[index]))
        index += 1
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build-slots", type=int, default=0,
                        help="builds at once, a quarter of --jobs by default")
    parser.add_argument("--compile", required=True, help="command that builds a binary with coverage")
    parser.add_argument("--merge", required=True, help="command that merges coverage data")
    parser.add_argument("--seed-fmt", required=True, help="run options of the seed, with {seed}")
    parser.add_argument("--random-fmt", required=True,
                        help="run options of a random initial state, with {seed}")
    parser.add_argument("--data-fmt", required=True, help="run option of the data file, with {file}")
    parser.add_argument("--known", action="append", default=[], help="known issue list, repeatable")
    parser.add_argument("--skip-test", action="append", default=[], help="leave this test out")
    parser.add_argument("--filter", default="")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--build-timeout", type=int, default=5400)
    parser.add_argument("--details", action="store_true", help="list every missed line and branch")
    options = parser.parse_args()

    os.chdir(ROOT)
    known = read_known(options.known or ["dv/known_issues.list"])
    folder = os.path.abspath(options.build)
    times = Times(os.path.join(folder, "times.json"))
    started = time.monotonic()

    # Read the tests and leave out the skipped ones
    tests = read_tests(options.filter)
    unknown = set(options.skip_test) - {name for name, _ in read_tests()}
    if unknown:
        sys.exit("coverage: skip names unknown tests: " + " ".join(sorted(unknown)))
    if options.skip_test:
        say("coverage: leaving out " + " ".join(sorted(options.skip_test)))
    tests = [test for test in tests if test[0] not in options.skip_test]

    # Group the tests by build, and drop the builds that hold no RTL
    groups = collections.OrderedDict()
    for name, words in tests:
        top, build, plusargs, seed, random_seed = split_line(words)
        key = (top, tuple(build))
        if key not in groups:
            digest = hashlib.sha1(" ".join([top] + build).encode()).hexdigest()[:8]
            groups[key] = {"name": f"{top}_{digest}", "top": top, "build": build,
                           "sources": sources(build), "tests": []}
        run_words = list(plusargs)
        if seed is not None:
            run_words += shlex.split(options.seed_fmt.format(seed=seed))
        if random_seed is not None:
            run_words += shlex.split(options.random_fmt.format(seed=random_seed))
        groups[key]["tests"].append((name, run_words, words))
    empty = [g for g in groups.values() if not any(s.startswith("rtl/") for s in g["sources"])]
    for group in empty:
        say(f"coverage: not built, no RTL: {group['name']} ({len(group['tests'])} tests)")
    groups = sorted((g for g in groups.values() if g not in empty), key=lambda g: -len(g["sources"]))
    slots = options.build_slots or max(1, options.jobs // 4)
    say(f"coverage: {sum(len(g['tests']) for g in groups)} tests in {len(groups)} builds, "
        f"{options.jobs} jobs, at most {slots} builds at once")

    def build(group):
        target = os.path.join(folder, "obj", group["name"])
        command = shlex.split(options.compile) + ["--top-module", group["top"], "--Mdir", target,
                                                  "-o", "Vsim"] + group["build"]
        code, _, seconds, cpu = run(command, os.path.join(target, "build.log"), options.build_timeout)
        group["binary"] = os.path.join(target, "Vsim")
        return code == 0 and os.path.exists(group["binary"]), seconds, cpu

    def run_test(group, name, run_words):
        target = os.path.join(folder, "run", name)
        data = os.path.join(target, "coverage.dat")
        if os.path.exists(data):
            os.remove(data)
        command = [group["binary"]] + run_words + shlex.split(options.data_fmt.format(file=data))
        code, output, seconds, cpu = run(command, os.path.join(target, "sim.log"), options.timeout)
        ok = passed(code, output) and os.path.exists(data)
        state = "pass" if ok else "timeout" if code == -1 else f"fail (exit {code})"
        return name, state, data, seconds, cpu

    # Build the largest testbenches first and queue each test as its build ends, the
    # longest first, so that free jobs run tests while the builds go on
    results, built_sources, durations, build_cpu = {}, set(), {}, []
    pending_builds, queued, running = list(groups), [], {}
    with futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        while pending_builds or queued or running:
            while len(running) < options.jobs:
                building = sum(1 for kind, _ in running.values() if kind == "build")
                if pending_builds and building < slots:
                    group = pending_builds.pop(0)
                    running[pool.submit(build, group)] = ("build", group)
                elif queued:
                    group, name, run_words = queued.pop(0)
                    running[pool.submit(run_test, group, name, run_words)] = ("test", group)
                else:
                    break
            done, _ = futures.wait(running, return_when=futures.FIRST_COMPLETED)
            for job in done:
                kind, group = running.pop(job)
                elapsed = time.monotonic() - started
                if kind == "build":
                    ok, seconds, cpu = job.result()
                    build_cpu.append(cpu)
                    say(f"coverage: {'built' if ok else 'BUILD FAILED'} {group['name']} in "
                        f"{seconds:.0f} s, {cpu:.0f} s of processor ({elapsed:.0f} s in)")
                    for name, run_words, words in group["tests"]:
                        if ok:
                            queued.append((group, name, run_words))
                        else:
                            results[name] = ("build failed", "", 0, 0)
                    queued = times.longest_first(queued, key=lambda item: (item[1], item[2]))
                    continue
                name, state, data, seconds, cpu = job.result()
                if state != "pass" and name in known:
                    state = f"known issue, {state}"
                if state == "pass":
                    built_sources.update(group["sources"])
                    durations[name] = round(seconds, 1)
                results[name] = (state, data, seconds, cpu)
                say(f"coverage: {state} {name} ({seconds:.0f} s, {cpu:.0f} s of processor, "
                    f"{elapsed:.0f} s in)")
    times.save(durations)

    # Merge the data of the passing tests
    data = [entry[1] for entry in results.values() if entry[0] == "pass"]
    if not data:
        say("coverage: no passing test left any data")
        return 1
    merged = os.path.join(folder, "merged.dat")
    say(f"coverage: merging {len(data)} data files")
    for command in (shlex.split(options.merge) + ["--write", merged] + data,
                    shlex.split(options.merge) + ["--write-info", merged[:-3] + "info", merged]):
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode:
            say(result.stdout + "\ncoverage: merge failed")
            return 1

    # Report the figures, then every test that did not count
    say(f"coverage: {len(data)} passing tests, report in {os.path.join(options.build, 'report.txt')}")
    met = report(merged, os.path.join(folder, "report.txt"), built_sources, details=options.details)
    bad = sorted(name for name, entry in results.items()
                 if entry[0] != "pass" and not entry[0].startswith("known issue"))
    for name, entry in sorted(results.items()):
        if entry[0].startswith("known issue"):
            say(f"coverage: left out, {entry[0]}: {name} ({known[name]})")
    for name in bad:
        say(f"coverage: FAILED {name}: {results[name][0]}, log in {options.build}/run/{name}")
    cpu = sum(entry[3] for entry in results.values())
    say(f"coverage: {len(results)} tests in {time.monotonic() - started:.0f} s, "
        f"{cpu:.0f} s of processor in the tests and {sum(build_cpu):.0f} s in {len(build_cpu)} builds")
    return 0 if met and not bad else 1


if __name__ == "__main__":
    sys.exit(main())
