#!/usr/bin/env python3
# ============================================================================
# cov_report.py
# Line, branch and cover-point report from merged coverage
# ============================================================================

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

# Statement arms that Verilator records as line points. Every point of
# type branch is an arm as well.
ARM_KINDS = {"if", "else", "elsif", "case"}


class ReportError(Exception):
    pass


# ---- Coverage data -------------------------------------------------------------


def parse_data(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                if "\x02" not in item:
                    raise ReportError(f"{path}:{number}: unparsed field {item!r}")
                key, value = item.split("\x02", 1)
                fields[key] = value
            for key in ("f", "l", "t", "o"):
                if key not in fields:
                    raise ReportError(f"{path}:{number}: no {key} field")
            fields["count"] = int(match.group(2))
            points.append(fields)
    if not points:
        raise ReportError(f"{path}: no coverage points")
    return points


def span_lines(span, where):
    lines = set()
    for part in span.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise ReportError(f"{where}: unparsed line span {span!r}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


# ---- Exclusions ----------------------------------------------------------------


def parse_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 3 or not all(parts):
                raise ReportError(f"{path}:{number}: expected 'files | what | reason'")
            files, what, reason = parts
            if what != "ifndef SYNTHESIS" and not re.fullmatch(r"\d+-\d+", what):
                raise ReportError(f"{path}:{number}: unknown exclusion {what!r}")
            rules.append({"files": files, "what": what, "reason": reason, "line": number})
    return rules


def synthesis_off_lines(path):
    # Lines between `ifndef SYNTHESIS and its `else or `endif, nested
    # conditionals followed.
    excluded = set()
    stack = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            word = text.strip().split()
            head = word[0] if word else ""
            if head in ("`ifdef", "`ifndef"):
                stack.append(head == "`ifndef" and len(word) > 1 and word[1] == "SYNTHESIS")
            elif head == "`else":
                if stack and stack[-1]:
                    stack[-1] = False
            elif head == "`endif":
                if not stack:
                    raise ReportError(f"{path}:{number}: `endif without `ifdef")
                stack.pop()
            if any(stack):
                excluded.add(number)
    if stack:
        raise ReportError(f"{path}: unterminated `ifdef")
    return excluded


def excluded_lines(rules, root, files):
    result = defaultdict(set)
    for rule in rules:
        matched = [name for name in files if fnmatch.fnmatch(name, rule["files"])]
        if not matched:
            raise ReportError(f"exclusion line {rule['line']}: no file matches {rule['files']}")
        for name in matched:
            if rule["what"] == "ifndef SYNTHESIS":
                lines = synthesis_off_lines(os.path.join(root, name))
            else:
                first, last = (int(x) for x in rule["what"].split("-"))
                lines = set(range(first, last + 1))
            for line in lines:
                result[name].add((line, rule["line"]))
    return result


# ---- Report --------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--rtl-root", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--known-miss", default="")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    out = []

    def say(text=""):
        out.append(text)
        print(text)

    try:
        points = parse_data(args.data)
        rules = parse_exclusions(args.exclusions)
        root = os.path.normpath(args.rtl_root)
        rtl_dir = os.path.normpath(os.path.join(root, "rtl"))
        rtl_files = sorted(
            os.path.relpath(os.path.join(folder, name), root)
            for folder, _, names in os.walk(rtl_dir)
            for name in names
            if name.endswith(".sv")
        )
        exclusion = excluded_lines(rules, root, rtl_files)

        lines = {}
        branches = {}
        covers = defaultdict(lambda: [0, 0, ""])
        excluded_by_rule = defaultdict(int)
        files_seen = set()
        point_kinds = defaultdict(int)

        for point in points:
            kind = point["t"]
            where = f"{point['f']}:{point['l']}"
            if kind == "user":
                name = point["o"]
                entry = covers[name]
                entry[0] += point["count"]
                entry[1] += 1
                entry[2] = point.get("page", "").split("/")[-1]
                continue
            if kind not in ("line", "branch"):
                raise ReportError(f"{where}: unknown point type {kind!r}")
            path = os.path.normpath(point["f"])
            if os.path.commonpath([os.path.abspath(path), os.path.abspath(rtl_dir)]) != \
                    os.path.abspath(rtl_dir):
                continue
            name = os.path.relpath(path, root)
            files_seen.add(name)
            kind_o = point["o"]
            if kind == "line" and "S" not in point:
                raise ReportError(f"{where}: line point without a line span")
            first_line = int(point["l"])
            rule_hits = {rule for line, rule in exclusion.get(name, ()) if line == first_line}
            if rule_hits:
                excluded_by_rule[min(rule_hits)] += 1
                continue
            count = point["count"]
            is_branch = kind == "branch" or kind_o in ARM_KINDS
            point_kinds[(kind, kind_o, is_branch)] += 1
            if kind == "line":
                for line in span_lines(point["S"], where):
                    key = (name, line)
                    lines[key] = lines.get(key, 0) + count
            if is_branch:
                key = (name, first_line, point.get("n", ""), kind, kind_o, point.get("S", ""))
                branches[key] = branches.get(key, 0) + count

        # ---- Per unit folder
        def unit_of(name):
            parts = name.split(os.sep)
            return parts[1] if len(parts) > 2 else "."

        unit_lines = defaultdict(lambda: [0, 0])
        unit_branches = defaultdict(lambda: [0, 0])
        for (name, _), count in lines.items():
            unit_lines[unit_of(name)][1] += 1
            unit_lines[unit_of(name)][0] += count > 0
        for (name, *_), count in branches.items():
            unit_branches[unit_of(name)][1] += 1
            unit_branches[unit_of(name)][0] += count > 0

        def percent(hit, total):
            return 100.0 * hit / total if total else 0.0

        say("Coverage of rtl/, stk_axi, stk_nat and stk_rfm runs merged")
        say()
        say(f"{'Unit':<8} {'Lines hit':>10} {'of':>6} {'%':>7}   {'Branches hit':>12} {'of':>6} {'%':>7}")
        units = sorted(set(unit_lines) | set(unit_branches))
        for unit in units:
            lh, lt = unit_lines[unit]
            bh, bt = unit_branches[unit]
            say(f"{unit:<8} {lh:>10} {lt:>6} {percent(lh, lt):>6.1f}%   {bh:>12} {bt:>6} "
                f"{percent(bh, bt):>6.1f}%")
        line_hit = sum(v[0] for v in unit_lines.values())
        line_total = sum(v[1] for v in unit_lines.values())
        branch_hit = sum(v[0] for v in unit_branches.values())
        branch_total = sum(v[1] for v in unit_branches.values())
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        say(f"{'Total':<8} {line_hit:>10} {line_total:>6} {line_pct:>6.1f}%   {branch_hit:>12} "
            f"{branch_total:>6} {branch_pct:>6.1f}%")
        if line_total == 0 or branch_total == 0:
            raise ReportError("no RTL lines or branches in the coverage data")

        say()
        say("Lines and branches not reached")
        for name, line in sorted(key for key, count in lines.items() if count == 0):
            say(f"  line    {name}:{line}")
        for name, line, _, kind, kind_o, _ in sorted(
                key for key, count in branches.items() if count == 0):
            say(f"  branch  {name}:{line} {kind_o}")

        say()
        say("Verilator points of rtl/ by type and kind, instances counted apart")
        for (kind, kind_o, is_branch), number in sorted(point_kinds.items()):
            counted = "line and branch" if kind == "line" and is_branch else \
                      ("line" if kind == "line" else "branch")
            say(f"  {kind:<7} {kind_o:<10} {number:>7}  counted as {counted}")

        say()
        say("Exclusions applied (points left out)")
        for rule in rules:
            say(f"  {excluded_by_rule.get(rule['line'], 0):>6}  {rule['files']} | {rule['what']} | "
                f"{rule['reason']}")
        unseen = [name for name in rtl_files if name not in files_seen]
        say()
        say("RTL files with no coverage point (not elaborated in either top, or no statements)")
        for name in unseen:
            say(f"  {name}")
        if not unseen:
            say("  none")

        say()
        say("Cover points (hits summed over instances)")
        if not covers:
            raise ReportError("no cover points in the coverage data")
        missed = []
        for name in sorted(covers, key=lambda n: (covers[n][2], n)):
            count, instances, module = covers[name]
            state = "hit" if count else "MISSED"
            say(f"  {module:<20} {name:<32} {count:>10}  {state}")
            if not count:
                missed.append(name)
        say(f"  {len(covers) - len(missed)} of {len(covers)} cover points hit")

        # ---- Verdict
        known = set(args.known_miss.split())
        misses = []
        if line_pct < args.min:
            misses.append(("lines", f"line coverage {line_pct:.1f} % is under {args.min:g} %"))
        if branch_pct < args.min:
            misses.append(("branches", f"branch coverage {branch_pct:.1f} % is under {args.min:g} %"))
        for name in missed:
            misses.append((name, f"cover point {name} missed"))
        unknown_known = known - {token for token, _ in misses}
        say()
        failed = False
        for token, text in misses:
            if token in known:
                say(f"FAIL-but-known: {text}")
            else:
                say(f"FAIL: {text}")
                failed = True
        for token in sorted(unknown_known):
            say(f"NOTE: {token} is listed in COVERAGE_KNOWN_MISS but was met")
        if failed:
            say(f"FAIL: coverage, lines {line_pct:.1f} %, branches {branch_pct:.1f} %, "
                f"{len(missed)} cover points missed")
        else:
            say(f"PASS: coverage, lines {line_pct:.1f} %, branches {branch_pct:.1f} %, "
                f"{len(missed)} cover points missed"
                + (", every miss listed in COVERAGE_KNOWN_MISS" if misses else ""))
    except (ReportError, OSError, UnicodeDecodeError, ValueError) as error:
        say(f"FAIL: coverage report, {error}")
        failed = True

    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write("\n".join(out) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
