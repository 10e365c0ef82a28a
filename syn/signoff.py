#!/usr/bin/env python3
"""Pass or fail one routed block from the figures of pnr_check.tcl."""
import sys

unit, path = sys.argv[1], sys.argv[2]
try:
    lines = open(path).read().splitlines()
except OSError:
    print(f"{unit}: FAIL: no sign-off figures ({path})")
    sys.exit(1)

problems = []
corners = 0
figures = {}
for line in lines:
    words = line.split()
    if words[0] == "corner":
        corners += 1
        setup, hold = float(words[3]), float(words[5])
        if setup < 0:
            problems.append(f"setup {setup:.1f} ps at {words[1]}")
        if hold < 0:
            problems.append(f"hold {hold:.1f} ps at {words[1]}")
        figures[words[1]] = f"{words[1]} setup {setup:.1f} ps hold {hold:.1f} ps"
    else:
        figures[words[0]] = " ".join(words[1:])

if corners < 2:
    problems.append("fewer than two corners timed")
if figures.get("unrouted_nets") != "0":
    problems.append(f"unrouted nets {figures.get('unrouted_nets')}")
if figures.get("drc_violations") != "0":
    problems.append(f"router DRC {figures.get('drc_violations')}")

timing = ", ".join(v for k, v in figures.items() if k in ("WC", "BC"))
verdict = "PASS" if not problems else "FAIL: " + "; ".join(problems)
print(f"{unit}: {verdict} ({figures.get('instances')} instances, die "
      f"{figures.get('die_um')} um, {timing})")
sys.exit(0 if not problems else 1)
