#!/usr/bin/env python3
"""Simulator test runner"""

import argparse
import concurrent.futures as futures
import os
import re
import shlex
import sys
import time

from testlist import ROOT, Times, passed, read_known, read_tests, run, say


def tool_setting(name):
    """Read a variable of tools/tools.mk, so that the runner also works without make."""
    for line in open(os.path.join(ROOT, "tools", "tools.mk")):
        match = re.match(rf"\s*{name}\s*\??=\s*(.*)$", line)
        if match:
            return match.group(1).strip()
    return ""


def expand_random(words, fmt):
    """Turn '--random-init SEED:MODULE[,MODULE]' into the simulator's own options."""
    out = []
    index = 0
    while index < len(words):
        if words[index] != "--random-init":
            out.append(words[index])
            index += 1
            continue
        seed, _, modules = words[index + 1].partition(":")
        if not fmt or not modules:
            sys.exit("--random-init needs SEED:MODULE and a simulator format")
        for count, module in enumerate(modules.split(",")):
            expanded = shlex.split(fmt.format(seed=seed, module=module))
            out += expanded if count == 0 else expanded[1:]
        index += 2
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default="")
    parser.add_argument("--random-fmt", default="",
                        help="simulator options for a random initial state, with {seed} and {module}")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--filter", default="")
    parser.add_argument("--exact", action="store_true", help="the filter is a whole test name")
    parser.add_argument("--no-known", action="store_true", help="a known issue fails like any test")
    options = parser.parse_args()

    os.chdir(ROOT)
    sim = shlex.split(options.sim or tool_setting("SIM"))
    random_fmt = options.random_fmt or tool_setting("SIM_RANDOM_FMT")
    known = {} if options.no_known else read_known(["dv/known_issues.list"])
    tests = read_tests(options.filter, options.exact)
    if not tests:
        say("no test matched")
        return 1
    build = os.path.abspath(options.build)
    times = Times(os.path.join(build, "times.json"))
    tests = times.longest_first(tests, key=lambda test: test)

    def run_test(test):
        name, words = test
        command = sim + expand_random(words, random_fmt)
        return (name,) + run(command, os.path.join(build, name, "sim.log"), options.timeout)

    say(f"test: {len(tests)} tests on {options.jobs} jobs, the longest first")
    started = time.monotonic()
    failed, known_failed, passing, results = [], [], [], {}
    with futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        jobs = [pool.submit(run_test, test) for test in tests]
        for job in futures.as_completed(jobs):
            name, code, output, seconds, cpu = job.result()
            log = os.path.join(build, name, "sim.log")
            ok = passed(code, output)
            if re.search(r"^\S+:\d+:(\d+:)? error:", output, re.MULTILINE):
                say(f"BUILD ERROR {name} {log}")
            if ok:
                state = "PASS (listed as known issue)" if name in known else "PASS"
                passing.append(name)
                results[name] = round(seconds, 1)
            elif name in known:
                state = "KNOWN " + known[name]
                known_failed.append(name)
            else:
                state = "FAIL"
                failed.append(name)
            elapsed = time.monotonic() - started
            say(f"{state:5s} {name} ({seconds:.0f} s, {cpu:.0f} s of processor, {elapsed:.0f} s in) {log}")
            if not ok and name not in known:
                say("\n".join("    " + line for line in output.strip().splitlines()[-15:]))
            for line in output.splitlines():
                if line.startswith("MEASURE"):
                    say("    " + line)
    times.save(results)

    say(f"known issues failing: {len(known_failed)}")
    say(f"{len(passing)} passed, {len(failed)} failed in {time.monotonic() - started:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
