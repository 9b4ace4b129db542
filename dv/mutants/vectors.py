#!/usr/bin/env python3
"""Python of the planted-fault runs: a unit's vectors are made once and shared.

Usage: vectors.py CACHE SCRIPT ARGS... A script called with --out DIR (a
vector generator) runs once per argument list and run of the runner, and every
later call with the same arguments gets a copy of its folder and its output.
Any other call runs as it is. The generators read no RTL, so a planted fault
cannot change their vectors.
"""
import fcntl
import hashlib
import shutil
import subprocess
import sys
from pathlib import Path


def main():
    cache = Path(sys.argv[1])
    command = sys.argv[2:]
    if "--out" not in command[:-1] or not command[0].endswith(".py"):
        return subprocess.call([sys.executable, *command])

    at = command.index("--out")
    out = Path(command[at + 1])
    key = hashlib.sha256("\0".join(command[:at] + command[at + 2:]).encode()).hexdigest()[:16]
    entry = cache / key
    cache.mkdir(parents=True, exist_ok=True)

    # A second run with the same arguments waits for the first one's vectors
    with (cache / f"{key}.lock").open("w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not (entry / "done").exists():
            result = subprocess.run([sys.executable, *command], stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT)
            sys.stdout.buffer.write(result.stdout)
            if result.returncode != 0:
                return result.returncode
            shutil.rmtree(entry, ignore_errors=True)
            shutil.copytree(out, entry / "out")
            (entry / "output").write_bytes(result.stdout)
            (entry / "done").touch()
            return 0

    shutil.copytree(entry / "out", out, dirs_exist_ok=True)
    sys.stdout.buffer.write((entry / "output").read_bytes())
    return 0


if __name__ == "__main__":
    sys.exit(main())
