#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test there."""
import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import subprocess
import sys


def tracked_files():
    out = subprocess.run(["git", "ls-files"], capture_output=True, text=True, check=True)
    return out.stdout.split()


def make_copy(row, root):
    copy = os.path.join(root, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    for path in tracked_files():
        if path.startswith(("doc/", "model/")):
            continue
        target = os.path.join(copy, path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(path, target)
    return copy


def apply(row, copy):
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    # A line that moved since the draw is found again by its text, if that is unique
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = re.match(r"\s*", lines[index]).group(0)
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return ""


def proof_of(row):
    # A row shown equivalent has its own miter proof, named after its id
    found = glob.glob(os.path.join("formal", "mutants", row["id"].lower() + "_*.sby"))
    return found[0] if len(found) == 1 else None


def run_proof(row, root, proof, timeout):
    out = os.path.join(root, "proofs")
    command = [sys.executable, "formal/mutants/run_proofs.py", "--out", out,
               "--timeout", str(timeout), proof]
    result = subprocess.run(command, capture_output=True, text=True)
    log = result.stdout + result.stderr
    if result.returncode == 0 and re.search(r"^1 passed, 0 failed", log, re.MULTILINE):
        return row, "proved equivalent by " + proof, log
    return row, "equivalence proof failed", log


def run_one(row, root, timeout, proof_timeout, find=None):
    proof = proof_of(row)
    if proof and not find:
        return run_proof(row, root, proof, proof_timeout)
    copy = make_copy(row, root)
    problem = apply(row, copy)
    if problem:
        return row, problem, ""
    tests = find.get(row["unit"], row["test"]) if find else row["test"]
    command = ["make", "-s", "test", f"TESTS={tests}", "TEST_JOBS=1",
               f"TEST_TIMEOUT={timeout}"]
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True)
    log = result.stdout + result.stderr
    summary = re.search(r"^(\d+) passed, (\d+) failed", log, re.MULTILINE)
    if not summary or summary.group(1) == "0" and summary.group(2) == "0":
        return row, "test did not run", log
    if int(summary.group(2)) == 0:
        return row, "survived", log
    if find:
        failing = re.findall(r"^FAIL +(\S+):", log, re.MULTILINE)
        return row, "caught by " + " ".join(failing), log
    # Only the testbench's own verdict counts: a failed check, a failed
    # assertion or its cycle watchdog. A wall-clock stop or a build error is no kill.
    test_log = os.path.join(copy, "build", "test", row["test"], "sim.log")
    text = open(test_log).read() if os.path.exists(test_log) else ""
    if re.search(r"no end after \d+ s", log):
        return row, "wall-clock time-out (no kill)", log
    if "TEST FAILED" in text or re.search(r"[Aa]ssertion .*fail|failed assertion", text):
        return row, "killed", log
    return row, "build or run error (no kill)", log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="dv/mutants/ci_units.list",
                        help="units whose rows run; every row with --all")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--all", action="store_true")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--proof-timeout", type=int, default=240,
                        help="wall-clock seconds of one equivalence proof")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--ids", help="comma-separated row ids to run")
    parser.add_argument("--find", action="append", default=[],
                        help="UNIT=GLOB: run the unit's tests matching GLOB and name those that fail")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))
    units = None
    if not args.all:
        with open(args.units) as handle:
            units = {line.split("#")[0].strip() for line in handle} - {""}
        rows = [row for row in rows if row["unit"] in units]
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    find = dict(item.split("=", 1) for item in args.find) or None
    waived = {}
    if os.path.exists(args.waivers):
        with open(args.waivers) as handle:
            for record in csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"):
                waived[record["id"]] = record["reason"]
    if len(waived) > 2:
        print("more than two waived mutants")
        return 1
    if not rows:
        print("no mutant rows selected")
        return 1

    os.makedirs(args.out, exist_ok=True)
    killed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, os.path.abspath(args.out), args.timeout,
                               args.proof_timeout, find)
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, log = future.result()
            with open(os.path.join(args.out, row["id"] + ".log"), "w") as handle:
                handle.write(log)
            if outcome == "killed" or outcome.startswith("proved equivalent"):
                killed += 1
            elif outcome == "survived" and row["id"] in waived:
                outcome = "survived, waived: " + waived[row["id"]]
                killed += 1
            else:
                failed += 1
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}", flush=True)
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
