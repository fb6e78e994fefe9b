#!/usr/bin/env python3
"""Deliberate one-line RTL faults: draw them once into dv/mutants.tsv, then run each on a copy."""
import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
# kill is the command of the testbench case that killed the fault, which runs ahead of test
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "text", "test", "result", "note", "kill"]
KNOWN = os.path.join(ROOT, "dv", "tests", "known_issues.txt")
UNITS = ["csr", "fetch", "dma", "sched", "keys", "fwd", "rev", "seq", "lane", "ring", "spill"]
# units whose top module is not wdw_<unit>
UNIT_TOPS = {}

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


def unit_files(unit, root=ROOT, packages=False):
    listing = os.path.join(root, "rtl", "f", unit + ".f")
    files = []
    with open(listing) as f:
        for entry in f.read().split():
            path = os.path.normpath(os.path.join(root, "rtl", "f", entry))
            if path.endswith(".sv") and (packages or not path.endswith("_pkg.sv")):
                files.append(os.path.relpath(path, root))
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
                # a sized literal such as 1'b1 is a value, not the operand of + 1
                if old in expression.replace("1'", "#'"):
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


def removed_rows():
    """Rows taken out of the table, kept as comments so that ids and lines are not reused."""
    removed = []
    if os.path.exists(TABLE):
        with open(TABLE) as f:
            for line in f:
                match = re.match(r"# removed (\d+) (\S+):(\d+) ", line)
                if match:
                    removed.append((match.group(1), match.group(2), int(match.group(3))))
    return removed


