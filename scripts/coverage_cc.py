#!/usr/bin/env python3
"""Compiler wrapper for the coverage builds, set as Verilator's OBJCACHE."""

import hashlib
import os
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

# GCC spends minutes at -O1 on the generated files that hold the top-level
# testbench's test sequences, one coroutine for each test group, while that code
# mostly waits on events. Generated files above this size are compiled at -O0.
LARGE_SOURCE_BYTES = 4_000_000

# Its time at -O1 grows with the number of coroutines as well: the 2.8 MB file
# of the time-of-day sequences holds 113 of them and took over 180 s of CPU
# alone. A file with this many coroutine definitions goes to -O0 too.
MANY_COROUTINES = 50


def wants_cheap_compile(source):
    if source.stat().st_size > LARGE_SOURCE_BYTES:
        return True
    with open(source, "rb") as text:
        return sum(1 for line in text if line.startswith(b"VlCoroutine ")) >= MANY_COROUTINES


def option_value(words, option):
    for index, word in enumerate(words[:-1]):
        if word == option:
            return words[index + 1]
    return None


def main():
    command = sys.argv[1:]
    sources = [word for word in command if word.endswith(".cpp")]
    if "-c" not in command or len(sources) != 1:
        return subprocess.call(command)
    source = Path(sources[0])

    # Generated model code: only the -O level of very large files changes
    if not source.is_absolute():
        if source.is_file() and wants_cheap_compile(source):
            command = ["-O0" if word in ("-O1", "-O2", "-O3", "-Os") else word for word in command]
            # The precompiled header was built at the other level, so GCC would refuse it.
            # The source includes the plain header itself.
            while "-include" in command:
                index = command.index("-include")
                del command[index:index + 2]
        return subprocess.call(command)

    # Verilator's own runtime is the same for every build with the same options,
    # so each object is compiled once and copied into the other builds.
    cache = os.environ.get("COVERAGE_CC_CACHE")
    target = option_value(command, "-o")
    if not cache or not target:
        return subprocess.call(command)
    state = source.stat()
    key_words = [word for word in command if word != target] + [str(state.st_mtime_ns),
                                                                 str(state.st_size)]
    key = hashlib.sha1("\0".join(key_words).encode()).hexdigest()[:16]
    cached = Path(cache) / f"{Path(target).stem}_{key}"
    depend = Path(target).with_suffix(".d")
    if (cached / "object").is_file():
        shutil.copyfile(cached / "object", target)
        if (cached / "depend").is_file():
            shutil.copyfile(cached / "depend", depend)
        return 0

    code = subprocess.call(command)
    if code == 0:
        Path(cache).mkdir(parents=True, exist_ok=True)
        staging = Path(tempfile.mkdtemp(dir=cache))
        shutil.copyfile(target, staging / "object")
        if depend.is_file():
            shutil.copyfile(depend, staging / "depend")
        try:
            staging.rename(cached)
        except OSError:
            shutil.rmtree(staging, ignore_errors=True)
    return code


if __name__ == "__main__":
    sys.exit(main())
