#!/usr/bin/env python3
"""Prove surviving mutants equivalent with eqy, from dv/mutants/mutant<id>.eqy, or with sby from
dv/mutants/mutant<id>.sby where the proof needs an invariant of the reachable states."""
import argparse
import glob
import importlib.util
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))

spec = importlib.util.spec_from_file_location("mutants", os.path.join(ROOT, "scripts", "mutants.py"))
mutants = importlib.util.module_from_spec(spec)
spec.loader.exec_module(mutants)


def proofs():
    names = sorted(n for n in os.listdir(HERE) if n.startswith("mutant") and n.endswith((".eqy", ".sby")))
    return [n[len("mutant"):-len(".eqy")] for n in names]


def prove(args, row):
    work = os.path.join(args.build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, side, "rtl"))
    if not mutants.apply(os.path.join(work, "gate"), row):
        return "line gone"

    # sby reads gate/ and the harness next to its configuration
    config = os.path.join(HERE, "mutant" + row["id"] + ".sby")
    if os.path.exists(config):
        for name in [config] + glob.glob(os.path.join(HERE, "mutant" + row["id"] + "_*.sv")):
            shutil.copy(name, work)
        with open(os.path.join(work, "sby.log"), "w") as log:
            try:
                done = subprocess.run(["sby", "-f", "-d", "sby", os.path.basename(config)], cwd=work,
                                      stdout=log, stderr=subprocess.STDOUT, timeout=args.timeout)
            except subprocess.TimeoutExpired:
                return "timed out"
        with open(os.path.join(work, "sby.log")) as log:
            text = log.read()
        return "proved" if done.returncode == 0 and "DONE (PASS" in text else "not proved"

    # eqy reads gold/ and gate/ relative to the folder it runs in
    config = os.path.join(HERE, "mutant" + row["id"] + ".eqy")
    with open(os.path.join(work, "eqy.log"), "w") as log:
        try:
            done = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", "eqy", config],
                                  cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=args.timeout)
        except subprocess.TimeoutExpired:
            return "timed out"
    with open(os.path.join(work, "eqy.log")) as log:
        text = log.read()
    if done.returncode == 0 and "Successfully proved designs equivalent" in text:
        return "proved"
    return "not proved"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, every mutant<id>.eqy by default")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutant-proofs"))
    parser.add_argument("--jobs", type=int, default=2)
    # mutant 15 needs about 100 minutes with two jobs on a loaded machine
    parser.add_argument("--timeout", type=int, default=10800)
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)

    table = {row["id"]: row for row in mutants.read_table()}
    passed = failed = 0
    for number in args.ids or proofs():
        if number not in table:
            verdict = "not in dv/mutants.tsv"
        elif not any(os.path.exists(os.path.join(HERE, "mutant" + number + ext)) for ext in (".eqy", ".sby")):
            verdict = "no eqy or sby file"
        else:
            verdict = prove(args, table[number])
        ok = verdict == "proved"
        passed += ok
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} mutant {number} {verdict}", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
