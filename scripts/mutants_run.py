#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import io
import json
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "doc", "mutants.rst")
UNITS = os.path.join(ROOT, "dv", "mutants", "units.list")
RUNNER = os.path.join(ROOT, "dv", "run_tests.py")
PROOF = os.path.join(ROOT, "scripts", "mutant_proof.sh")
ROW_PREFIX = '   "M'


class Mutant:
    def __init__(self, fields):
        self.id, self.unit, self.location, self.old, self.new, self.test, self.result = fields
        self.outcome = ""
        self.detail = ""


def read_table():
    if not os.path.exists(TABLE):
        return [], []
    lines = open(TABLE).read().split("\n")
    mutants = []
    for index, line in enumerate(lines):
        if line.startswith(ROW_PREFIX):
            fields = next(csv.reader(io.StringIO(line.strip()), skipinitialspace=True))
            if len(fields) != 7:
                sys.exit(f"mutants: cannot read row {index + 1} of doc/mutants.rst")
            mutants.append(Mutant(fields))
    return lines, mutants


def read_units():
    if not os.path.exists(UNITS):
        sys.exit("mutants: dv/mutants/units.list is missing")
    units = []
    for line in open(UNITS):
        words = line.split("#", 1)[0].split()
        units += words[:1]
    return units


def quote(value):
    return '"' + value.replace('"', '""') + '"'


def record(mutants):
    """Rewrites only the result cell of each row, so the rest of the table stays as it was."""
    lines = open(TABLE).read().split("\n")
    rows = {mutant.id: mutant for mutant in mutants}
    for index, line in enumerate(lines):
        if not line.startswith(ROW_PREFIX):
            continue
        mutant = rows.get(next(csv.reader(io.StringIO(line.strip())))[0])
        if mutant is None or mutant.result.startswith("waived"):
            continue
        cell = ", " + quote(mutant.result)
        if not line.endswith(cell):
            sys.exit(f"mutants: cannot find the result cell of {mutant.id} in doc/mutants.rst")
        lines[index] = line[:-len(cell)] + ", " + quote(mutant.outcome)
    open(TABLE, "w").write("\n".join(lines))


def run_tests(rtl, out, tests, jobs=1, stop_after_fail=False):
    command = [sys.executable, RUNNER, "--rtl", rtl, "--out", out, "--table", "all", "--simulator", "main",
               "-j", str(jobs)]
    if stop_after_fail:
        command.append("--stop-after-fail")
    for test in sorted(set(tests)):
        command += ["--only", test]
    with open(out + ".log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    results_path = os.path.join(out, "results.json")
    if not os.path.exists(results_path):
        return None
    return json.load(open(results_path))


def apply(mutant, rtl):
    """Writes the mutant into the copy of rtl/ and returns an error text or ''."""
    path_text, _, number = mutant.location.rpartition(":")
    path = os.path.join(rtl, os.path.relpath(os.path.join(ROOT, path_text), os.path.join(ROOT, "rtl")))
    if not os.path.exists(path):
        return f"{path_text} is gone"
    lines = open(path).read().split("\n")
    index = int(number) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == mutant.old):
        matches = [i for i, line in enumerate(lines) if line.strip() == mutant.old]
        if len(matches) != 1:
            return f"line '{mutant.old}' is gone from {path_text}"
        index = matches[0]
    indent = re.match(r"\s*", lines[index]).group(0)
    lines[index] = indent + mutant.new
    open(path, "w").write("\n".join(lines))
    return ""


def prove_mutant(mutant, rtl, folder):
    """A row whose catching test is 'proof' is closed by an equivalence proof instead."""
    with open(os.path.join(folder, "proof.log"), "w") as log:
        code = subprocess.run([PROOF, mutant.id, rtl, os.path.join(folder, "proof")], stdout=log,
                              stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL).returncode
    if code == 0:
        mutant.outcome = "equivalent"
    elif code == 1:
        mutant.outcome = "survived"
        mutant.detail = "the proof found a difference"
    else:
        mutant.outcome, mutant.detail = "error", f"the proof did not close, see {folder}/proof.log"
    return mutant


