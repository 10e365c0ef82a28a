#!/usr/bin/env python3
"""Pass or fail one routed block from its sign-off figures and equivalence verdict."""
import sys


def read_figures(path, problems):
    corners = {}
    figures = {}
    try:
        lines = open(path).read().splitlines()
    except OSError:
        problems.append(f"no sign-off figures ({path})")
        return corners, figures
    for number, line in enumerate(lines, 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "corner":
            try:
                pairs = dict(zip(words[2::2], (float(w) for w in words[3::2])))
            except ValueError:
                problems.append(f"{path}:{number}: unreadable corner line")
                continue
            corners[words[1]] = pairs
        else:
            figures[words[0]] = " ".join(words[1:])
    return corners, figures


def read_equivalence(path, unit, problems):
    try:
        lines = [line.strip() for line in open(path).read().splitlines() if line.strip()]
    except OSError:
        problems.append(f"no equivalence verdict ({path})")
        return "none"
    if lines[-2:] == [f"equivalent: {unit}", "exit 0"]:
        return "equivalent"
    verdict = lines[-2] if len(lines) >= 2 else "no verdict"
    problems.append(f"equivalence: {verdict}")
    return verdict


def main():
    unit, figures_path, equivalence_path = sys.argv[1:4]
    problems = []
    corners, figures = read_figures(figures_path, problems)

    for corner in ("WC", "BC"):
        if corner not in corners:
            problems.append(f"corner {corner} not timed")
            continue
        for key in ("setup_ps", "hold_ps"):
            if key not in corners[corner]:
                problems.append(f"no {key} at {corner}")
        if corners[corner].get("setup_ps", 0) < 0:
            problems.append(f"setup {corners[corner]['setup_ps']:.1f} ps at {corner}")
        if corners[corner].get("hold_ps", 0) < 0:
            problems.append(f"hold {corners[corner]['hold_ps']:.1f} ps at {corner}")

    for key in ("instances", "macros", "routed_nets"):
        if not figures.get(key, "").isdigit():
            problems.append(f"no {key} figure")
    if figures.get("routed_nets") == "0":
        problems.append("no routed net")
    if figures.get("unrouted_nets") != "0":
        problems.append(f"unrouted nets {figures.get('unrouted_nets')}")
    if figures.get("drc_violations") != "0":
        problems.append(f"router DRC {figures.get('drc_violations')}")

    equivalence = read_equivalence(equivalence_path, unit, problems)

    timing = ", ".join(
        f"{corner} setup {values.get('setup_ps', float('nan')):.1f} ps "
        f"(TNS {values.get('setup_tns_ps', float('nan')):.1f}) "
        f"hold {values.get('hold_ps', float('nan')):.1f} ps"
        for corner, values in sorted(corners.items(), reverse=True))
    verdict = "PASS" if not problems else "FAIL: " + "; ".join(problems)
    print(f"{unit}: {verdict} ({figures.get('instances')} instances, "
          f"{figures.get('macros')} macros, die {figures.get('die_um')} um, "
          f"{figures.get('routed_nets')} routed nets, {figures.get('unrouted_nets')} unrouted, "
          f"DRC {figures.get('drc_violations')}, {timing}, {equivalence})")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
