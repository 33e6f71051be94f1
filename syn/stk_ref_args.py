#!/usr/bin/env python3
# ============================================================================
# stk_ref_args.py
# Refuses ref arguments, which read_slang mishandles
# ============================================================================

# read_slang (Yosys 0.69) drops every write to a ref argument of a function
# and reads a const ref argument as unknown, both without a warning, so the
# netlist differs from the RTL that simulation runs. Every ref argument or
# port in the slang AST of a build is therefore an error.

import argparse
import json
import sys


# A subroutine lists its arguments twice, as members and as arguments, so
# symbols are counted once by their address.
def walk(node, path, found, counts):
    if isinstance(node, dict):
        kind = node.get("kind")
        if kind in ("FormalArgument", "Port"):
            counts.setdefault(kind, set()).add(node.get("addr"))
            if node.get("direction") == "Ref":
                where = "%s: %s %s" % (".".join(path), kind, node.get("name", "?"))
                found.setdefault(node.get("addr"), where)
        name = node.get("name")
        for key, value in node.items():
            walk(value, path + [name] if name and key == "members" else path, found, counts)
    elif isinstance(node, list):
        for value in node:
            walk(value, path, found, counts)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ast", help="AST written by slang --ast-json")
    args = parser.parse_args()

    with open(args.ast) as handle:
        tree = json.load(handle)
    found = {}
    counts = {}
    walk(tree, [], found, counts)
    if not counts.get("Port"):
        sys.exit("stk_ref_args: no port in %s" % args.ast)

    for line in sorted(found.values()):
        print("stk_ref_args: ref argument in %s" % line)
    print("stk_ref_args: %d ports and %d subroutine arguments, %d of them ref"
          % (len(counts.get("Port", ())), len(counts.get("FormalArgument", ())), len(found)))
    if found:
        sys.exit(1)


if __name__ == "__main__":
    main()
