"""Test lists, known issues and timed runs"""

import glob
import json
import os
import shlex
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def say(text):
    print(text, flush=True)


def read_tests(name_filter="", exact=False):
    """Every line of dv/**/tests.list as (name, simulator words), names unique."""
    tests = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "**", "tests.list"), recursive=True)):
        for number, line in enumerate(open(path), 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, sep, words = line.partition(":")
            if not sep or not name.strip():
                sys.exit(f"{os.path.relpath(path, ROOT)}:{number}: expected 'name: simulator words'")
            tests.append((name.strip(), shlex.split(words)))

    names = [name for name, _ in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit("duplicate test names: " + " ".join(duplicates))
    if exact:
        return [test for test in tests if test[0] == name_filter]
    return [test for test in tests if name_filter in test[0]]


def read_known(paths):
    """Known issues as name to reason, from lists of one test and its reason a line."""
    known = {}
    for path in paths:
        if not os.path.exists(path):
            sys.exit(f"known issue list {path} not found")
        for line in open(path):
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def option(words, name):
    """Value of a plusarg such as +max_cycles=N, or None."""
    for word in words:
        if word.startswith(f"+{name}="):
            return word.split("=", 1)[1]
    return None


class Times:
    """Run times of the last run, or else of dv/test_times.txt, to start the longest tests first."""

    def __init__(self, path):
        self.path = path
        self.seconds = {}
        self.listed = {}
        if os.path.exists(path):
            self.seconds = json.load(open(path))
        for line in open(os.path.join(ROOT, "dv", "test_times.txt")):
            words = line.split()
            if len(words) == 2 and not line.startswith("#"):
                self.listed[words[0]] = float(words[1])

    def estimate(self, name, words):
        # Start a test that has no time yet as if it were long, because a long test
        # started late sets the length of the whole run
        if name in self.seconds:
            return self.seconds[name]
        if name in self.listed:
            return self.listed[name]
        cycles = option(words, "max_cycles")
        return 1e6 if cycles is None else 1e6 + int(cycles)

    def longest_first(self, items, key):
        return sorted(items, key=lambda item: -self.estimate(*key(item)))

    def save(self, results):
        self.seconds.update(results)
        os.makedirs(os.path.dirname(self.path), exist_ok=True)
        with open(self.path, "w") as handle:
            json.dump(self.seconds, handle, indent=1, sort_keys=True)


def run(command, log, timeout, cwd=None):
    """Run a command in a process group of its own, which a time-out kills whole.

    Returns the exit code (-1 on a time-out), the output, and the wall and processor
    seconds of the command and its children.
    """
    os.makedirs(os.path.dirname(log), exist_ok=True)
    start = time.monotonic()
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, errors="replace", start_new_session=True, cwd=cwd)
    expired = threading.Event()

    def stop():
        expired.set()
        os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, stop)
    timer.start()
    output = process.stdout.read()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.stdout.close()
    code = -1 if expired.is_set() else os.waitstatus_to_exitcode(status)
    if expired.is_set():
        output += f"\nTIMEOUT after {timeout} s\n"
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in command) + "\n" + output)
    return code, output, time.monotonic() - start, usage.ru_utime + usage.ru_stime


def passed(code, output):
    return code == 0 and "TEST PASSED" in output and "TEST FAILED" not in output
