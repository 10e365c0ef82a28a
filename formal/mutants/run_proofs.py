#!/usr/bin/env python3
"""Proves mutant rows equivalent to the RTL, one miter proof per formal/mutants/m*.sby."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "scripts"))

from run_mutants import apply  # noqa: E402


def read_rows(table):
    with open(table) as handle:
        lines = (line for line in handle if not line.startswith("#"))
        return {row["id"]: row for row in csv.DictReader(lines, delimiter="\t")}


def listed_files(sby):
    files = []
    section = None
    with open(sby) as handle:
        for line in handle:
            text = line.strip()
            if text.startswith("["):
                section = text
            elif section == "[files]" and text and not text.startswith("#"):
                files.append(text.split()[-1])
    return files


def make_mutant(row, stage):
    # The row is applied by the mutant runner's own code, to a copy
    copy = os.path.join(stage, "tree")
    target = os.path.join(copy, row["file"])
    os.makedirs(os.path.dirname(target), exist_ok=True)
    shutil.copy2(os.path.join(ROOT, row["file"]), target)
    problem = apply(row, copy)
    if problem:
        return problem
    with open(os.path.join(ROOT, row["file"])) as handle:
        original = handle.read()
    with open(target) as handle:
        mutated = handle.read()
    if mutated == original:
        return "row changed nothing"

    # Both copies are read into one design, so the mutant gets its own name
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    mutated, count = re.subn(rf"^module {module}\b", f"module {module}_mutant", mutated,
                             flags=re.MULTILINE)
    if count != 1:
        return f"module {module} not found once"
    os.makedirs(os.path.join(stage, "mutant"), exist_ok=True)
    with open(os.path.join(stage, "mutant", f"{module}_mutant.sv"), "w") as handle:
        handle.write(mutated)
    return ""


def run_one(sby, rows, out, timeout):
    name = os.path.splitext(os.path.basename(sby))[0]
    ident = name.split("_")[0].upper()
    row = rows.get(ident)
    if row is None:
        return name, False, f"no row {ident} in the mutant table", 0.0
    stage = os.path.join(out, name)
    shutil.rmtree(stage, ignore_errors=True)
    os.makedirs(stage)
    problem = make_mutant(row, stage)
    if problem:
        return name, False, f"mutant not made: {problem}", 0.0

    # Stage every listed file beside a copy of the .sby, so paths resolve alike
    for path in listed_files(sby):
        if path.startswith("mutant/"):
            continue
        target = os.path.join(stage, path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(os.path.join(ROOT, path), target)
    shutil.copy2(sby, os.path.join(stage, name + ".sby"))

    log = os.path.join(stage, "sby.log")
    start = time.monotonic()
    environment = dict(os.environ, TMPDIR="/tmp")
    with open(log, "w") as handle:
        try:
            process = subprocess.Popen(["sby", "-f", "-d", "work", name + ".sby"], cwd=stage,
                                       stdout=handle, stderr=subprocess.STDOUT, env=environment,
                                       start_new_session=True)
        except FileNotFoundError:
            return name, False, "sby is not on PATH", 0.0
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The solvers run below sby, so the whole group is stopped
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return name, False, f"no result after {timeout} s, see {log}", time.monotonic() - start
    elapsed = time.monotonic() - start
    with open(log) as handle:
        verdicts = re.findall(r"DONE \((\w+)", handle.read())
    verdict = verdicts[-1] if verdicts else f"no verdict (exit {code})"
    if code == 0 and verdict == "PASS":
        return name, True, "proved", elapsed
    return name, False, f"{verdict}, see {log}", elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants/mutants.tsv"))
    parser.add_argument("--out", default=os.path.join(ROOT, "build/mutant_proofs"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=240,
                        help="seconds for one proof; a proof still running then fails")
    parser.add_argument("proofs", nargs="*", help=".sby files, all of formal/mutants/ if none")
    args = parser.parse_args()

    proofs = args.proofs or sorted(
        os.path.join(ROOT, "formal/mutants", name)
        for name in os.listdir(os.path.join(ROOT, "formal/mutants"))
        if re.match(r"m\d+_.*\.sby$", name))
    if not proofs:
        print("no proofs found")
        print("0 passed, 1 failed")
        return 1
    rows = read_rows(args.table)
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    passed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, os.path.abspath(sby), rows, out, args.timeout)
                   for sby in proofs]
        for future in concurrent.futures.as_completed(futures):
            name, proved, outcome, elapsed = future.result()
            if proved:
                passed += 1
                print(f"PASS {name} ({elapsed:.0f} s)", flush=True)
            else:
                failed += 1
                print(f"FAIL {name}: {outcome} ({elapsed:.0f} s)", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
