#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table (deliberate test bugs)."""
import argparse
import csv
import os
import re
import subprocess
import sys

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-to-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("not-dropped", r"!(?=[A-Za-z_(])", ""),
    ("bitand-to-or", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-and", r"(?<=\s)\|(?=\s)", "&"),
    ("fill-zero-to-one", r"'0\b", "'1"),
]

# Control logic: conditions, and state, handshake and counter registers
CONTROL_WORDS = re.compile(
    r"(\bif\s*\(|\bcase\s*\(|state|valid|ready|count|cnt|lock|first|last|start|pend|full|"
    r"empty|busy|armed)", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|logic|input|output|localparam|parameter|typedef|import|module|"
                  r"endmodule|assert|property|endproperty|a_|cover|`|function|endfunction|"
                  r"return|end\b|begin\b|else\s*begin|default:|\$)")


def logic_lines(path):
    in_assert = False
    lines = []
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            if "`ifndef SYNTHESIS" in text:
                in_assert = True
            if in_assert:
                continue
            stripped = text.split("//")[0]
            if not stripped.strip() or SKIP.match(stripped):
                continue
            if any(re.search(op[1], stripped) for op in OPERATORS):
                lines.append((number, text.rstrip("\n")))
    return lines


def added_lines(path, since):
    """Line numbers of path that were added or changed after revision since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first, length = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(first, first + length))
    if not diff and subprocess.run(["git", "cat-file", "-e", f"{since}:{path}"],
                                   capture_output=True).returncode != 0:
        with open(path) as handle:
            numbers.update(range(1, len(handle.read().splitlines()) + 1))
    return numbers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--unit", action="append", required=True,
                        help="UNIT=COUNT=TEST, files from rtl/*/UNIT*.sv")
    parser.add_argument("--seed", default="bolan-imux-mutants")
    parser.add_argument("--since", help="draw only from lines added after this git revision")
    parser.add_argument("--skip", action="append", default=[],
                        help="leave out this file, e.g. one whose lines only moved there after --since")
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1

    seed_file = "build/mutants/seed"
    os.makedirs(os.path.dirname(seed_file), exist_ok=True)
    with open(seed_file, "w") as handle:
        handle.write((args.seed + "\n") * 4096)

    for spec in args.unit:
        unit, count, test = spec.split("=")
        count = int(count)
        candidates = {"control": [], "data": []}
        for root, _, files in os.walk("rtl"):
            for name in sorted(files):
                if name.startswith(unit) and name.endswith(".sv"):
                    path = os.path.join(root, name)
                    if path in args.skip:
                        continue
                    fresh = added_lines(path, args.since) if args.since else None
                    for number, text in logic_lines(path):
                        if fresh is not None and number not in fresh:
                            continue
                        kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "data"
                        candidates[kind].append(f"{path}:{number}")
        want = {"control": (count + 1) // 2, "data": count // 2}
        for kind in ("control", "data"):
            pool = "\n".join(candidates[kind]) + "\n"
            drawn = subprocess.run(["shuf", f"--random-source={seed_file}"], input=pool,
                                   capture_output=True, text=True, check=True).stdout.split()
            taken = 0
            for item in drawn:
                if taken == want[kind]:
                    break
                path, number = item.rsplit(":", 1)
                with open(path) as handle:
                    old = handle.read().splitlines()[int(number) - 1]
                if any(row["file"] == path and row["old"] == old.strip() for row in rows):
                    continue
                for op_name, pattern, repl in OPERATORS:
                    code = old.split("//")[0]
                    if re.search(pattern, code):
                        new = re.sub(pattern, repl, code, count=1).rstrip()
                        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path,
                                     "line": number, "class": kind, "operator": op_name,
                                     "old": old.strip(), "new": new.strip(), "test": test})
                        next_id += 1
                        taken += 1
                        break
            if taken < want[kind]:
                print(f"{unit}: only {taken} {kind} lines for {want[kind]}", file=sys.stderr)

    with open(args.table, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is one fault that scripts/run_mutants.py\n"
                     "# applies to a copy of the tree, never to the product. Drawn by\n"
                     "# scripts/draw_mutants.py; later draws only add rows.\n")
        writer = csv.DictWriter(handle, fieldnames=["id", "unit", "file", "line", "class",
                                                    "operator", "old", "new", "test"],
                                delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
