"""What each test of a coverage run adds: the points that only it hits, and whether a skip list loses any."""
import argparse
import re
import sys
from pathlib import Path

from check_coverage import CoverageError, collapse, excluded_by, read_bins, read_data, read_exclusions

SPEED = re.compile(r"^speed: (\d+) cycles in ([\d.]+) s")


def hit_points(folder, entries):
    """Counted rtl/ points and cover bins that any run of one test reached."""
    files = sorted(folder.glob("coverage_*.dat"))
    if not files:
        raise CoverageError(f"{folder}: no coverage data")
    records = [record for path in files for record in read_data(path)]
    points = {f"{kind} {name}:{line} {branch} {point} {lines}".strip()
              for (name, line, point, kind, branch, lines), (fields, count)
              in collapse(records).items()
              if count > 0 and not excluded_by(fields, entries)}
    bins = {f"bin {name}" for name, count in read_bins(records).items() if count > 0}
    return points | bins


def cycles_of(folder):
    """Simulated cycles and seconds from the testbench's speed lines, summed over its runs."""
    cycles, seconds = 0, 0.0
    log = folder / "log"
    if log.exists():
        for line in log.read_text(errors="replace").splitlines():
            match = SPEED.match(line)
            if match:
                cycles += int(match.group(1))
                seconds += float(match.group(2))
    return cycles, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--run", required=True, help="coverage run folder, one folder per test")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--skip", nargs="*", default=[], help="tests to leave out")
    args = parser.parse_args()

    entries = read_exclusions(args.exclusions)
    run = Path(args.run)
    tests = sorted({path.parent.name for path in run.glob("*/coverage_*.dat")})
    hits = {test: hit_points(run / test, entries) for test in tests}

    owners = {}
    for test, points in hits.items():
        for point in points:
            owners.setdefault(point, set()).add(test)

    print(f"{len(tests)} tests, {len(owners)} points hit (counted lines, branches and cover bins)")
    print(f"{'test':36s} {'cycles':>10s} {'seconds':>8s} {'points':>7s} {'own':>5s}")
    for test in tests:
        own = sum(1 for point in hits[test] if owners[point] == {test})
        cycles, seconds = cycles_of(run / test)
        print(f"{test:36s} {cycles:10d} {seconds:8.1f} {len(hits[test]):7d} {own:5d}")

    # Top-level tests, longest first: each that loses nothing joins the proposal
    proposal = []
    candidates = [test for test in tests if test.startswith("top_")]
    for test in sorted(candidates, key=lambda name: -cycles_of(run / name)[0]):
        kept = set(tests) - set(proposal) - {test}
        if all(tests_hitting & kept for tests_hitting in owners.values()):
            proposal.append(test)
    print("can all be left out together: " + " ".join(sorted(proposal)))

    missing = [test for test in args.skip if test not in hits]
    kept = set(tests) - set(args.skip)
    lost = sorted(point for point, tests_hitting in owners.items() if not tests_hitting & kept)
    for test in missing:
        print(f"FAIL skipped test {test} has no data in this run")
    for point in lost:
        print(f"LOST {point} (hit only by {' '.join(sorted(owners[point]))})")
    print(f"skip list: {len(args.skip)} tests, {len(lost)} points lost")
    return 1 if lost or missing else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError) as error:
        print(f"FAIL {error}")
        sys.exit(1)
