#!/usr/bin/env python3
"""Passes only if a synthesis run record says that every asked-for rule passed."""

import json
import sys


def main(path, status):
    try:
        with open(path) as handle:
            record = json.load(handle)
    except (OSError, ValueError) as error:
        print(f"{path}: no readable run record ({error})")
        return 1

    if record.get("exit_code") != status:
        print(f"{path}: the record says exit code {record.get('exit_code')}, the run gave {status}")
        return 1

    checks = {check.get("name"): check.get("state") for check in record.get("checks", [])}
    reasons = [f"{r.get('code')} {r.get('detail', '')}".strip() for r in record.get("reasons", [])]
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        print(f"{path}: run ended '{record.get('end')}' with exit code {record.get('exit_code')}")
        for reason in reasons:
            print(f"  {reason}")
        return 1
    if checks.get("ran") != "pass" or checks.get("lint_rules") != "pass":
        print(f"{path}: the lint rules were not checked ({checks})")
        return 1
    counts = record.get("counts", {})
    print(f"{path}: rules passed, {counts.get('warnings', 0)} warnings")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 3 or not sys.argv[2].isdigit():
        sys.exit("usage: check_run_record.py RECORD.json EXIT_STATUS")
    sys.exit(main(sys.argv[1], int(sys.argv[2])))
