#!/usr/bin/env python3
"""Deliberate one-line RTL faults: draw them once into dv/mutants.tsv, then run each on a copy."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "text", "test", "result", "note"]
UNITS = ["csr", "fetch", "dma", "sched", "keys", "fwd", "rev", "seq", "lane", "ring"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + 1", " + 2"),
    (" - 1", " + 1"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
]

CONTROL = re.compile(
    r"valid|ready|state|count|ptr|pointer|grant|busy|done|stall|full|empty|"
    r"credit|deficit|pending|issue|retire|head|tail|_en\b|enable|start|last")
NONBLOCKING = re.compile(r"^\s*(\w+\s*:\s*)?(if\s*\(.*\)\s*)?[\w.\[\]:+\-*' ]+?\s<=\s")
SKIP = re.compile(r"^\s*(//|`|assert|a_\w+\s*:|cover|import|localparam|parameter|typedef|"
                  r"input|output|module|endmodule|package|end|begin|else\s*$|case|default)")


def unit_files(unit):
    listing = os.path.join(ROOT, "rtl", "f", unit + ".f")
    files = []
    with open(listing) as f:
        for entry in f.read().split():
            path = os.path.normpath(os.path.join(ROOT, "rtl", "f", entry))
            if path.endswith(".sv") and not path.endswith("_pkg.sv"):
                files.append(os.path.relpath(path, ROOT))
    return files


def in_assertions(lines, index):
    for line in reversed(lines[:index]):
        if "`ifndef SYNTHESIS" in line:
            return True
        if "`endif" in line:
            return False
    return False


def candidates(unit):
    found = []
    for path in unit_files(unit):
        with open(os.path.join(ROOT, path)) as f:
            lines = f.read().split("\n")
        for index, text in enumerate(lines):
            if SKIP.match(text) or in_assertions(lines, index):
                continue
            code = text.split("//")[0]
            if re.match(r"\s*for\s*\(", code):
                continue
            # only the right-hand side of a non-blocking assignment is an expression
            assignment = NONBLOCKING.match(code)
            expression = code[assignment.end():] if assignment else code
            for old, new in OPERATORS:
                if old in expression:
                    kind = "control" if CONTROL.search(code) else "data"
                    found.append((path, index + 1, kind, old, new, text.strip()))
                    break
    return found


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    with tempfile.NamedTemporaryFile("w", delete=False) as source:
        source.write(seed * 4096)
    try:
        text = "\n".join("\t".join(map(str, item)) for item in items) + "\n"
        out = subprocess.run(["shuf", "-n", str(count), "--random-source", source.name],
                             input=text, capture_output=True, text=True, check=True).stdout
    finally:
        os.unlink(source.name)
    rows = []
    for line in out.strip().split("\n"):
        path, number, kind, old, new, code = line.split("\t")
        rows.append((path, int(number), kind, old, new, code))
    return rows


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as f:
        return list(csv.DictReader((l for l in f if not l.startswith("#")), delimiter="\t"))


def write_table(rows, header):
    with open(TABLE, "w") as f:
        f.write(header)
        writer = csv.DictWriter(f, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


HEADER = ("# deliberate test bugs: each row is one fault applied to a copy of the tree by\n"
          "# scripts/mutants.py run, never to the product; rows are only added\n")


def draw(args):
    rows = read_table()
    drawn = {(r["file"], int(r["line"])) for r in rows}
    tests = dict(t.split("=", 1) for t in args.test)
    per_unit = max(1, args.count // len(args.units))
    next_id = len(rows) + 1
    for position, unit in enumerate(args.units):
        pool = [c for c in candidates(unit) if (c[0], c[1]) not in drawn]
        control = [c for c in pool if c[2] == "control"]
        data = [c for c in pool if c[2] == "data"]
        # alternate the odd row between control and data so the two halves stay equal
        half = (per_unit + 1 - position % 2) // 2
        picked = shuf(control, half, args.seed + unit) + shuf(data, per_unit - half, args.seed + unit)
        for path, number, kind, old, new, code in picked:
            rows.append({"id": str(next_id), "unit": unit, "file": path, "line": str(number),
                         "kind": kind, "old": old, "new": new, "text": code,
                         "test": tests.get(unit, ""), "result": "not run", "note": ""})
            next_id += 1
    write_table(rows, HEADER)


def locate(lines, row):
    """The drawn line, found by its text so that edits above it do not lose it."""
    matches = [i for i, line in enumerate(lines) if line.strip() == row["text"]]
    if not matches:
        return None
    return min(matches, key=lambda i: abs(i + 1 - int(row["line"])))


def apply(tree, row):
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as f:
        lines = f.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return False
    code, _, comment = lines[index].partition("//")
    assignment = NONBLOCKING.match(code)
    head = code[:assignment.end()] if assignment else ""
    expression = code[len(head):]
    if row["old"] not in expression:
        return False
    expression = expression.replace(row["old"], row["new"], 1)
    lines[index] = head + expression + ("//" + comment if comment else "")
    with open(path, "w") as f:
        f.write("\n".join(lines))
    return True


def run_one(args, row):
    tree = os.path.join(args.build, "mutant" + row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", ".git"))
    try:
        if not apply(tree, row):
            return "line gone"
        # a mutant that does not elaborate is no kill
        lint = subprocess.run(["make", "-s", "lint-full"], cwd=tree, capture_output=True)
        if lint.returncode != 0:
            return "no build"
        try:
            result = subprocess.run(["bash", "-c", row["test"]], cwd=tree, capture_output=True,
                                    text=True, timeout=args.timeout)
        except subprocess.TimeoutExpired:
            return "timed out"
        return "survived" if result.returncode == 0 else "killed"
    finally:
        shutil.rmtree(tree, ignore_errors=True)


def run(args):
    rows = [r for r in read_table() if not args.only or r["id"] in args.only]
    runnable = [r for r in rows if r["test"]]
    for row in rows:
        if not row["test"]:
            print(f"SKIP mutant {row['id']}: no test named for unit {row['unit']}")
    os.makedirs(args.build, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        verdicts = list(pool.map(lambda r: run_one(args, r), runnable))
    failed = 0
    for row, verdict in zip(runnable, verdicts):
        waived = row["result"].startswith("waived")
        ok = verdict == "killed" or (verdict == "survived" and waived)
        failed += 0 if ok else 1
        print(f"{'PASS' if ok else 'FAIL'} mutant {row['id']} {row['unit']} "
              f"{row['file']}:{row['line']} {verdict}")
    return failed


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", default="wadowice")
    d.add_argument("--units", nargs="+", default=UNITS)
    d.add_argument("--test", nargs="*", default=[], help="unit=command")
    r = sub.add_parser("run")
    r.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    r.add_argument("--timeout", type=int, default=1800)
    r.add_argument("--only", nargs="*")
    r.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    failed = run(args)
    print(f"{failed} mutants not killed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
