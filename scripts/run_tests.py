#!/usr/bin/env python3
"""Runs every test of the dv/**/tests.list files in the simulator."""

import argparse
import concurrent.futures
import fnmatch
import os
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path


@dataclass
class Test:
    name: str
    origin: str
    filelist: str = ""
    top: str = ""
    seed: str = ""
    args: list = field(default_factory=list)
    random_init: str = ""
    error: str = ""


@dataclass
class Result:
    test: Test
    passed: bool
    reason: str
    seconds: float
    log: str
    cpu: float = 0.0


def parse_line(tokens, origin):
    name = tokens[0]
    if len(tokens) < 4:
        return Test(name, origin, error="needs a name, a file list, a top and a seed")
    test = Test(name, origin, tokens[1], tokens[2], tokens[3])
    if not test.seed.isdigit():
        test.error = f"seed '{test.seed}' is not a number"
        return test
    rest = tokens[4:]
    while rest:
        token = rest.pop(0)
        if token.startswith("+"):
            test.args.append(token)
        elif token == "-G" and rest and "=" in rest[0]:
            test.args += ["-G", rest.pop(0)]
        elif token.startswith("-G") and "=" in token:
            test.args += ["-G", token[2:]]
        elif token.startswith("--random-init="):
            test.random_init = token.split("=", 1)[1]
        else:
            test.error = f"cannot read '{token}'"
            return test
    return test


def read_lists(root):
    tests = []
    seen = {}
    for listing in sorted((root / "dv").rglob("tests.list")):
        relative = listing.relative_to(root)
        for number, line in enumerate(listing.read_text().splitlines(), 1):
            tokens = line.split("#", 1)[0].split()
            if not tokens:
                continue
            test = parse_line(tokens, f"{relative}:{number}")
            if test.name in seen and not test.error:
                test.error = f"name already used at {seen[test.name]}"
            seen.setdefault(test.name, test.origin)
            tests.append(test)
    return tests


def read_known(path):
    known = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            tokens = line.split("#", 1)[0].split(None, 1)
            if tokens:
                known[tokens[0]] = tokens[1].strip() if len(tokens) > 1 else "no reason given"
    return known


def build_key(test):
    """Tests with the same key compile to the same model and differ only in plusargs."""
    compile_args = [a for a in test.args if not a.startswith("+") or a.startswith(("+define+", "+incdir+"))]
    return (test.filelist, test.top, tuple(compile_args), test.random_init)


def run_cycles(test):
    for word in test.args:
        if word.startswith("+run_cycles=") and word.split("=", 1)[1].isdigit():
            return int(word.split("=", 1)[1])
    return 0


def build_command(template, random_init_template, test, build_dir, cache_dir=""):
    values = {
        "filelist": test.filelist,
        "top": test.top,
        "seed": test.seed,
        "build": str(build_dir),
        "cache": str(cache_dir),
        "module": test.random_init,
    }
    extra = [f"+test_name={test.name}"] + test.args
    if test.random_init:
        extra += [word.format(**values) for word in shlex.split(random_init_template)]
    command = []
    for word in shlex.split(template):
        if word == "{args}":
            command += extra
        else:
            command.append(word.format(**values))
    return command


def verdict(returncode, text):
    passed = [line for line in text.splitlines() if line.startswith("TEST PASSED:")]
    failed = [line for line in text.splitlines() if line.startswith("TEST FAILED:")]
    if failed:
        return False, failed[0]
    if returncode < 0:
        return False, f"killed by signal {-returncode}"
    if returncode != 0:
        return False, f"exit code {returncode}"
    if len(passed) != 1:
        return False, f"{len(passed)} 'TEST PASSED' lines, expected one"
    return True, ""


