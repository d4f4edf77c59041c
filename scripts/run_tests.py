#!/usr/bin/env python3
"""Run the simulation tests listed in dv/**/tests.list."""

import argparse
import concurrent.futures as futures
import glob
import os
import re
import shlex
import subprocess
import sys
import time


def tool_setting(root, name):
    """Read a variable of tools/tools.mk, so the runner works without make."""
    path = os.path.join(root, "tools", "tools.mk")
    for line in open(path):
        match = re.match(rf"\s*{name}\s*\??=\s*(.*)$", line)
        if match:
            return match.group(1).strip()
    return ""


def load_known(path):
    known = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def expand_random(args, fmt):
    """Turn '--random-init SEED:MODULE[,MODULE]' into the simulator's own options."""
    out = []
    index = 0
    while index < len(args):
        if args[index] == "--random-init":
            seed, _, modules = args[index + 1].partition(":")
            if not fmt or not modules:
                raise ValueError("--random-init needs SEED:MODULE and a simulator format")
            words = []
            for count, module in enumerate(modules.split(",")):
                text = fmt.format(seed=seed, module=module)
                words += shlex.split(text) if count == 0 else shlex.split(text)[1:]
            out += words
            index += 2
        else:
            out.append(args[index])
            index += 1
    return out


def load_tests(root):
    tests = []
    for path in sorted(glob.glob(os.path.join(root, "dv", "**", "tests.list"), recursive=True)):
        for number, line in enumerate(open(path), 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, sep, args = line.partition(":")
            if not sep:
                sys.exit(f"{path}:{number}: expected 'name: simulator arguments'")
            tests.append((name.strip(), shlex.split(args), path))
    return tests


def run_one(sim, name, args, build, timeout):
    folder = os.path.join(build, name)
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "sim.log")
    start = time.time()
    command = shlex.split(sim) + args
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=timeout, text=True)
        output = result.stdout
        code = result.returncode
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode(errors="replace") if isinstance(error.stdout, bytes) else (error.stdout or "")
        output += f"\nTIMEOUT after {timeout} s\n"
        code = -1
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n" + output)
    passed = code == 0 and "TEST PASSED" in output and "TEST FAILED" not in output
    built = not re.search(r"^\S+:\d+:(\d+:)? error:", output, re.MULTILINE)
    return name, passed, built, time.time() - start, log, output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default=os.environ.get("SIM", ""))
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--random-fmt", default=os.environ.get("SIM_RANDOM_FMT", ""),
                        help="simulator options for a random initial state, with {seed} and {module}")
    parser.add_argument("--filter", default="")
    parser.add_argument("--exact", action="store_true", help="the filter is a whole test name")
    parser.add_argument("--no-known", action="store_true", help="a known issue fails like any test")
    options = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    os.chdir(root)
    options.sim = options.sim or tool_setting(root, "SIM")
    options.random_fmt = options.random_fmt or tool_setting(root, "SIM_RANDOM_FMT")
    known = {} if options.no_known else load_known(os.path.join(root, "dv", "known_issues.list"))
    if options.exact:
        tests = [t for t in load_tests(root) if t[0] == options.filter]
    else:
        tests = [t for t in load_tests(root) if options.filter in t[0]]
    if not tests:
        print("no test matched")
        return 1

    names = [t[0] for t in tests]
    duplicates = {n for n in names if names.count(n) > 1}
    if duplicates:
        print("duplicate test names: " + " ".join(sorted(duplicates)))
        return 1

    try:
        tests = [(n, expand_random(a, options.random_fmt), p) for n, a, p in tests]
    except ValueError as error:
        print(f"cannot expand a test line: {error}")
        return 1

    print(f"running {len(tests)} tests on {options.jobs} jobs", flush=True)
    failed, known_failed, passed = [], [], []
    with futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        jobs = [pool.submit(run_one, options.sim, n, a, options.build, options.timeout)
                for n, a, _ in tests]
        for job in futures.as_completed(jobs):
            name, ok, built, seconds, log, output = job.result()
            if not built:
                print(f"BUILD ERROR {name} {log}", flush=True)
            if ok:
                state = "PASS" if name not in known else "PASS (listed as known issue)"
                passed.append(name)
            elif name in known:
                state = "KNOWN " + known[name]
                known_failed.append(name)
            else:
                state = "FAIL"
                failed.append(name)
            print(f"{state:5s} {name} ({seconds:.0f} s) {log}", flush=True)
            if not ok and name not in known:
                print("\n".join("    " + l for l in output.strip().splitlines()[-15:]))
            for line in output.splitlines():
                if line.startswith("MEASURE"):
                    print("    " + line)

    print(f"known issues failing: {len(known_failed)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
