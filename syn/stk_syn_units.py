#!/usr/bin/env python3
# ============================================================================
# stk_syn_units.py
# Cells and area of a hierarchical netlist by instance
# ============================================================================

import argparse
import re
import sys

STAT_MODULE = re.compile(r"^=== (.+) ===$")
STAT_CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
STAT_TYPE = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+)$")
STAT_AREA = re.compile(r"^\s+Chip area for (?:top )?module '\\?(\S+)': ([0-9.]+)$")
NET_MODULE = re.compile(r"^module (\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")
NET_CELL = re.compile(r"^  (\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$\[\].]*)\s*\($")
GENERATE = re.compile(r"^g_\w*(\[\d+\])?$")
MACRO_PREFIX = "fakeregfile_"


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_stat(path):
    # Each module section gives its own cells and area without submodules.
    # The design hierarchy section that follows is skipped.
    local = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = STAT_MODULE.match(line)
            if match:
                name = match.group(1)
                current = None if name == "design hierarchy" else plain(name)
                if current is not None:
                    local[current] = {"cells": None, "area": None, "macros": 0}
                continue
            if current is None:
                continue
            match = STAT_CELLS.match(line)
            if match:
                local[current]["cells"] = int(match.group(1))
                continue
            match = STAT_AREA.match(line)
            if match and plain(match.group(1)) == current:
                local[current]["area"] = float(match.group(2))
                continue
            match = STAT_TYPE.match(line)
            if match and match.group(2).startswith(MACRO_PREFIX):
                local[current]["macros"] += int(match.group(1))
    for name, entry in local.items():
        if entry["cells"] is None or entry["area"] is None:
            sys.exit("stk_syn_units: no cell count or area for %s in %s" % (name, path))
    return local


def read_netlist(path):
    # Only instances of modules defined in the netlist are kept. Library
    # cells and macros are counted from the statistics instead.
    children = {}
    current = None
    with open(path) as handle:
        for line in handle:
            if line.startswith("module "):
                match = NET_MODULE.match(line)
                if not match:
                    sys.exit("stk_syn_units: unparsed module line: %s" % line.rstrip())
                current = plain(match.group(1))
                children[current] = []
                continue
            if not line.startswith("  ") or not line.rstrip().endswith("("):
                continue
            match = NET_CELL.match(line.rstrip())
            if match and current is not None:
                children[current].append((plain(match.group(1)), plain(match.group(2))))
    return {
        parent: [(kind, inst) for kind, inst in cells if kind in children]
        for parent, cells in children.items()
    }


def levels(instance):
    # Flattened names keep their dots, and a generate scope joins the name
    # that follows it, as in syn/timing.tcl.
    result = []
    pending = ""
    for token in instance.split("."):
        if GENERATE.match(token):
            pending += token + "."
        else:
            result.append(pending + token)
            pending = ""
    if pending:
        result.append(pending.rstrip("."))
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", help="hierarchical netlist (1_2_yosys.v)")
    parser.add_argument("stat", help="Yosys statistics of the same run (synth_stat.txt)")
    parser.add_argument("top", help="top module")
    parser.add_argument("--depth", type=int, default=3, help="instance levels to list")
    args = parser.parse_args()

    local = read_stat(args.stat)
    children = read_netlist(args.netlist)
    if args.top not in children:
        sys.exit("stk_syn_units: top module %s not in %s" % (args.top, args.netlist))
    missing = sorted(set(children) - set(local))
    if missing:
        sys.exit("stk_syn_units: %d netlist modules have no statistics, first %s"
                 % (len(missing), missing[0]))

    totals = {}

    def total(module):
        if module not in totals:
            cells = local[module]["cells"]
            area = local[module]["area"]
            macros = local[module]["macros"]
            for kind, _ in children[module]:
                sub = total(kind)
                cells += sub[0]
                area += sub[1]
                macros += sub[2]
            totals[module] = (cells, area, macros)
        return totals[module]

    rows = []

    def walk(module, path, depth):
        cells, area, macros = total(module)
        rows.append((path, module, cells, area, macros))
        kids = sorted(children[module], key=lambda kid: kid[1])
        if depth >= args.depth or not kids:
            return
        entry = local[module]
        rows.append((path + "/(glue)" if path else "(glue)", module,
                     entry["cells"], entry["area"], entry["macros"]))
        for kind, inst in kids:
            name = "/".join(levels(inst))
            walk(kind, (path + "/" if path else "") + name, depth + len(levels(inst)))

    walk(args.top, "", 0)

    width = max(len(row[0] or args.top) for row in rows)
    print("%-*s %10s %12s %6s  %s" % (width, "instance", "cells", "area_um2", "macros", "module"))
    for path, module, cells, area, macros in rows:
        print("%-*s %10d %12.1f %6d  %s" % (width, path or args.top, cells, area, macros, module))

    # The statistics give the whole design as a check on the sum
    whole = total(args.top)
    print("unit_total %s cells %d area %.1f macros %d" % (args.top, whole[0], whole[1], whole[2]))


if __name__ == "__main__":
    main()