def run_one(test, options, root, cache_dir=""):
    build_dir = Path(options.out) / test.name
    log_path = build_dir / "sim.log"
    if test.error:
        return Result(test, False, f"{test.origin}: {test.error}", 0.0, "")
    if not (root / test.filelist).is_file():
        return Result(test, False, f"file list {test.filelist} is missing", 0.0, "")

    build_dir.mkdir(parents=True, exist_ok=True)
    command = build_command(options.command, options.random_init, test, build_dir, cache_dir)
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("# " + shlex.join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            return Result(test, False, f"cannot start the simulator: {error}", 0.0, "")
        returncode, cpu = wait_with_usage(process, options.timeout)
    seconds = time.monotonic() - start

    if returncode is None:
        return Result(test, False, f"no end after {options.timeout} s", seconds,
                      os.path.relpath(log_path, root), cpu)
    passed, reason = verdict(returncode, log_path.read_text(errors="replace"))
    return Result(test, passed, reason, seconds, os.path.relpath(log_path, root), cpu)


def wait_with_usage(process, timeout):
    """Exit code (None after a time-out) and the CPU seconds of the process and
    every child that it waited for."""
    deadline = time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            _, _, usage = os.wait4(process.pid, 0)
            process.returncode = -signal.SIGKILL
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.2)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--command", required=True,
                        help="simulator command with {filelist} {top} {seed} {build} {cache} {args}")
    parser.add_argument("--random-init", default="",
                        help="options added for --random-init=MODULE, with {module} {seed}")
    parser.add_argument("--tests", default="*", help="globs of test names, space or comma separated")
    parser.add_argument("--jobs", type=int, default=0, help="parallel tests (default: all cores)")
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per test")
    parser.add_argument("--out", default="build/test", help="build folder, one folder per test")
    parser.add_argument("--known", default="dv/known_failing.list")
    parser.add_argument("--root", default=".")
    options = parser.parse_args()

    root = Path(options.root).resolve()
    options.out = str((root / options.out).resolve())
    globs = options.tests.replace(",", " ").split() or ["*"]
    known = read_known(root / options.known)
    tests = [t for t in read_lists(root) if any(fnmatch.fnmatchcase(t.name, g) for g in globs)]
    if not tests:
        print(f"no test matches '{options.tests}'")
        print("0 passed, 0 failed")
        return 1

    # Each job slot has a cache folder of its own, because the simulator
    # recompiles whenever two runs share one. A free slot takes the next test of
    # the build it compiled last, or else the next test in line, so a build is
    # compiled at most once per slot while its tests last. Top-level tests go
    # first, the longest runs (+run_cycles) at their head.
    jobs = options.jobs or os.cpu_count() or 1
    waiting = sorted(tests, key=lambda t: (not t.filelist.startswith("dv/top"), -run_cycles(t)))
    lock = threading.Lock()
    results = []

    def next_test(compiled):
        with lock:
            if not waiting:
                return None
            mine = [i for i, t in enumerate(waiting) if build_key(t) == compiled]
            return waiting.pop((mine or [0])[0])

    def report(result):
        with lock:
            results.append(result)
            name = result.test.name
            if result.passed:
                print(f"PASS   {name} ({result.seconds:.1f} s, {result.cpu:.1f} s of CPU)", flush=True)
            else:
                label = "KNOWN " if name in known else "FAIL  "
                print(f"{label} {name}: {result.reason} {result.log}".rstrip(), flush=True)

    # A slot keeps the compile of its last build only, since a top-level one
    # takes some 200 MB. The simulator adds the code of every run to its cache
    # and gave the cache up for good after two to four top-level tests of one
    # build, so every later test compiled again. We therefore keep the cache as
    # the first passing test of a build left it and start each later test of
    # that build from a copy.
    def slot(number):
        cache_dir = Path(options.out) / ".cache" / f"slot{number}"
        kept_dir = Path(options.out) / ".cache" / f"slot{number}.kept"
        compiled = None
        while (test := next_test(compiled)) is not None:
            if build_key(test) != compiled:
                shutil.rmtree(kept_dir, ignore_errors=True)
                compiled = build_key(test)
            shutil.rmtree(cache_dir, ignore_errors=True)
            if kept_dir.is_dir():
                shutil.copytree(kept_dir, cache_dir)
            else:
                cache_dir.mkdir(parents=True)
            result = run_one(test, options, root, cache_dir)
            if result.passed and not kept_dir.is_dir():
                shutil.copytree(cache_dir, kept_dir)
            report(result)

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for future in [pool.submit(slot, number) for number in range(jobs)]:
            future.result()

    # Wall and CPU seconds of every test, the heaviest first
    by_cpu = sorted(results, key=lambda r: -r.cpu)
    with open(Path(options.out) / "times.txt", "w") as listing:
        for result in by_cpu:
            listing.write(f"{result.seconds:8.1f} {result.cpu:8.1f} {result.test.name}\n")
    total_cpu = sum(r.cpu for r in results)
    top_level_cpu = sum(r.cpu for r in results if r.test.filelist.startswith("dv/top"))
    print(f"CPU of the tests: {total_cpu:.0f} s, {top_level_cpu:.0f} s of it top-level; "
          f"the heaviest: " + ", ".join(f"{r.test.name} {r.cpu:.0f} s" for r in by_cpu[:8]))

    # Summary
    passed = [r for r in results if r.passed]
    known_failed = [r for r in results if not r.passed and r.test.name in known]
    failed = [r for r in results if not r.passed and r.test.name not in known]
    for result in passed:
        if result.test.name in known:
            print(f"note: {result.test.name} passes but is listed in {options.known}")
    for result in sorted(known_failed, key=lambda r: r.test.name):
        print(f"known failure: {result.test.name}: {known[result.test.name]}")
    for result in sorted(failed, key=lambda r: r.test.name):
        print(f"failed: {result.test.name}: {result.reason}")
    if known_failed:
        print(f"{len(known_failed)} known failures are not counted below")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