def run_mutant(mutant, out, baseline):
    if mutant.test != "proof" and not baseline.get(mutant.test, False):
        mutant.outcome, mutant.detail = "error", f"test {mutant.test} fails on the clean RTL"
        return mutant
    folder = os.path.join(out, mutant.id)
    shutil.rmtree(folder, ignore_errors=True)
    rtl = os.path.join(folder, "rtl")
    shutil.copytree(os.path.join(ROOT, "rtl"), rtl)
    problem = apply(mutant, rtl)
    if problem:
        mutant.outcome, mutant.detail = "error", problem
        return mutant
    if mutant.test == "proof":
        return prove_mutant(mutant, rtl, folder)
    # A mutant is killed by its first failing entry, so the entries after it are not run.
    # A time-out or a build error is no kill, and the entries after it still run.
    results = run_tests(rtl, os.path.join(folder, "test"), [mutant.test], stop_after_fail=True)
    rows = [row for row in results or [] if "result" in row]
    outcomes = {row["result"] for row in rows}
    if not rows or any("error" in row for row in results):
        mutant.outcome, mutant.detail = "error", "the test runner found no test"
    elif "FAIL" in outcomes:
        mutant.outcome = "killed"
        mutant.detail = ", ".join(f"{row['name']} seed {row['seed']}" for row in rows
                                  if row["result"] == "FAIL")
    elif outcomes & {"BUILD-ERROR", "TIMEOUT", "NOT-RUN"}:
        mutant.outcome = "error"
        mutant.detail = ", ".join(sorted({f"{row['result']} {row['reason']}" for row in rows
                                          if row["result"] != "PASS"}))
    else:
        mutant.outcome = "survived"
    return mutant


def main():
    parser = argparse.ArgumentParser(description="Runs the mutants of doc/mutants.rst.")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    choice = parser.add_mutually_exclusive_group()
    choice.add_argument("--unit", action="append", default=[],
                        help="run this unit's rows (default: the units of dv/mutants/units.list)")
    choice.add_argument("--row", action="append", default=[],
                        help="run these rows only, given by id and separated by commas (M055,M058)")
    parser.add_argument("--record", action="store_true",
                        help="write the outcomes into the Result column of doc/mutants.rst")
    args = parser.parse_args()
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    _, mutants = read_table()
    ids = list(dict.fromkeys(word for text in args.row for word in text.split(",") if word))
    unknown = [name for name in ids if name not in {mutant.id for mutant in mutants}]
    if unknown:
        sys.exit(f"mutants: doc/mutants.rst has no row {', '.join(unknown)}")
    if args.row and not ids:
        sys.exit("mutants: --row names no row")
    units = [] if ids else args.unit or read_units()
    selected = [mutant for mutant in mutants if mutant.id in ids or mutant.unit in units]
    for unit in units:
        if not any(mutant.unit == unit for mutant in mutants):
            print(f"error     unit {unit} is listed but has no rows in doc/mutants.rst")
            selected.append(Mutant(["-", unit, "-", "", "", "", ""]))
            selected[-1].outcome = "error"
    runnable = [mutant for mutant in selected if not mutant.outcome]
    if not selected:
        sys.exit("mutants: no unit is listed in dv/mutants/units.list, so no mutant ran")

    # Every catching test must pass on the clean RTL first, or its kills mean nothing.
    baseline = {}
    tests = {mutant.test for mutant in runnable if mutant.test != "proof"}
    if tests:
        results = run_tests(os.path.join(ROOT, "rtl"), os.path.join(out, "baseline"), tests, args.jobs)
        if results is None:
            print(open(os.path.join(out, "baseline.log")).read())
            sys.exit("mutants: the test runner did not run on the clean RTL")
        for row in results:
            if "result" in row:
                baseline[row["name"]] = baseline.get(row["name"], True) and row["result"] == "PASS"

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, mutant, out, baseline) for mutant in runnable]
        for future in concurrent.futures.as_completed(futures):
            mutant = future.result()
            detail = f" ({mutant.detail})" if mutant.detail else ""
            waived = " waived" if mutant.result.startswith("waived") and mutant.outcome == "survived" else ""
            print(f"{mutant.outcome + waived:<16} {mutant.id} {mutant.unit:<5} {mutant.location:<28} "
                  f"{mutant.test}{detail}", flush=True)

    if args.record:
        record(runnable)

    killed = sum(mutant.outcome == "killed" for mutant in selected)
    proved = sum(mutant.outcome == "equivalent" for mutant in selected)
    survived = [m for m in selected if m.outcome == "survived" and not m.result.startswith("waived")]
    waived = sum(m.outcome == "survived" and m.result.startswith("waived") for m in selected)
    errors = sum(mutant.outcome == "error" for mutant in selected)
    print(f"mutants: {killed} killed, {proved} proved equivalent, {len(survived)} survived, "
          f"{waived} waived, {errors} errors")
    return 1 if survived or errors or not selected else 0


if __name__ == "__main__":
    sys.exit(main())
