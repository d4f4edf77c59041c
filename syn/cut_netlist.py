#!/usr/bin/env python3
"""Cut the boxed children out of a synthesized block for its own layout."""

import argparse
import json
import re
import sys

SIMPLE_NAME = re.compile(r"^[A-Za-z_][A-Za-z0-9_$]*$")
KEYWORDS = {"input", "output", "wire", "module", "endmodule", "assign", "reg", "inout"}


def verilog_name(name):
    if SIMPLE_NAME.match(name) and name not in KEYWORDS:
        return name
    return "\\" + name + " "


def port_name(text):
    return re.sub(r"[^A-Za-z0-9_]", "_", text).strip("_")


def constant(bit):
    return {"0": "1'b0", "1": "1'b1", "x": "1'bx", "z": "1'bz"}[bit]


def concat(bits, name_of):
    names = [name_of(bit) for bit in reversed(bits)]
    if len(names) == 1:
        return names[0]
    return "{" + ", ".join(names) + "}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("json_file")
    parser.add_argument("--top", required=True)
    parser.add_argument("--part", required=True, help="netlist of the cells left to lay out")
    parser.add_argument("--whole", required=True, help="the block rebuilt from the part and its boxes")
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    print(f"cut: reading {args.json_file}")
    with open(args.json_file) as handle:
        design = json.load(handle)
    modules = design["modules"]
    top = modules[args.top]
    library = {name for name, body in modules.items() if body.get("attributes", {}).get("blackbox")}

    # Split cells into library cells and boxed children
    cells = {}
    boxes = {}
    for name, cell in top["cells"].items():
        if cell["type"] in library and "port_directions" in cell:
            cells[name] = cell
        else:
            boxes[name] = cell
    print(f"cut: {len(cells)} cells stay, {len(boxes)} boxes go ({', '.join(sorted(boxes))})")

    # Find the drivers and readers of each net
    driven_by_cell = set()
    cell_nets = set()
    for cell in cells.values():
        for pin, bits in cell["connections"].items():
            for bit in bits:
                if isinstance(bit, int):
                    cell_nets.add(bit)
                    if cell["port_directions"].get(pin) == "output":
                        driven_by_cell.add(bit)

    # Name the nets that cross the border of the part
    #
    # The clock stays a port even where no cell of the part uses it, because
    # the constraints time every port against it.
    border_names = {}
    clock = top["ports"].get("i_clk")
    if clock and isinstance(clock["bits"][0], int):
        border_names[clock["bits"][0]] = "i_clk"
    for name, port in top["ports"].items():
        width = len(port["bits"])
        for index, bit in enumerate(port["bits"]):
            if isinstance(bit, int) and bit in cell_nets and bit not in border_names:
                border_names[bit] = name if width == 1 else f"{name}_{index}"
    for name, box in sorted(boxes.items()):
        for pin, bits in sorted(box["connections"].items()):
            width = len(bits)
            for index, bit in enumerate(bits):
                if isinstance(bit, int) and bit in cell_nets and bit not in border_names:
                    label = f"{name}_{pin}" if width == 1 else f"{name}_{pin}_{index}"
                    border_names[bit] = port_name(label)
    used = {}
    for bit in sorted(border_names):
        label = border_names[bit]
        if label in used:
            label = f"{label}_n{bit}"
        used[label] = bit
        border_names[bit] = label

    def part_net(bit):
        if not isinstance(bit, int):
            return constant(bit)
        if bit in border_names:
            return border_names[bit]
        return f"n{bit}"

    # Write the part
    part_module = f"{args.top}_part"
    inputs = sorted(b for b in border_names if b not in driven_by_cell)
    outputs = sorted(b for b in border_names if b in driven_by_cell)
    with open(args.part, "w") as out:
        out.write(f"// Cells of {args.top} without its boxed children\n\n")
        names = [border_names[b] for b in inputs + outputs]
        out.write(f"module {part_module} (\n    " + ",\n    ".join(names) + "\n);\n")
        for bit in inputs:
            out.write(f"  input {border_names[bit]};\n")
        for bit in outputs:
            out.write(f"  output {border_names[bit]};\n")
        for bit in sorted(cell_nets - set(border_names)):
            out.write(f"  wire n{bit};\n")
        out.write("\n")
        for name, cell in cells.items():
            pins = [f".{pin}({concat(bits, part_net)})" for pin, bits in cell["connections"].items()]
            out.write(f"  {cell['type']} {verilog_name(name)} (" + ", ".join(pins) + ");\n")
        out.write("endmodule\n")

    # Rebuild the block from the part and its boxes
    all_bits = set()
    for port in top["ports"].values():
        all_bits.update(b for b in port["bits"] if isinstance(b, int))
    for box in boxes.values():
        for bits in box["connections"].values():
            all_bits.update(b for b in bits if isinstance(b, int))
    all_bits.update(border_names)

    def whole_net(bit):
        return f"w[{bit}]" if isinstance(bit, int) else constant(bit)

    with open(args.whole, "w") as out:
        out.write(f"// {args.top} rebuilt from {part_module} and its boxed children\n\n")
        out.write(f"module {args.top} (\n    " + ",\n    ".join(top["ports"]) + "\n);\n")
        for name, port in top["ports"].items():
            width = len(port["bits"])
            span = f"[{width - 1}:0] " if width > 1 else ""
            out.write(f"  {port['direction']} {span}{name};\n")
        out.write(f"  wire [{max(all_bits) if all_bits else 0}:0] w;\n\n")
        for name, port in top["ports"].items():
            width = len(port["bits"])
            for index, bit in enumerate(port["bits"]):
                target = name if width == 1 else f"{name}[{index}]"
                if port["direction"] == "input":
                    out.write(f"  assign w[{bit}] = {target};\n")
                else:
                    out.write(f"  assign {target} = {whole_net(bit)};\n")
        pins = [f".{border_names[b]}(w[{b}])" for b in inputs + outputs]
        out.write(f"\n  {part_module} u_part (" + ", ".join(pins) + ");\n")
        for name, box in boxes.items():
            parameters = box.get("parameters", {}).get("text", "")
            setting = f" #({parameters})" if parameters else ""
            pins = [f".{pin}({concat(bits, whole_net)})" for pin, bits in box["connections"].items()]
            out.write(f"  {box['type']}{setting} {verilog_name(name)} (" + ", ".join(pins) + ");\n")
        out.write("endmodule\n")

    with open(args.report, "w") as out:
        out.write(f"cells {len(cells)}\nboxes {len(boxes)}\n")
        out.write(f"inputs {len(inputs)}\noutputs {len(outputs)}\n")
        for name, box in sorted(boxes.items()):
            out.write(f"box {name} {box['type']}\n")
    print(f"cut: {part_module} has {len(inputs)} inputs and {len(outputs)} outputs")
    if not cells:
        print(f"cut: {args.top} keeps no cells of its own")
    return 0


if __name__ == "__main__":
    sys.exit(main())
