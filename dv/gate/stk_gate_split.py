#!/usr/bin/env python3
# ============================================================================
# stk_gate_split.py
# Splits a hierarchical netlist into one file per module
# ============================================================================

import argparse
import os
import re
import sys

MODULE = re.compile(r"^module (\\\S+|[A-Za-z_][A-Za-z0-9_$]*)(.*?)^endmodule\n", re.S | re.M)
ESCAPED = re.compile(r"\\(\S+)(?=\s)")


def plain(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", help="Yosys netlist")
    parser.add_argument("outdir", help="folder for the module files")
    parser.add_argument("blocks", nargs="*", help="module prefixes built as separate libraries")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        text = handle.read()
    modules = MODULE.findall(text)
    if not modules:
        sys.exit("stk_gate_split: no module in %s" % args.netlist)

    # Elaborated names hold '$', '.' and brackets. They are made plain so
    # that Verilator finds each module file by its name (-y) and reads only
    # the modules that its top instantiates.
    names = {}
    for name, _ in modules:
        key = name[1:] if name.startswith("\\") else name
        names[key] = plain(key)
    if len(set(names.values())) != len(names):
        sys.exit("stk_gate_split: two module names map to one file name")

    def rename(match):
        return names.get(match.group(1), match.group(0))

    os.makedirs(args.outdir, exist_ok=True)
    blocks = []
    for name, body in modules:
        key = name[1:] if name.startswith("\\") else name
        if any(key.startswith(prefix + "$") for prefix in args.blocks):
            blocks.append(names[key])
        with open(os.path.join(args.outdir, names[key] + ".v"), "w") as handle:
            handle.write("module %s%sendmodule\n" % (names[key], ESCAPED.sub(rename, body)))
    with open(os.path.join(args.outdir, "blocks.txt"), "w") as handle:
        handle.write("".join(block + "\n" for block in blocks))

    print("stk_gate_split: %d modules, %d separate blocks" % (len(modules), len(blocks)))
    if args.blocks and not blocks:
        sys.exit("stk_gate_split: no module of %s" % " ".join(args.blocks))


if __name__ == "__main__":
    main()
