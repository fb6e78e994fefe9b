#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

UNITS = ["wdw_csr", "wdw_fetch", "wdw_dma", "wdw_sched", "wdw_keys", "wdw_fwd", "wdw_lane",
         "wdw_ring", "wdw_seq", "wdw_rev", "wdw_spill"]
TARGET = 90.0
EXCLUDED_KINDS = ("unreachable", "other-build")
KINDS = EXCLUDED_KINDS + ("missing-test",)
HOLE_KINDS = ("unreachable", "case", "open")


def read_points(path):
    points = []
    with open(path) as data:
        for number, line in enumerate(data, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                sys.exit(f"FAIL {path} line {number} does not parse")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def unit_files(root):
    units = {}
    for unit in UNITS:
        listing = os.path.join(root, "rtl/f", unit.removeprefix("wdw_") + ".f")
        if not os.path.exists(listing):
            sys.exit(f"FAIL no file list {listing}")
        with open(listing) as names:
            for name in names:
                name = name.strip()
                if name and not name.startswith("#"):
                    units[os.path.basename(name)] = unit
    return units


def unit_of(path, units):
    name = os.path.basename(path)
    if "/rtl/" not in "/" + path:
        return None
    if name in units:
        return units[name]
    if name == "wdw_top.sv":
        return "wdw_top"
    if "/mem/" in path:
        return "memories"
    return "packages"


def line_set(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


# a case item whose statement is a return, on which Verilator 5.052 records no hit
RETURN_ITEM = re.compile(r"^\s*[^/]*[^:]:\s*return\b")
# an if whose statement is a return, whose branch point Verilator 5.052 never counts either
RETURN_IF = re.compile(r"^\s*(else\s+)?if\s*\(.*\)\s*(return\b|$)")


def source_line(root, path, number, cache={}):
    if path not in cache:
        with open(os.path.join(root, path)) as text:
            cache[path] = text.read().split("\n")
    lines = cache[path]
    return lines[number - 1] if number <= len(lines) else ""


def read_reasons(path, fields):
    reasons = []
    with open(path) as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, fields)
            if len(parts) <= fields:
                sys.exit(f"FAIL {path} line {number} has no reason")
            reasons.append(parts)
    return reasons


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--results", required=True)
    args = parser.parse_args()
    here = os.path.join(args.root, "dv/coverage")

    units = unit_files(args.root)
    points = read_points(args.data)

    # source lines, branches and toggles of every group, over all instances
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    toggles = defaultdict(lambda: defaultdict(int))
    bins = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t", "")
        if kind == "covergroup":
            bins[fields["h"]] += count
            continue
        path = os.path.relpath(os.path.realpath(os.path.join(args.root, fields.get("f", ""))), args.root)
        unit = unit_of(path, units)
        if unit is None:
            continue
        if kind == "line":
            for number in line_set(fields.get("S", fields.get("l", ""))):
                lines[unit][(path, number)] = max(lines[unit][(path, number)], count)
        elif kind == "branch":
            key = (path, fields["l"], fields.get("n", ""), fields.get("o", ""))
            branches[unit][key] = max(branches[unit][key], count)
        elif kind == "toggle":
            key = (path, fields["l"], fields.get("o", ""))
            toggles[unit][key] = max(toggles[unit][key], count)

    # listed reasons: file, lines, kind, reason
    listed = read_reasons(os.path.join(here, "exclusions.txt"), 3)
    for parts in listed:
        if parts[2] not in KINDS:
            sys.exit(f"FAIL exclusions.txt: unknown kind {parts[2]}")

    def reason_of(path, number):
        for parts in listed:
            first, _, last = parts[1].partition("-")
            if parts[0] == path and int(first) <= number <= int(last or first):
                return parts[2], parts[3]
        return None

    failed = False
    print("Line and branch coverage per unit (after the listed exclusions)")
    print()
    print(f"{'unit':12} {'lines':>7} {'excluded':>8} {'covered':>8} {'line %':>7} "
          f"{'branches':>9} {'branch %':>8} {'toggles':>8} {'toggle %':>8} {'return lines':>12} "
          f"{'return branches':>15}")
    uncovered = []
    groups = UNITS + sorted(set(lines) - set(UNITS))
    for unit in groups:
        if unit not in lines:
            print(f"{unit:12} no coverage data")
            failed = True
            continue
        total = excluded = covered = returns = 0
        for (path, number), count in sorted(lines[unit].items()):
            reason = reason_of(path, number)
            if count == 0 and reason and reason[0] in EXCLUDED_KINDS:
                excluded += 1
                continue
            total += 1
            if count:
                covered += 1
            else:
                uncovered.append((unit, path, number, reason))
                if RETURN_ITEM.match(source_line(args.root, path, number)):
                    returns += 1
        percent = 100.0 * covered / total if total else 0.0
        branch_total = branch_hit = branch_returns = 0
        for (path, line, _, _), count in branches[unit].items():
            reason = reason_of(path, int(line))
            if count == 0 and reason and reason[0] in EXCLUDED_KINDS:
                continue
            branch_total += 1
            if count:
                branch_hit += 1
            else:
                text = source_line(args.root, path, int(line))
                following = source_line(args.root, path, int(line) + 1)
                if RETURN_IF.match(text) and (re.search(r"\breturn\b", text) or
                                              re.match(r"^\s*return\b", following)):
                    branch_returns += 1
        branch_percent = 100.0 * branch_hit / max(branch_total, 1)
        toggle_total = len(toggles[unit])
        toggle_hit = sum(1 for count in toggles[unit].values() if count)
        mark = "" if percent >= TARGET and branch_percent >= TARGET else "  under target"
        if unit in UNITS and mark:
            failed = True
        print(f"{unit:12} {total:7} {excluded:8} {covered:8} {percent:7.1f} "
              f"{branch_total:9} {branch_percent:8.1f} "
              f"{toggle_total:8} {100.0 * toggle_hit / max(toggle_total, 1):8.1f} {returns:12} "
              f"{branch_returns:15}{mark}")

    # uncovered lines in runs of consecutive lines
    print()
    print("Uncovered lines")
    print()
    unlisted = 0
    runs = []
    for unit, path, number, reason in uncovered:
        if runs and runs[-1][1] == path and runs[-1][3] == number - 1 and runs[-1][4] == reason:
            runs[-1][3] = number
        else:
            runs.append([unit, path, number, number, reason])
    for unit, path, first, last, reason in runs:
        span = f"{first}" if first == last else f"{first}-{last}"
        if reason is None:
            unlisted += last - first + 1
            text = "no reason listed"
        else:
            text = f"{reason[0]}: {reason[1]}"
        print(f"{path}:{span} {text}")
    print()
    print(f"{unlisted} uncovered lines have no listed reason")
    print("return lines and return branches count the uncovered case items and if branches whose")
    print("statement is a return, on which Verilator records no hit, so they stay uncovered whatever runs")

    # covergroup bins
    holes = read_reasons(os.path.join(here, "holes.txt"), 2)
    for parts in holes:
        if parts[1] not in HOLE_KINDS:
            sys.exit(f"FAIL holes.txt: unknown kind {parts[1]}")
    print()
    print("Covergroup holes")
    print()
    if not bins:
        print("no covergroup data")
        failed = True
    hit = sum(1 for count in bins.values() if count)
    print(f"{hit} of {len(bins)} bins hit")
    for name in sorted(bins):
        if bins[name]:
            continue
        group, point, bin_name = name.split(".", 2)
        reason = "no test of the runs above reaches it"
        values = bin_name.split("_x_")
        for parts in holes:
            point_pattern, _, bin_pattern = parts[0].partition(":")
            wanted = bin_pattern.split(",")
            if fnmatch.fnmatch(point, point_pattern) and len(wanted) == len(values) and all(
                    any(fnmatch.fnmatch(value, choice) for choice in alternatives.split("|"))
                    for value, alternatives in zip(values, wanted)):
                reason = f"{parts[1]}: {parts[2]}"
                break
        print(f"{group}.{point}.{bin_name} {reason}")

    # what ran
    print()
    print("Runs")
    print()
    with open(args.results) as results:
        for line in results:
            print(line.rstrip())

    print()
    print("FAIL coverage" if failed else "PASS coverage")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
