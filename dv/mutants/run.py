#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the design and run its unit test."""
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COPIED = ["rtl", "dv", "tools", "Makefile"]
LOG_KEEP = 200


def read_table(path):
    lines = path.read_text().splitlines()
    columns = lines[0].split("\t")
    return [dict(zip(columns, line.split("\t"))) for line in lines[1:] if line.strip()]


def read_names(path):
    """First word of every line that is not blank or a comment, with the rest of the line."""
    names = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, rest = line.partition(" ")
                names[name] = rest.strip()
    return names


def apply(copy, row):
    """Put the new text on the row's line; return a note or 'line gone'."""
    path = copy / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    note = ""
    if not (number <= len(lines) and lines[number - 1].strip() == row["old"]):
        # An edit above the line moves it, which is not a reason to drop the row
        matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        number = matches[0]
        note = f"moved to line {number}"
    text = lines[number - 1]
    lines[number - 1] = text[: len(text) - len(text.lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return note


def run_one(row, build, timeout):
    copy = build / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, copy / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, copy / name)
    note = apply(copy, row)
    if note == "line gone":
        shutil.rmtree(copy, ignore_errors=True)
        return "line gone", "", 0.0, 0.0

    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    log = build / f"{row['id']}.log"
    # A kill needs one error only, so the simulation ends at the first, and
    # the vectors of a test are made once for all its rows
    python = f"{sys.executable} {ROOT / 'dv/mutants/vectors.py'} {build / 'vectors'}"
    start = time.monotonic()
    with log.open("w") as out:
        process = subprocess.Popen(
            ["make", "--no-print-directory", "BUILD=build", "STOP_AT_FIRST_ERROR=1",
             f"PYTHON={python}", row["test"]],
            cwd=copy, stdout=out, stderr=subprocess.STDOUT, env=env, start_new_session=True,
        )
        # wait4 gives the CPU time of the test, all that make waited for
        code = None
        while time.monotonic() - start < timeout:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            time.sleep(0.2)
        else:
            os.killpg(process.pid, signal.SIGKILL)
            _, _, usage = os.wait4(process.pid, 0)
        process.returncode = code
    seconds = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime

    unit_log = copy / "build" / row["test"].removeprefix("test-") / "log"
    text = unit_log.read_text(errors="replace") if unit_log.exists() else ""
    if unit_log.exists():
        # A failing top-level test can log tens of MB, so only its ends are kept
        lines = text.splitlines(keepends=True)
        kept = lines if len(lines) <= LOG_KEEP * 2 else lines[:LOG_KEEP] + ["...\n"] + lines[-LOG_KEEP:]
        (build / f"{row['id']}.unit.log").write_text("".join(kept))
    shutil.rmtree(copy, ignore_errors=True)

    # A kill needs the testbench to have run and flagged an error
    if code is None:
        return "timeout", note, seconds, cpu
    if code == 0:
        return "survived", note, seconds, cpu
    if re.search(r"^(ERROR|FATAL):", text, re.M):
        return "killed", note, seconds, cpu
    return "build error", note, seconds, cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=ROOT / "dv/mutants/mutants.tsv", type=Path)
    parser.add_argument("--build", default=ROOT / "build/mutants", type=Path)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=float, default=300.0, help="wall-clock seconds per mutant")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--all", action="store_true", help="also run rows of units not in CI")
    args = parser.parse_args()

    rows = read_table(args.table)
    in_ci = set(read_names(ROOT / "dv/mutants/in_ci.txt"))
    waivers = read_names(ROOT / "dv/mutants/waivers.txt")
    if len(waivers) > 2:
        print("at most two waivers are allowed")
        return 1
    selected = [r for r in rows if (args.all or r["unit"] in in_ci) and (not args.ids or r["id"] in args.ids)]
    args.build = args.build.resolve()
    args.build.mkdir(parents=True, exist_ok=True)
    shutil.rmtree(args.build / "vectors", ignore_errors=True)

    # One row of every test first, so that no job waits for the vectors
    # that another job is making for the same test
    rank = {}
    for row in selected:
        rank[row["id"]] = sum(1 for other in selected[:selected.index(row)] if other["test"] == row["test"])
    selected.sort(key=lambda r: rank[r["id"]])

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip((r["id"] for r in selected),
                           pool.map(lambda r: run_one(r, args.build, args.timeout), selected)))

    print(f"{'id':>3}  {'unit':<12} {'kind':<8} {'result':<12} {'time':>6} {'cpu':>6}  file:line")
    failing = []
    with (args.build / "results.tsv").open("w") as out:
        out.write("id\tunit\tkind\tresult\tseconds\tcpu\tnote\n")
        for row in rows:
            if row["id"] not in results:
                result, note, seconds, cpu = "not in CI" if row["unit"] not in in_ci else "not run", "", 0.0, 0.0
            else:
                result, note, seconds, cpu = results[row["id"]]
            if result == "survived" and row["id"] in waivers:
                result = "waived"
            # A time-out is no kill, and no verdict either, so it fails the run
            if result in ("survived", "timeout") and row["unit"] in in_ci:
                failing.append(row["id"])
            out.write(f"{row['id']}\t{row['unit']}\t{row['kind']}\t{result}\t{seconds:.0f}\t{cpu:.1f}\t{note}\n")
            where = f"{row['file']}:{row['line']}" + (f" ({note})" if note else "")
            print(f"{row['id']:>3}  {row['unit']:<12} {row['kind']:<8} {result:<12} {seconds:6.0f} {cpu:6.1f}  {where}")

    verdicts = [v[0] for v in results.values()]
    waived = sum(1 for i in waivers if results.get(i, ("",))[0] == "survived")
    print(f"{verdicts.count('killed')} killed, {verdicts.count('survived')} survived "
          f"({waived} waived), {verdicts.count('build error')} build errors, "
          f"{verdicts.count('timeout')} timeouts, {verdicts.count('line gone')} lines gone, "
          f"{sum(v[3] for v in results.values()):.0f} CPU seconds")
    if failing:
        print("survivors or time-outs in CI: " + " ".join(failing))
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
