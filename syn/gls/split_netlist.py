#!/usr/bin/env python3
# Netlist split for the block-wise Verilator build

import argparse
import os
import re
import sys

ESCAPED = re.compile(r"\\(\S+)(?=\s)")
SPECIAL = re.compile(r"[^A-Za-z0-9_]")
MODULE = re.compile(r"^module\s+(\w+)\s*\(")
CELL = re.compile(r"^\s+\w+_ASAP7_75t_R\s")
INSTANCE = re.compile(r"^\s+(\w+)\s+\S+\s*\(")
ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)\s*$")


def plain(match):
    return "x_" + SPECIAL.sub(lambda char: "_%02x_" % ord(char.group(0)), match.group(1))


def main():
    parser = argparse.ArgumentParser(description="Write one file per module of a Yosys netlist and "
                                     "list the modules to build as blocks of their own, innermost first.")
    parser.add_argument("netlist")
    parser.add_argument("out", help="folder that receives <module>.v and blocks.txt")
    parser.add_argument("--top", default="dof_top", help="top module of the netlist")
    parser.add_argument("--rename", default="dof_top_netlist", help="new name of the top module")
    parser.add_argument("--min-cells", type=int, default=10000,
                        help="standard cells of its own that make a module a block")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    for name in os.listdir(args.out):
        if name.endswith(".v"):
            os.remove(os.path.join(args.out, name))

    # Write each module to its own file
    # Escaped names (interface ports such as \job.start, module names holding the instance path) are
    # spelled as plain identifiers, because Verilator writes them unescaped into block wrappers.
    cells = {}
    children = {}
    name = None
    out = None
    with open(args.netlist) as netlist:
        for line in netlist:
            if ATTRIBUTE.match(line):
                continue
            if "\\" in line:
                line = ESCAPED.sub(plain, line)
            if name is None:
                match = MODULE.match(line)
                if not match:
                    continue
                name = match.group(1)
                if name == args.top:
                    name = args.rename
                    line = line.replace(args.top, args.rename, 1)
                out = open(os.path.join(args.out, name + ".v"), "w")
                cells[name] = 0
                children[name] = []
            elif CELL.match(line):
                cells[name] += 1
            else:
                match = INSTANCE.match(line)
                if match:
                    children[name].append(match.group(1))
            out.write(line)
            if line.startswith("endmodule"):
                out.close()
                name = None

    if args.rename not in cells:
        print("split: no module %s in %s" % (args.top, args.netlist))
        return 1

    # List the blocks, each after every block inside it
    order = []
    seen = set()

    def visit(module):
        if module in seen:
            return
        seen.add(module)
        for child in children.get(module, []):
            if child in cells:
                visit(child)
        if module != args.rename and cells.get(module, 0) >= args.min_cells:
            order.append(module)

    visit(args.rename)
    with open(os.path.join(args.out, "blocks.txt"), "w") as blocks:
        blocks.write("".join(module + "\n" for module in order))
    print("split: %d modules, %d standard cells, %d blocks of %d cells or more" %
          (len(cells), sum(cells.values()), len(order), args.min_cells))
    return 0


if __name__ == "__main__":
    sys.exit(main())
