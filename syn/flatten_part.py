#!/usr/bin/env python3
"""Rebuild a cut block as one flat module from its routed part and its boxes."""

import argparse
import re
import sys

TOKEN = re.compile(r"\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*")
DECLARATION = re.compile(r"^\s*(input|output|wire)\b(.*);\s*$")


def module_body(text, name):
    """Return the lines between the header and endmodule of one module."""
    start = re.search(rf"^module\s+{re.escape(name)}\b[^;]*;", text, re.MULTILINE | re.DOTALL)
    if not start:
        raise SystemExit(f"flatten: no module {name}")
    end = text.index("endmodule", start.end())
    return text[start.end():end]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--whole", required=True, help="the block rebuilt from the part and its boxes")
    parser.add_argument("--part", required=True, help="the routed netlist of the part")
    parser.add_argument("--top", required=True)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    whole = open(args.whole).read()
    part = open(args.part).read()
    part_module = f"{args.top}_part"

    # Read how the block connects each port of the part
    instance = re.search(rf"^\s*{part_module}\s+u_part\s*\((.*?)\);\s*$", whole, re.MULTILINE | re.DOTALL)
    if not instance:
        raise SystemExit(f"flatten: {args.whole} holds no instance u_part of {part_module}")
    connection = dict(re.findall(r"\.(\S+?)\((w\[\d+\])\)", instance.group(1)))
    print(f"flatten: {len(connection)} ports of {part_module}")

    # Split the routed part into declarations and cells
    body = module_body(part, part_module)
    statements = [s.strip() for s in body.split(";") if s.strip()]
    ports = set()
    wires = []
    cells = []
    for statement in statements:
        match = DECLARATION.match(statement + ";")
        if match and match.group(1) in ("input", "output"):
            ports.update(t.strip() for t in TOKEN.findall(re.sub(r"\[[^]]*\]", "", match.group(2))))
        elif match:
            wires.append(statement)
        else:
            cells.append(statement)
    missing = ports - set(connection)
    if missing:
        raise SystemExit(f"flatten: {len(missing)} ports of the part are not connected, such as {sorted(missing)[0]}")

    # Keep the internal nets apart from the names of the block
    block_names = set(t.strip() for t in TOKEN.findall(whole))
    for wire in wires:
        for token in TOKEN.findall(re.sub(r"\[[^]]*\]", "", wire[4:])):
            if token.strip() in block_names:
                raise SystemExit(f"flatten: net {token.strip()} of the part is also a name of the block")

    def substitute(text):
        return TOKEN.sub(lambda m: connection.get(m.group(0).strip(), m.group(0)), text)

    # Write the block with the part's cells in place of its instance
    head = whole[:instance.start()]
    tail = whole[instance.end():]
    with open(args.output, "w") as out:
        out.write(head)
        for wire in wires:
            out.write(f"  {wire};\n")
        for cell in cells:
            out.write(f"  {substitute(cell)};\n")
        out.write(tail)
    print(f"flatten: {len(cells)} cells and {len(wires)} nets of the part written into {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
