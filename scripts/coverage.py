#!/usr/bin/env python3
"""Builds and runs every test of the dv/**/tests.list files in Verilator with
line, branch and user coverage, merges the data and writes it as LCOV."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_tests import read_known, read_lists, verdict  # noqa: E402

VERILATOR = os.environ.get("VERILATOR", "verilator")
VERILATOR_COVERAGE = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")

# Warnings do not stop a coverage build: the lint step owns them. The model's
# run-once code is compiled at -O0, because the compile takes far longer than
# most tests run. Verilator's runtime goes through coverage_cc.py, which
# compiles it once at -O2 for every build.
COMPILER_WRAPPER = Path(__file__).resolve().parent / "coverage_cc.py"
BUILD_OPTIONS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
                 "--x-initial", "unique", "-Wno-fatal"]

# A top-level build spends most of its time on the few large files of the test
# groups' sequences, so it gets four compile jobs and the other files compile
# beside those.
UNIT_COMPILE_JOBS = 2
TOP_COMPILE_JOBS = 4

# With --build-jobs, Verilator concatenates its files into one group file per
# job. The wrapper then saw only the small group files, so four of the six
# test-sequence files above its size limit were compiled at -O1 inside them.
# A top-level build therefore keeps every file apart.
TOP_BUILD_OPTIONS = ["--output-groups", "0"]


def make_flags(model_opt):
    flags = f"OPT_FAST={model_opt} OPT_SLOW=-O0 OPT_GLOBAL=-O2 OBJCACHE={COMPILER_WRAPPER}"
    # At -O0 the whole model compiles as one file, which halved the CPU time of
    # a unit build: each of the separate files parsed the same headers again.
    # At -O1 one file took longer than the separate ones.
    if model_opt == CHEAP_MODEL_OPT:
        flags += " VM_PARALLEL_BUILDS=0"
    return ["-MAKEFLAGS", flags]


# A unit model compiles at -O0 in half the CPU time of -O1, but its runs take
# four to ten times as long. The compile is paid once per build and the run
# once per test, so only unit builds of a few test lines use -O0. Top-level
# tests run for minutes, and their model keeps -O1.
FAST_MODEL_OPT = "-O1"
CHEAP_MODEL_OPT = "-O0"
CHEAP_MODEL_TESTS = 4

# A test line with --random-init starts every register from random values.
# Verilator has no per-module form, so the whole model starts random.
RANDOM_INIT = ["+verilator+rand+reset+2"]

# Verilator comments that mark one arm of a decision
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def read_selection(path):
    """Top-level tests that run in Verilator, each with the plusargs that replace its own."""
    chosen = {}
    if not path.is_file():
        return chosen
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if not all(w.startswith("+") and "=" in w for w in words[1:]):
            raise SystemExit(f"{path}:{number}: cannot read '{line.strip()}'")
        chosen[words[0]] = words[1:]
    return chosen


def left_out(test, chosen):
    """Why a test does not run in Verilator, or an empty string when it does."""
    if not test.filelist.startswith("dv/top") or test.error or test.name in chosen:
        return ""
    return "top-level test that the selection does not name"


def shorten(run_args, replacements):
    """Run plusargs with those of the same name replaced."""
    names = {word.split("=", 1)[0] for word in replacements}
    return [w for w in run_args if w.split("=", 1)[0] not in names] + list(replacements)


def split_args(test):
    """Compile-time options (parameters, defines) and run-time plusargs of a test."""
    compile_args, run_args = [], []
    words = list(test.args)
    while words:
        word = words.pop(0)
        if word == "-G":
            compile_args.append("-G" + words.pop(0))
        elif word.startswith("+define+") or word.startswith("+incdir+"):
            compile_args.append(word)
        else:
            run_args.append(word)
    return compile_args, run_args


class Build:
    def __init__(self, filelist, top, compile_args, out):
        self.filelist = filelist
        self.top = top
        self.compile_args = compile_args
        key = " ".join([filelist, top] + compile_args)
        digest = hashlib.sha1(key.encode()).hexdigest()[:10]
        self.dir = out / "obj" / f"{top}_{digest}"
        self.exe = self.dir / f"V{top}"
        self.model_opt = FAST_MODEL_OPT
        self.lock = threading.Lock()
        self.done = False
        self.ok = False
        self.reason = ""
        self.seconds = 0.0
        self.cpu_seconds = 0.0
        self.peak_gb = 0.0
        self.nice = BACKGROUND_NICE

    def command(self, extra_files):
        top_level = self.filelist.startswith("dv/top")
        jobs = TOP_COMPILE_JOBS if top_level else UNIT_COMPILE_JOBS
        return ([VERILATOR] + BUILD_OPTIONS + (TOP_BUILD_OPTIONS if top_level else [])
                + ["--build-jobs", str(jobs)] + make_flags(self.model_opt)
                + ["--top-module", self.top, "-Mdir", str(self.dir)]
                + self.compile_args + ["-f", self.filelist] + extra_files)

    def run(self, root, extra_files, timeout):
        with self.lock:
            if self.done:
                return self.ok
            self.dir.mkdir(parents=True, exist_ok=True)
            log_path = self.dir / "build.log"
            command = self.command(extra_files)
            start = time.monotonic()
            with open(log_path, "w") as log:
                log.write("# " + shlex.join(command) + "\n")
                log.flush()
                code, self.cpu_seconds, self.peak_gb = run_process(command, root, log, timeout,
                                                                   priority_of(self.filelist, self.nice))
            self.seconds = time.monotonic() - start
            self.done = True
            if code is None:
                self.reason = f"build did not end after {timeout} s"
            elif code != 0 or not self.exe.is_file():
                errors = [line for line in log_path.read_text(errors="replace").splitlines()
                          if line.startswith("%Error")]
                first = errors[0] if errors else f"exit code {code}"
                self.reason = f"does not build: {first}"
            else:
                self.ok = True
            return self.ok


# Peak memory of one build in GB, Verilator and its compile jobs together,
# as measured with make coverage. GCC takes up to 4.3 GB on the one file of a
# top-level build that holds the test sequences, and its other compile jobs
# well below 1 GB each. A unit build peaks below 1 GB, except the eight-path
# builds of the merge at up to 2.2 GB. Builds are admitted against the
# machine's memory rather than by count, so a larger testbench slows the run
# instead of the kernel killing it.
TOP_BUILD_GB = 6
UNIT_BUILD_GB = 2.5
# Left for the runs, each below 0.1 GB, and for the rest of the machine
RUN_RESERVE_GB = 3


# The top-level build and then its runs are the longest chain of CI, one
# compile of ten minutes on a single core first, so every other build and run
# of coverage yields the CPU to them. CI starts its other steps at the same
# nice level.
BACKGROUND_NICE = 10


def priority_of(filelist, background):
    return 0 if filelist.startswith("dv/top") else background


def build_weight(filelist):
    return TOP_BUILD_GB if filelist.startswith("dv/top") else UNIT_BUILD_GB


def memory_gb():
    with open("/proc/meminfo") as info:
        for line in info:
            if line.startswith("MemTotal:"):
                return int(line.split()[1]) // (1024 * 1024)
    return 16


class MemoryBudget:
    def __init__(self, total):
        self.total = total
        self.free = total
        self.cond = threading.Condition()

    def take(self, amount):
        # A build larger than the whole budget runs alone
        amount = min(amount, self.total)
        with self.cond:
            while self.free < amount:
                self.cond.wait()
            self.free -= amount
        return amount

    def give(self, amount):
        with self.cond:
            self.free += amount
            self.cond.notify_all()


def run_process(command, root, log, timeout, nice=0):
    """Exit code (None after a time-out), CPU seconds of the process and its children,
    and the GB of the largest of them."""
    try:
        process = subprocess.Popen(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True,
                                   preexec_fn=(lambda: os.nice(nice)) if nice else None)
    except OSError as error:
        log.write(f"cannot start: {error}\n")
        return 127, 0.0, 0.0
    # wait4 rather than wait, for the CPU time of the whole process tree
    deadline = time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime, usage.ru_maxrss / 1e6
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            _, _, usage = os.wait4(process.pid, 0)
            process.returncode = -signal.SIGKILL
            return None, usage.ru_utime + usage.ru_stime, usage.ru_maxrss / 1e6
        time.sleep(0.2)


def files_of(filelist, root, seen=None):
    """Source files named by a file list and the lists it includes."""
    seen = set() if seen is None else seen
    files = []
    path = root / filelist
    if not path.is_file() or path in seen:
        return files
    seen.add(path)
    words = shlex.split(path.read_text(), comments=True)
    while words:
        word = words.pop(0)
        if word == "-f" and words:
            files += files_of(words.pop(0), root, seen)
        elif not word.startswith(("+", "-")):
            files.append(word)
    return files


def bind_files(filelist, root, bind_dir):
    """Cover-point binds of every unit whose module file is in the list."""
    if not bind_dir.is_dir():
        return []
    names = {Path(f).stem for f in files_of(filelist, root)}
    chosen = []
    for bind in sorted(bind_dir.glob("*_cov.sv")):
        if bind.stem[: -len("_cov")] in names:
            chosen.append(str(bind.relative_to(root)))
    return chosen


def run_test(test, build, options, root):
    out = Path(options.out) / "run" / test.name
    out.mkdir(parents=True, exist_ok=True)
    data = out / "coverage.dat"
    if data.exists():
        data.unlink()
    if test.error:
        return test, False, f"{test.origin}: {test.error}", 0.0, 0.0
    if not (root / test.filelist).is_file():
        return test, False, f"file list {test.filelist} is missing", 0.0, 0.0
    extra = bind_files(test.filelist, root, root / options.binds)
    if not build.run(root, extra, options.build_timeout):
        reason = build.reason + f" ({os.path.relpath(build.dir / 'build.log', root)})"
        return test, False, reason, 0.0, 0.0

    _, run_args = split_args(test)
    run_args = shorten(run_args, options.chosen.get(test.name, []))
    command = [str(build.exe), f"+test_name={test.name}", f"+verilator+seed+{test.seed}",
               f"+verilator+coverage+file+{data}"] + run_args
    if test.random_init:
        command += RANDOM_INIT
    log_path = out / "sim.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("# " + shlex.join(command) + "\n")
        log.flush()
        code, cpu, _ = run_process(command, root, log, options.timeout,
                                   priority_of(test.filelist, options.nice))
    seconds = time.monotonic() - start
    where = os.path.relpath(log_path, root)
    if code is None:
        return test, False, f"no end after {options.timeout} s {where}", seconds, cpu
    passed, reason = verdict(code, log_path.read_text(errors="replace"))
    if passed and not data.is_file():
        passed, reason = False, "wrote no coverage data"
    return test, passed, "" if passed else f"{reason} {where}", seconds, cpu


def parse_points(path):
    """Coverage points of a Verilator data file as dictionaries."""
    points = []
    for line in Path(path).read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = {}
        for part in match.group(1).split("\x01"):
            if "\x02" in part:
                key, value = part.split("\x02", 1)
                fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def span_lines(text):
    lines = []
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines += range(int(first), int(last) + 1)
        elif part:
            lines.append(int(part))
    return lines


def write_lcov(points, root, prefix, path):
    """Line (DA), branch-arm (BRDA) and user cover (FN-free comment) records per file."""
    lines = defaultdict(dict)
    arms = defaultdict(dict)
    sources = {}
    for point in points:
        name = os.path.relpath(root / point.get("f", ""), root)
        if not name.startswith(prefix):
            continue
        kind = point.get("t")
        if kind not in ("line", "branch"):
            continue

        # Verilator puts a block point on every property declaration and never
        # counts it, so we drop those points rather than list each assertion.
        if name not in sources:
            source = root / name
            sources[name] = source.read_text(errors="replace").splitlines() if source.is_file() else []
        number = int(point.get("l", 0))
        if 0 < number <= len(sources[name]) and \
                sources[name][number - 1].split()[:1] == ["property"]:
            continue
        for number in span_lines(point.get("S", "")):
            lines[name][number] = max(lines[name].get(number, 0), point["count"])
        # One arm per place in the source, summed over parameter sets
        if point.get("o") in BRANCH_ARMS:
            key = (int(point.get("l", 0)), int(point.get("n", 0)), point["o"])
            arms[name][key] = arms[name].get(key, 0) + point["count"]
    with open(path, "w") as out:
        out.write("TN:coverage\n")
        for name in sorted(set(lines) | set(arms)):
            out.write(f"SF:{name}\n")
            for number in sorted(lines[name]):
                out.write(f"DA:{number},{lines[name][number]}\n")
            for index, ((number, column, label), count) in enumerate(sorted(arms[name].items())):
                out.write(f"BRDA:{number},{column},{index}_{label},{count}\n")
            hit_lines = sum(1 for c in lines[name].values() if c)
            hit_arms = sum(1 for c in arms[name].values() if c)
            out.write(f"LF:{len(lines[name])}\nLH:{hit_lines}\n")
            out.write(f"BRF:{len(arms[name])}\nBRH:{hit_arms}\nend_of_record\n")


def write_user_points(points, root, path):
    """Counted cover properties and covergroup bins, one per line: count, file:line, name."""
    totals = defaultdict(int)
    for point in points:
        if point.get("t") != "user":
            continue
        name = os.path.relpath(root / point.get("f", ""), root)
        label = point.get("o", "")
        totals[(label, name, int(point.get("l", 0)))] += point["count"]
    with open(path, "w") as out:
        for (label, name, number), count in sorted(totals.items()):
            out.write(f"{count} {name}:{number} {label}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", default="*", help="globs of test names, space or comma separated")
    parser.add_argument("--jobs", type=int, default=0, help="parallel builds and runs (default: all cores)")
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per test run")
    parser.add_argument("--build-timeout", type=int, default=3600, help="wall-clock seconds per build")
    parser.add_argument("--memory", type=float, default=0,
                        help="GB that builds may take at once (default: the machine's less 3)")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--binds", default="dv/coverage/bind", help="folder of <unit>_cov.sv binds")
    parser.add_argument("--known", default="dv/known_failing.list")
    parser.add_argument("--nice", type=int, default=BACKGROUND_NICE,
                        help="nice level of the unit builds and runs (default: %(default)s)")
    parser.add_argument("--selection", default="dv/coverage/verilator.list",
                        help="top-level tests that run, with plusargs that shorten them")
    parser.add_argument("--prefix", default="rtl/", help="files that count, by path prefix")
    parser.add_argument("--root", default=".")
    options = parser.parse_args()

    root = Path(options.root).resolve()
    options.out = str((root / options.out).resolve())
    out = Path(options.out)
    os.environ["COVERAGE_CC_CACHE"] = str(out / "obj" / "runtime")
    globs = options.tests.replace(",", " ").split() or ["*"]
    known = read_known(root / options.known)
    options.chosen = read_selection(root / options.selection)
    matched = [t for t in read_lists(root) if any(fnmatch.fnmatchcase(t.name, g) for g in globs)]
    tests = [t for t in matched if not left_out(t, options.chosen)]
    skipped = [(t, left_out(t, options.chosen)) for t in matched if left_out(t, options.chosen)]
    unknown = sorted(set(options.chosen) - {t.name for t in read_lists(root)})
    if unknown:
        print(f"{options.selection} names tests that no list holds: {' '.join(unknown)}")
        return 1
    if not tests:
        print(f"no test matches '{options.tests}'")
        print("0 passed, 0 failed")
        return 1

    # Results of an earlier run must not stand in for this one
    out.mkdir(parents=True, exist_ok=True)
    for stale in ("merged.dat", "coverage.info", "cover_points.txt", "results.txt",
                  "sources.txt", "times.txt", "cover_points_by_test.txt", "left_out.txt"):
        (out / stale).unlink(missing_ok=True)

    # One build per file list, top, parameters and defines. The model's -O level
    # follows the number of test lines of the build in the whole suite, so a
    # subset builds it as the full run does.
    builds = {}
    lines_of = defaultdict(int)
    for test in read_lists(root):
        lines_of[(test.filelist, test.top, tuple(split_args(test)[0]))] += 1
    for test in tests:
        compile_args, _ = split_args(test)
        key = (test.filelist, test.top, tuple(compile_args))
        if key not in builds:
            builds[key] = Build(test.filelist, test.top, compile_args, out)
            builds[key].nice = options.nice
            if not test.filelist.startswith("dv/top") and lines_of[key] <= CHEAP_MODEL_TESTS:
                builds[key].model_opt = CHEAP_MODEL_OPT

    # Builds run in parallel, and the tests of a build start as soon as it is done.
    # Top-level builds go first because they are the longest.
    jobs = options.jobs or os.cpu_count() or 1
    start = time.monotonic()
    by_build = defaultdict(list)
    for test in tests:
        compile_args, _ = split_args(test)
        by_build[(test.filelist, test.top, tuple(compile_args))].append(test)
    # Among builds of one weight, the one with the most tests goes first
    order = sorted(by_build, key=lambda k: (not k[0].startswith("dv/top"), -build_weight(k[0]),
                                            -len(by_build[k]), k))
    results = []
    seconds_of = {}
    cpu_of = {}
    lock = threading.Lock()

    def report(future):
        test, passed, reason, seconds, cpu = future.result()
        with lock:
            results.append((test, passed, reason))
            seconds_of[test.name] = seconds
            cpu_of[test.name] = cpu
            if passed:
                print(f"PASS   {test.name} ({seconds:.1f} s, {cpu:.1f} s of CPU)", flush=True)
            else:
                label = "KNOWN " if test.name in known else "FAIL  "
                print(f"{label} {test.name}: {reason}".rstrip(), flush=True)

    budget = MemoryBudget(max(TOP_BUILD_GB, options.memory or memory_gb() - RUN_RESERVE_GB))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as run_pool:
        run_futures = []

        def build_and_queue(key):
            build = builds[key]
            first = by_build[key][0]
            if not first.error and (root / first.filelist).is_file():
                taken = budget.take(build_weight(first.filelist))
                try:
                    build.run(root, bind_files(first.filelist, root, root / options.binds),
                              options.build_timeout)
                finally:
                    budget.give(taken)
                # Printed at once, so that a run stopped early still shows its builds
                print(f"BUILT  {build.dir.name} {build.model_opt} ({build.seconds:.0f} s, "
                      f"{build.cpu_seconds:.0f} s of CPU, {build.peak_gb:.1f} GB)", flush=True)
            for test in by_build[key]:
                future = run_pool.submit(run_test, test, build, options, root)
                future.add_done_callback(report)
                with lock:
                    run_futures.append(future)

        with concurrent.futures.ThreadPoolExecutor(max_workers=max(2, jobs // 2)) as build_pool:
            list(build_pool.map(build_and_queue, order))
        concurrent.futures.wait(list(run_futures))

    # Merge the data of every test that passed
    data = [str(out / "run" / t.name / "coverage.dat") for t, passed, _ in results if passed]
    merged = out / "merged.dat"
    status = 0
    if data:
        command = [VERILATOR_COVERAGE, "--write", str(merged)] + data
        with open(out / "merge.log", "w") as log:
            log.write("# " + shlex.join(command) + "\n")
            log.flush()
            if run_process(command, root, log, 600)[0] != 0 or not merged.is_file():
                print(f"the coverage merge failed, see {out / 'merge.log'}")
                status = 1
    if merged.is_file() and status == 0:
        points = parse_points(merged)
        write_lcov(points, root, options.prefix, out / "coverage.info")
        write_user_points(points, root, out / "cover_points.txt")
        print(f"coverage of {len(data)} tests in {out / 'coverage.info'}")

    # Sources that a passing test compiled: the report tells a file that holds
    # no statement from a file that no test reached
    compiled = set()
    for test, passed, _ in results:
        if passed:
            compiled.update(files_of(test.filelist, root))
    with open(out / "sources.txt", "w") as listing:
        listing.write("".join(f"{name}\n" for name in sorted(compiled)))

    with open(out / "left_out.txt", "w") as listing:
        listing.write("".join(f"{t.name} {reason}\n" for t, reason in skipped))

    with open(out / "results.txt", "w") as listing:
        for test, passed, reason in sorted(results, key=lambda r: r[0].name):
            listing.write(f"{test.name} {'passed' if passed else 'failed'} {reason}".rstrip() + "\n")

    # Build and run times (wall and CPU seconds), and the tests that reached each cover point
    with open(out / "times.txt", "w") as listing:
        for key, build in sorted(builds.items(), key=lambda item: -item[1].seconds):
            names = " ".join(t.name for t in by_build[key])
            settings = " ".join(build.compile_args) or "-"
            listing.write(f"build {build.seconds:8.1f} {build.cpu_seconds:8.1f} {build.peak_gb:4.1f} GB "
                          f"{build.dir.name} "
                          f"{build.model_opt} {settings} : {names}\n")
        for test, _, _ in sorted(results, key=lambda r: -seconds_of.get(r[0].name, 0.0)):
            listing.write(f"run   {seconds_of.get(test.name, 0.0):8.1f} "
                          f"{cpu_of.get(test.name, 0.0):8.1f} {test.name}\n")
    reached_by = defaultdict(list)
    for test, passed, _ in sorted(results, key=lambda r: r[0].name):
        if not passed:
            continue
        labels = {p.get("o", "") for p in parse_points(out / "run" / test.name / "coverage.dat")
                  if p.get("t") == "user" and p["count"] > 0}
        for label in labels:
            reached_by[label].append(test.name)
    with open(out / "cover_points_by_test.txt", "w") as listing:
        for label in sorted(reached_by):
            listing.write(f"{label}: {' '.join(reached_by[label])}\n")

    build_seconds = sum(b.seconds for b in builds.values())
    build_cpu = sum(b.cpu_seconds for b in builds.values())
    print(f"{len(builds)} builds ({build_seconds:.0f} s of build time, {build_cpu:.0f} s of CPU), "
          f"runs {sum(cpu_of.values()):.0f} s of CPU, wall time {time.monotonic() - start:.0f} s")
    known_failed = [t for t, passed, _ in results if not passed and t.name in known]
    failed = [(t, r) for t, passed, r in results if not passed and t.name not in known]
    for test in sorted(known_failed, key=lambda t: t.name):
        print(f"known failure: {test.name}: {known[test.name]}")
    for test, reason in sorted(failed, key=lambda x: x[0].name):
        print(f"failed: {test.name}: {reason}")
    if known_failed:
        print(f"{len(known_failed)} known failures are not counted below")
    passed = sum(1 for _, p, _ in results if p)
    shortened = sorted(t.name for t in tests if options.chosen.get(t.name))
    print(f"{len(skipped)} top-level tests run in the simulator only ({out / 'left_out.txt'}), "
          f"{len(shortened)} shortened: {' '.join(shortened) or 'none'}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed or status else 0


if __name__ == "__main__":
    sys.exit(main())
