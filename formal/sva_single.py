#!/usr/bin/env python3
"""Assertion rewrite for proof copies"""

import re
import sys

STATEMENT = re.compile(r"(\b\w+\s*:\s*)?(assert\s+property\s*\([^;]*;)")
HEAD = re.compile(r"^(assert\s+property\s*\(\s*@\s*\([^()]*\)\s*(?:disable\s+iff\s*\((?:[^()]|\([^()]*\))*\))?)(.*)\)\s*;$", re.S)
SIMULATION_ONLY = ("|=>", "##", "$past", "$stable", "$rose", "$fell", "$changed",
                   "s_eventually", "until", "$isunknown")


# A clocked `A |-> B` between two boolean expressions becomes `!(A) || (B)`, the same check
# at every clock, because the proof front end reads only one-expression properties. Any
# other temporal operator, and $isunknown, which means nothing in a two-valued proof, is
# cut from the copy and listed, so it stays a simulation check.
def rewrite(text, name):
    kept = 0
    dropped = []

    def one(match):
        nonlocal kept
        label = match.group(1) or ""
        statement = match.group(2)
        head = HEAD.match(statement)
        if head is None or any(token in statement for token in SIMULATION_ONLY):
            dropped.append(" ".join(statement.split())[:100])
            return ""
        prefix, body = head.group(1), head.group(2)
        if body.count("|->") > 1:
            dropped.append(" ".join(statement.split())[:100])
            return ""
        if "|->" in body:
            antecedent, consequent = body.split("|->")
            body = f" !({antecedent.strip()}) || ({consequent.strip()})"
        kept += 1
        return f"{label}{prefix}{body});"

    text = STATEMENT.sub(one, text)
    print(f"sva_single: {name}: {kept} assertions kept, {len(dropped)} left to simulation")
    for statement in dropped:
        print(f"sva_single:   left out: {statement}")
    return text


# Rewrite in place, which is meant for the copies in a proof's own work folder
def main():
    for path in sys.argv[1:]:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        text = rewrite(text, path)
        with open(path, "w", encoding="utf-8") as handle:
            handle.write(text)


if __name__ == "__main__":
    main()
