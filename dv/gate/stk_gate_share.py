#!/usr/bin/env python3
# ============================================================================
# stk_gate_share.py
# Finds identical module copies in an elaborated design
# ============================================================================

import argparse
import re
import sys

MODULE = re.compile(r"((?:^attribute [^\n]*\n)*)^module (\S+)\n(.*?)^end\n", re.S | re.M)
CELL = re.compile(r"^(  cell )(\S+)( .*)$", re.M)
AUTO_NAME = re.compile(r"(?<!\S)\$\S*?\$\d+\S*")


def normalize(body):
    # Elaboration numbers its generated names across the whole design, so
    # two copies of a module differ only in those numbers. They are renamed
    # in order of first use within the module before bodies are compared.
    names = {}

    def rename(match):
        return names.setdefault(match.group(0), "$auto$%d" % len(names))

    return AUTO_NAME.sub(rename, body)


def parse(text):
    modules = {}
    for match in MODULE.finditer(text):
        attributes, name, body = match.groups()
        children = []

        def hole(cell):
            children.append(cell.group(2))
            return cell.group(1) + "@" + cell.group(3)

        shape = attributes + CELL.sub(hole, normalize(body))
        modules[name] = (shape, children)
    return modules


def share(modules):
    # Leaves settle first, then every parent whose children now match, until
    # no representative changes.
    rep = {name: name for name in modules}
    while True:
        groups = {}
        for name in sorted(modules):
            shape, children = modules[name]
            key = (shape, tuple(rep.get(child, child) for child in children))
            groups.setdefault(key, name)
        changed = False
        for name in modules:
            shape, children = modules[name]
            key = (shape, tuple(rep.get(child, child) for child in children))
            if rep[name] != groups[key]:
                rep[name] = groups[key]
                changed = True
        if not changed:
            return rep


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rtlil", help="design written by write_rtlil")
    parser.add_argument("map", help="cell type changes, one 'old new' a line")
    args = parser.parse_args()

    with open(args.rtlil) as handle:
        modules = parse(handle.read())
    if not modules:
        sys.exit("stk_gate_share: no module in %s" % args.rtlil)
    rep = share(modules)

    kept = sorted(set(rep.values()))
    changes = set()
    for parent in kept:
        for child in modules[parent][1]:
            if child in rep and rep[child] != child:
                changes.add((child, rep[child]))
    with open(args.map, "w") as handle:
        for old, new in sorted(changes):
            handle.write("%s %s\n" % (old, new))

    copies = {}
    for name, target in rep.items():
        copies[target] = copies.get(target, 0) + 1
    print("stk_gate_share: %d modules, %d after sharing, %d cell type changes"
          % (len(modules), len(kept), len(changes)))
    for name in sorted(kept, key=lambda n: (-copies[n], n)):
        if copies[name] > 1:
            print("stk_gate_share: %3d copies of %s" % (copies[name], name))


if __name__ == "__main__":
    main()
