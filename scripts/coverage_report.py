#!/usr/bin/env python3
"""Line and branch coverage of the RTL per file and unit, after exclusions,
and the state of the test plan's cover points."""

import argparse
import shlex
import sys
from collections import defaultdict
from pathlib import Path


class Failure(Exception):
    pass


def read_lcov(path):
    """Per file: {line: count} and [(line, id, count)] from an LCOV trace."""
    lines = defaultdict(dict)
    arms = defaultdict(list)
    name = None
    for text in Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            name = text[3:]
            lines[name]
        elif text.startswith("DA:") and name:
            number, count = text[3:].split(",")[:2]
            lines[name][int(number)] = int(count)
        elif text.startswith("BRDA:") and name:
            number, block, branch, count = text[5:].split(",")
            arms[name].append((int(number), f"{block}.{branch}", 0 if count == "-" else int(count)))
    return lines, arms


def find_line(root, name, text, origin):
    source = root / name
    if not source.is_file():
        raise Failure(f"{origin}: {name} does not exist")
    hits = [n for n, line in enumerate(source.read_text().splitlines(), 1) if text in line]
    if len(hits) != 1:
        raise Failure(f"{origin}: '{text}' is on {len(hits)} lines of {name}, expected one")
    return hits[0]


def line_range(root, name, where, origin):
    """Lines of a file named by *, "text", or "first".."last"."""
    if where == "*":
        return None
    parts = where.split("..")
    first = find_line(root, name, parts[0], origin)
    last = find_line(root, name, parts[1], origin) if len(parts) > 1 else first
    if last < first:
        raise Failure(f"{origin}: the range ends before it starts")
    return range(first, last + 1)


def read_table(path):
    """Rows of a whitespace table with quoted fields; # starts a comment."""
    rows = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        rows.append((f"{path}:{number}", shlex.split(text)))
    return rows


def read_exclusions(path, root):
    excluded = defaultdict(set)
    whole = {}
    for origin, words in read_table(path):
        if len(words) < 3:
            raise Failure(f"{origin}: needs a file, a place and a reason")
        name, where, reason = words[0], words[1], " ".join(words[2:])
        lines = line_range(root, name, where, origin)
        if lines is None:
            whole[name] = reason
        else:
            excluded[name].update(lines)
    return excluded, whole