def write_table(rows, newly_removed=()):
    removed = removed_lines() + list(newly_removed)
    with open(TABLE, "w") as f:
        f.write(HEADER)
        f.writelines(removed)
        writer = csv.DictWriter(f, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def removed_lines():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as f:
        return [line for line in f if line.startswith("# removed ")]


HEADER = ("# deliberate test bugs: each row is one fault applied to a copy of the tree by\n"
          "# scripts/mutants.py run, never to the product; rows are only added\n")


def draw(args):
    rows = read_table()
    removed = removed_rows()
    drawn = {(r["file"], int(r["line"])) for r in rows} | {(f, n) for _, f, n in removed}
    tests = dict(t.split("=", 1) for t in args.test)
    per_unit = max(1, args.count // len(args.units))
    next_id = max([int(r["id"]) for r in rows] + [int(i) for i, _, _ in removed] + [0]) + 1
    for position, unit in enumerate(args.units):
        pool = [c for c in candidates(unit) if (c[0], c[1]) not in drawn]
        control = [c for c in pool if c[2] == "control"]
        data = [c for c in pool if c[2] == "data"]
        # alternate the odd row between control and data so the two halves stay equal
        half = (per_unit + 1 - position % 2) // 2
        if args.kind:
            half = per_unit if args.kind == "control" else 0
        picked = shuf(control, half, args.seed + unit) + shuf(data, per_unit - half, args.seed + unit)
        for path, number, kind, old, new, code in picked:
            rows.append({"id": str(next_id), "unit": unit, "file": path, "line": str(number),
                         "kind": kind, "old": old, "new": new, "text": code,
                         "test": tests.get(unit, ""), "result": "not run", "note": "", "kill": ""})
            next_id += 1
    write_table(rows)


def remove(args):
    rows = read_table()
    kept = [r for r in rows if r["id"] not in args.ids]
    gone = [r for r in rows if r["id"] in args.ids]
    write_table(kept, [f"# removed {r['id']} {r['file']}:{r['line']} {args.reason}\n" for r in gone])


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


def copy_tree(tree):
    """The committed tree, so that edits in progress in the work area do not change a verdict."""
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    archive = subprocess.run(["git", "-C", ROOT, "archive", "HEAD"], capture_output=True)
    if archive.returncode == 0:
        subprocess.run(["tar", "-x", "-C", tree], input=archive.stdout, check=True)
    else:
        os.rmdir(tree)
        shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", ".git"))


def stop_group(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


# the build failure lines of the unit scripts, which are no kill
BUILD_FAILURE = re.compile(r"FAIL \S+: (\S+ )?build\b")


def run_test(args, tree, command, log, stop=False):
    # Every unit testbench exits non-zero once it has printed a line that begins with FAIL, so
    # with stop it is ended there. A unit script's own build failure line is no kill.
    timed = "TIMEFORMAT='time real %R user %U sys %S'; time { " + command + "\n}"
    failure = None
    with open(log, "a") as out:
        out.write("$ " + command + "\n")
        out.flush()
        # a testbench's output into a pipe is block-buffered, so its first FAIL line would
        # arrive only at exit without stdbuf
        shell = ["stdbuf", "-oL", "-eL", "bash"] if stop and shutil.which("stdbuf") else ["bash"]
        process = subprocess.Popen(shell + ["-c", timed], cwd=tree, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, errors="replace",
                                   start_new_session=True)
        expired = []

        def expire():
            expired.append(True)
            stop_group(process)

        timer = threading.Timer(args.timeout, expire)
        timer.start()
        try:
            for line in process.stdout:
                out.write(line)
                if stop and failure is None and line.startswith("FAIL "):
                    failure = line
                    out.write("stopped at its first failure\n")
                    stop_group(process)
        finally:
            timer.cancel()
            status = process.wait()
        for path in sorted(glob.glob(os.path.join(tree, "build", "**", "*.log"), recursive=True)):
            with open(path, errors="replace") as build_log:
                for line in build_log:
                    if "Walltime" in line:
                        out.write(os.path.relpath(path, tree) + ": " + line)
        if failure is None and expired:
            out.write("timed out\n")
            return None
        if failure is not None and BUILD_FAILURE.match(failure):
            return "no build"
        return failure is None and status == 0


def tree_id():
    status = subprocess.run(["git", "-C", ROOT, "status", "--porcelain"], capture_output=True, text=True)
    head = subprocess.run(["git", "-C", ROOT, "rev-parse", "HEAD"], capture_output=True, text=True)
    if status.returncode or head.returncode or status.stdout.strip():
        return None
    return head.stdout.strip()


def earlier_passes(path):
    """Unit testbenches that make test passed on this same clean commit, from its unit.txt."""
    tree = os.path.join(os.path.dirname(path), "unit.tree")
    if not (os.path.exists(path) and os.path.exists(tree)):
        return set()
    with open(tree) as f:
        recorded = f.read().split()
    current = tree_id()
    if current is None or recorded != ["tree", current]:
        return set()
    with open(path) as f:
        return {line.split()[1][len("unit/"):] for line in f if line.startswith("PASS unit/")}


def run_baseline(args, tree, command):
    # the plain unit testbench passed in make test on the same clean commit
    # an optimization level set for the mutant runs changes no verdict
    match = re.fullmatch(r"(?:WDW_\w+_OPT=-O\d )?bash dv/unit/(\w+)/run\.sh build/mutant", command)
    if match and match.group(1) in args.passed:
        return True
    copy_tree(tree)
    try:
        log = os.path.join(args.logs, "base." + os.path.basename(tree) + ".log")
        passed = run_test(args, tree, command, log)
        return None if passed is None else passed is True
    finally:
        shutil.rmtree(tree, ignore_errors=True)


def unit_lint(tree, unit):
    """Verilator and slang on the unit alone, as each unit is linted before it joins the top."""
    sources = ["rtl/wdw_primes_pkg.sv", "rtl/wdw_pkg.sv", "rtl/wdw_dp_pkg.sv"]
    sources += sorted(os.path.relpath(p, tree) for p in glob.glob(os.path.join(tree, "rtl/mem/*.sv")))
    sources += unit_files(unit, tree, packages=True)
    top = UNIT_TOPS.get(unit, "wdw_" + unit)
    verilator = ["verilator", "--lint-only", "-Wall", "-y", "rtl", "--top-module", top,
                 "rtl/lint/waivers.vlt"]
    slang = ["slang", "--quiet", "-y", "rtl", "--libext", ".sv", "--top", top]
    for command in (verilator + sources, slang + sources):
        if subprocess.run(command, cwd=tree, capture_output=True).returncode != 0:
            return False
    return True


def top_level(command):
    return "dv/unit/" not in command


def builds(tree, unit, whole):
    if whole:
        return subprocess.run(["make", "-s", "lint-full"], cwd=tree,
                              capture_output=True).returncode == 0
    return unit_lint(tree, unit)


# survivors listed as mutant:<id> in the known-issues list, with their reason
def known_survivors():
    try:
        with open(KNOWN) as handle:
            return {m.group(1) for m in (re.match(r"mutant:(\d+)\s", line) for line in handle) if m}
    except OSError:
        return set()


def commands_of(row):
    kill = (row.get("kill") or "").strip()
    return [kill, row["test"]] if kill and kill != row["test"] else [row["test"]]


def settled(row):
    return row["result"].startswith(("waived", "equivalent"))


def run_one(args, tree, row):
    copy_tree(tree)
    try:
        if not apply(tree, row):
            return "line gone"
        # a run cannot change the verdict of a waived or proved-equivalent fault, so only its
        # line is checked
        if settled(row):
            return "settled"
        # a mutant that does not elaborate is no kill; a unit testbench builds its unit alone,
        # so the unit is the build that must pass
        if not builds(tree, row["unit"], args.whole and top_level(row["test"])):
            return "no build"
        log = os.path.join(args.logs, row["id"] + ".log")
        # the case that killed the fault runs first, and the whole testbench only if it passes
        for command in commands_of(row):
            passed = run_test(args, tree, command, log, stop=not top_level(command))
            if passed is None:
                return "timed out"
            if passed == "no build":
                return passed
            if not passed:
                return "killed"
        return "survived"
    finally:
        shutil.rmtree(tree, ignore_errors=True)


# CPU seconds of one unit testbench in make test, so that the longest start first
COST = {"chan": 370, "seq": 290, "fetch": 230, "sched": 180, "fwd": 80, "rev": 60, "csr": 60, "keys": 40,
        "dma": 40}


def cost(command):
    match = re.search(r"dv/unit/(\w+)/", command)
    return COST.get(match.group(1), 300) if match else 1000


def run(args):
    table = read_table()
    rows = [r for r in table if not args.only or r["id"] in args.only]
    os.makedirs(args.build, exist_ok=True)
    args.logs = os.path.join(args.build, "logs")
    shutil.rmtree(args.logs, ignore_errors=True)
    os.makedirs(args.logs)
    # a copy of a unit takes from ccache every object that its mutant leaves unchanged
    if shutil.which("ccache") and "OBJCACHE" not in os.environ:
        os.environ.update(OBJCACHE="ccache", CCACHE_DIR=os.path.join(args.build, "ccache"),
                          CCACHE_BASEDIR=args.build, CCACHE_NOHASHDIR="1")
    args.passed = earlier_passes(args.baselines) if args.baselines else set()
    if args.passed:
        print("NOTE baselines taken from " + args.baselines + ": " + " ".join(sorted(args.passed)))

    # the whole design is the build check of a top-level test only while the unmutated tree
    # passes it, because units land one at a time and the top can lag behind a port change
    args.whole = False
    if any(r["test"] and top_level(r["test"]) for r in rows):
        tree = os.path.join(args.build, "lint")
        copy_tree(tree)
        args.whole = builds(tree, None, True)
        shutil.rmtree(tree, ignore_errors=True)
        if not args.whole:
            print("NOTE make lint-full fails on the unmutated tree, so each mutant is linted in its unit")

    # Baselines and mutants share one pool, and a kill only counts where the unmutated tree
    # passes the same command. The baselines go first, then the mutants longest first, so that
    # no long run is left for the end. A fault that survived before runs every case of its
    # testbench, and one that was killed is taken to stop halfway.
    def bench(command):
        match = re.search(r"dv/unit/(\w+)/", command)
        return match.group(1) if match else "top"

    def expected(row):
        if settled(row):
            return 0
        return cost(row["test"]) / (1 if row["result"] == "survived" else 2)

    tested = [r for r in rows if r["test"]]
    order = sorted({bench(r["test"]) for r in tested}, key=lambda b: (-cost(f"dv/unit/{b}/"), b))
    commands = sorted({c for r in tested for c in commands_of(r)}, key=lambda c: (order.index(bench(c)), c))
    mutants = sorted(tested, key=lambda r: (-expected(r), int(r["id"])))
    tasks = [("base", c) for c in commands] + [("mutant", r) for r in mutants]

    # The generated model names its own source paths, and chan passes its tree in -DRTL_DIR, so
    # ccache can only serve a copy at the path of an earlier one. A testbench reuses its trees,
    # and a worker takes the first task whose testbench has a free tree or none yet, so that two
    # workers build one testbench in a second tree, with a cold cache, only when nothing else
    # is left.
    lock = threading.Lock()
    free = {b: [] for b in order}
    made = {}
    pending = list(range(len(tasks)))
    results = [None] * len(tasks)

    def bench_of(task):
        kind, item = task
        return bench(item if kind == "base" else item["test"])

    def pick():
        with lock:
            if not pending:
                return None, None
            chosen = next((p for p, i in enumerate(pending)
                           if free[bench_of(tasks[i])] or bench_of(tasks[i]) not in made), 0)
            index = pending.pop(chosen)
            name = bench_of(tasks[index])
            if free[name]:
                return index, free[name].pop()
            made[name] = made.get(name, 0) + 1
            return index, os.path.join(args.build, f"{name}{made[name]}")

    def work(task, tree):
        kind, item = task
        start = time.monotonic()
        verdict = None
        try:
            verdict = run_baseline(args, tree, item) if kind == "base" else run_one(args, tree, item)
            return verdict
        finally:
            label = "base " + item if kind == "base" else "mutant " + item["id"]
            seconds = time.monotonic() - start
            with lock:
                free[bench_of(task)].append(tree)
                with open(os.path.join(args.logs, "tasks.txt"), "a") as tasks_file:
                    tasks_file.write(f"{label}\t{os.path.basename(tree)}\t{seconds:.1f} s\t{verdict}\n")

    def worker():
        while True:
            index, tree = pick()
            if index is None:
                return
            results[index] = work(tasks[index], tree)

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for done in [pool.submit(worker) for _ in range(args.jobs)]:
            done.result()
    baseline = {t[1]: r for t, r in zip(tasks, results) if t[0] == "base"}
    verdicts = {t[1]["id"]: r for t, r in zip(tasks, results)
                if t[0] == "mutant" and all(baseline[c] for c in commands_of(t[1]))}
    for command, passed in baseline.items():
        if not passed:
            print(f"FAIL baseline {command}: {'timed out' if passed is None else 'fails'}")

    passed = failed = known = 0
    listed = known_survivors()
    for row in rows:
        if not row["test"]:
            verdict = "no test"
        elif row["id"] not in verdicts:
            verdict = "baseline fails"
        else:
            verdict = verdicts[row["id"]]
        # a survivor passes only when waived or proved equivalent
        ok = verdict == "killed" or (verdict in ("survived", "settled") and settled(row))
        # a listed survivor is reported as known and does not fail the run, like a listed test
        listed_survivor = not ok and verdict == "survived" and row["id"] in listed
        passed += ok
        known += listed_survivor
        failed += not ok and not listed_survivor
        label = "PASS" if ok else "KNOWN" if listed_survivor else "FAIL"
        print(f"{label} mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}")
    # the table is read again so that notes written during a long run are kept
    if args.record:
        table = read_table()
        for row in table:
            if row["id"] in verdicts and not settled(row):
                row["result"] = verdicts[row["id"]]
        write_table(table)
    print(f"known: {known}")
    print(f"{passed} passed, {failed} failed")
    return failed


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", default="wadowice")
    d.add_argument("--units", nargs="+", default=UNITS)
    d.add_argument("--test", nargs="*", default=[], help="unit=command")
    d.add_argument("--kind", choices=["control", "data"], help="draw only this kind")
    m = sub.add_parser("remove")
    m.add_argument("--ids", nargs="+", required=True)
    m.add_argument("--reason", required=True, choices=["no build", "line gone"])
    r = sub.add_parser("run")
    r.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    r.add_argument("--timeout", type=int, default=1200)
    r.add_argument("--record", action="store_true", help="write each verdict into the table")
    r.add_argument("--only", nargs="*")
    r.add_argument("--jobs", type=int, default=2)
    r.add_argument("--baselines", help="unit.txt of a make test run on the same clean commit")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "remove":
        remove(args)
        return 0
    return 1 if run(args) else 0


if __name__ == "__main__":
    sys.exit(main())
