#!/usr/bin/env python3
"""Print the synthesis or layout figures of each unit and fail on a missing or failing one."""
import sys

KEYS = {
    "synth": ["cells", "macros", "area_um2", "setup_wc"],
    "top": ["cells", "macros", "area_um2", "setup_wc", "top_setup_wc"],
    "final": [
        "cells",
        "macros",
        "area_um2",
        "utilization_pct",
        "setup_wc",
        "setup_wc_tns",
        "setup_bc",
        "hold_wc",
        "hold_wc_tns",
        "hold_bc",
        "hold_bc_tns",
        "routed",
        "drc_violations",
    ],
}


def read_report(path):
    values = {}
    with open(path) as report:
        for line in report:
            fields = line.split()
            if len(fields) == 2 and fields[0] not in values:
                values[fields[0]] = fields[1]
    return values


def number(text):
    try:
        return float(text)
    except ValueError:
        return None


def faults(values, keys):
    found = []
    for key in ["block"] + keys:
        if key not in values:
            found.append(f"no {key} line")
            continue
        if key == "block":
            continue
        value = number(values[key])
        if value is None:
            found.append(f"{key} is {values[key]}")
        elif "setup" in key or "hold" in key:
            if value < 0:
                found.append(f"{key} {values[key]} ps")
        elif key == "routed" and value != 1:
            found.append("nets left unrouted")
        elif key == "drc_violations" and value != 0:
            found.append(f"{values[key]} router DRC violations")
    return found


def main():
    if len(sys.argv) < 3 or sys.argv[1] not in KEYS:
        sys.exit(f"usage: {sys.argv[0]} {'|'.join(KEYS)} REPORT...")
    keys = KEYS[sys.argv[1]]

    rows = []
    failed = False
    for path in sys.argv[2:]:
        try:
            values = read_report(path)
        except OSError as error:
            values = {}
            problems = [f"cannot read: {error.strerror}"]
        else:
            problems = faults(values, keys)
        rows.append([values.get("block", path)] + [values.get(key, "-") for key in keys])
        for problem in problems:
            print(f"FAIL {path}: {problem}")
        failed = failed or bool(problems)

    header = ["block"] + keys
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip())
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