def read_units(root, prefix):
    """Unit of each RTL file, from the rtl/<dir>/<unit>.f lists."""
    units = {}
    for listing in sorted((root / prefix).rglob("*.f")):
        if listing.parent == root / prefix:
            continue
        for word in listing.read_text().split():
            if word.endswith(".sv"):
                units.setdefault(word, listing.stem)
    return units


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("lcov", help="LCOV trace of the merged run")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions")
    parser.add_argument("--cover-points", default="dv/coverage/cover_points.list")
    parser.add_argument("--user-points", help="counted cover properties: count file:line name")
    parser.add_argument("--results", help="test results: name passed|failed")
    parser.add_argument("--sources", help="source files that the passing tests compiled")
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--uncovered", action="store_true",
                        help="list every line and branch arm not reached, with its source")
    parser.add_argument("--root", default=".")
    options = parser.parse_args()
    root = Path(options.root).resolve()

    try:
        lines, arms = read_lcov(options.lcov)
        excluded, whole = read_exclusions(options.exclusions, root)
    except (OSError, ValueError, Failure) as error:
        print(f"coverage report: {error}")
        return 1

    # Per file, after exclusions
    rows = []
    totals = defaultdict(lambda: [0, 0, 0, 0])
    units = read_units(root, options.prefix)
    sources = sorted(str(p.relative_to(root)) for p in (root / options.prefix).rglob("*.sv"))
    compiled = None
    if options.sources:
        compiled = set(Path(options.sources).read_text().split())
    unmeasured, empty = [], []
    for name in sources:
        if name in whole:
            continue
        if name not in lines and name not in arms:
            if compiled is not None and name in compiled:
                empty.append(name)
            else:
                unmeasured.append(name)
            continue
        skip = excluded.get(name, set())
        file_lines = {n: c for n, c in lines[name].items() if n not in skip}
        file_arms = [a for a in arms[name] if a[0] not in skip]
        counts = [sum(1 for c in file_lines.values() if c), len(file_lines),
                  sum(1 for a in file_arms if a[2]), len(file_arms)]
        missed = sorted({n for n, c in file_lines.items() if not c}
                        | {a[0] for a in file_arms if not a[2]})
        rows.append((name, counts, missed))
        for key in (units.get(name, Path(name).stem), "total"):
            for i in range(4):
                totals[key][i] += counts[i]

    print(f"{'file':44} {'lines':>15} {'branches':>15}")
    for name, (lh, lf, bh, bf), missed in rows:
        print(f"{name:44} {lh:5}/{lf:<5} {percent(lh, lf):5.1f}% {bh:5}/{bf:<5} {percent(bh, bf):5.1f}%")
    print()
    print(f"{'unit':44} {'lines':>15} {'branches':>15}")
    for key in sorted(k for k in totals if k != "total") + ["total"]:
        lh, lf, bh, bf = totals[key]
        print(f"{key:44} {lh:5}/{lf:<5} {percent(lh, lf):5.1f}% {bh:5}/{bf:<5} {percent(bh, bf):5.1f}%")
    if options.uncovered:
        for name, _, missed in rows:
            text = (root / name).read_text().splitlines()
            for number in missed:
                print(f"uncovered: {name}:{number}: {text[number - 1].strip()}")
    for name, reason in sorted(whole.items()):
        print(f"excluded: {name}: {reason}")

    if empty:
        print(f"compiled, no statement to count: {' '.join(empty)}")

    status = 0
    lh, lf, bh, bf = totals["total"]
    if unmeasured:
        status = 1
        print(f"not measured (no test builds them): {' '.join(unmeasured)}")
    if not lf or percent(lh, lf) < options.minimum or percent(bh, bf) < options.minimum:
        status = 1
        print(f"line {percent(lh, lf):.1f}% and branch {percent(bh, bf):.1f}% against {options.minimum:.0f}%")

    # Cover points of the test plan
    user = defaultdict(int)
    if options.user_points and Path(options.user_points).is_file():
        for text in Path(options.user_points).read_text().splitlines():
            count, _, label = text.split(None, 2)
            user[label] += int(count)
    results = {}
    if options.results and Path(options.results).is_file():
        for text in Path(options.results).read_text().splitlines():
            words = text.split()
            results[words[0]] = words[1] == "passed"
    reached, missed = 0, []
    try:
        points = read_table(options.cover_points)
    except OSError as error:
        print(f"coverage report: {error}")
        return 1
    for origin, words in points:
        if len(words) < 3:
            print(f"{origin}: needs an event, a measure and its target")
            status = 1
            continue
        event, measure, target = words[0], words[1], words[2:]
        try:
            if measure == "test":
                hit = all(results.get(name, False) for name in target)
            elif measure == "cover":
                hit = all(user.get(label, 0) > 0 for label in target)
            elif measure in ("line", "branch"):
                name, text = target[0], target[1]
                number = find_line(root, name, text, origin)
                if measure == "line":
                    hit = lines.get(name, {}).get(number, 0) > 0
                else:
                    on_line = [a for a in arms.get(name, []) if a[0] == number]
                    if not on_line:
                        raise Failure(f"{origin}: no branch on {name}:{number}")
                    hit = all(a[2] for a in on_line)
            else:
                raise Failure(f"{origin}: unknown measure '{measure}'")
        except Failure as error:
            print(error)
            status = 1
            missed.append(event)
            continue
        if hit:
            reached += 1
        else:
            missed.append(event)
    print(f"cover points: {reached} of {len(points)} reached")
    for event in missed:
        print(f"cover point not reached: {event}")
    if missed:
        status = 1
    print("coverage " + ("met" if status == 0 else "not met"))
    return status


if __name__ == "__main__":
    sys.exit(main())
