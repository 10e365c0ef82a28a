#!/usr/bin/env python3
"""Runs one CI step and reports its wall-clock and CPU time."""

import argparse
import os
import subprocess
import sys
import time


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     usage="%(prog)s NAME [--record FILE] -- COMMAND...")
    parser.add_argument("name", help="name of the step in the report")
    parser.add_argument("--record", help="file that gets one line per step")
    words = sys.argv[1:]
    if "--" not in words or words.index("--") == len(words) - 1:
        parser.error("no command given after --")
    split = words.index("--")
    options = parser.parse_args(words[:split])
    command = words[split + 1:]

    # wait4 gives the CPU time of the step's whole process tree, every job of
    # make and every run that they waited for
    start = time.monotonic()
    process = subprocess.Popen(command)
    _, status, usage = os.wait4(process.pid, 0)
    wall = time.monotonic() - start
    code = os.waitstatus_to_exitcode(status)

    cpu = usage.ru_utime + usage.ru_stime
    line = (f"{options.name}: wall {wall:.0f} s, CPU {cpu:.0f} s "
            f"(user {usage.ru_utime:.0f} s, system {usage.ru_stime:.0f} s), exit {code}")
    print(f"time of {line}", flush=True)
    if options.record:
        with open(options.record, "a") as record:
            record.write(f"{options.name} {wall:.1f} {cpu:.1f} {code}\n")
    return code if code >= 0 else 128 - code


if __name__ == "__main__":
    sys.exit(main())
