"""What each test of a coverage run adds, and the cheapest set of tests, by measured seconds,
that keeps every counted line and branch and every required cover bin of the run."""
import argparse
import fnmatch
import re
import sys
from pathlib import Path

from check_coverage import CoverageError, collapse, excluded_by, read_bins, read_data, read_exclusions, \
    read_required

SPEED = re.compile(r"^speed: (\d+) cycles in ([\d.]+) s")
SEARCH_LIMIT = 2_000_000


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


def read_seconds(run, tests, times):
    """Wall seconds of each test: from a times file (test, seconds, verdict a line) when given,
    else from the seconds file that the coverage run leaves in each test's folder."""
    seconds = {}
    if times:
        for number, line in enumerate(Path(times).read_text().splitlines(), 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) < 2:
                raise CoverageError(f"{times}:{number}: expected 'test seconds'")
            seconds[fields[0]] = float(fields[1])
    else:
        for test in tests:
            path = run / test / "seconds"
            if path.exists():
                seconds[test] = float(path.read_text().split()[0])
    missing = [test for test in tests if test not in seconds]
    if missing:
        raise CoverageError("no measured seconds for " + " ".join(missing))
    return seconds


def cheapest_cover(hits, cost):
    """Cheapest set of tests whose points together are every point of hits. Tests that alone
    hit a point are taken first. The rest is searched exactly, branch and bound on the point
    with the fewest tests, unless the search passes SEARCH_LIMIT nodes, when the best set found
    is returned and flagged as such."""
    owners = {}
    for test, points in hits.items():
        for point in points:
            owners.setdefault(point, set()).add(test)
    chosen = {test for tests in owners.values() if len(tests) == 1 for test in tests}
    covered = set().union(*(hits[test] for test in chosen)) if chosen else set()

    # Points with the same tests are one point, and a point whose tests include all of
    # another's is met whenever that one is
    groups = {frozenset(tests) for point, tests in owners.items() if point not in covered}
    needed = [group for group in groups if not any(other < group for other in groups)]
    candidates = sorted(set().union(*needed), key=lambda test: (cost[test], test)) if needed else []

    best = {"cost": float("inf"), "set": None}
    nodes = [0]

    def bound(open_groups):
        """Sum of the cheapest test of groups that share no test: a lower bound."""
        used, total = set(), 0.0
        for group in sorted(open_groups, key=len):
            if not group & used:
                used |= group
                total += min(cost[test] for test in group)
        return total

    def search(taken, spent, open_groups):
        nodes[0] += 1
        if nodes[0] > SEARCH_LIMIT:
            return
        if not open_groups:
            if spent < best["cost"]:
                best["cost"], best["set"] = spent, set(taken)
            return
        if spent + bound(open_groups) >= best["cost"]:
            return
        group = min(open_groups, key=len)
        for test in sorted(group, key=lambda name: (cost[name], name)):
            rest = [other for other in open_groups if test not in other]
            search(taken | {test}, spent + cost[test], rest)

    # A greedy set first, so that the search starts with a bound
    greedy, open_groups = set(), list(needed)
    while open_groups:
        test = max(candidates, key=lambda name: sum(name in group for group in open_groups)
                   / max(cost[name], 0.1))
        greedy.add(test)
        open_groups = [group for group in open_groups if test not in group]
    best["cost"], best["set"] = sum(cost[test] for test in greedy), greedy
    search(set(), 0.0, needed)
    return chosen, best["set"], nodes[0] <= SEARCH_LIMIT


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--run", required=True, help="coverage run folder, one folder per test")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--bins", required=True, help="required cover bins")
    parser.add_argument("--times", help="file of measured seconds (test, seconds, verdict)")
    parser.add_argument("--tests", nargs="*",
                        help="tests that the coverage run could take; those without data are kept")
    parser.add_argument("--set", nargs="*", help="the coverage run's tests, checked against the run")
    args = parser.parse_args()

    entries = read_exclusions(args.exclusions)
    patterns = [pattern for _, pattern in read_required(args.bins)]
    run = Path(args.run)
    measured = sorted({path.parent.name for path in run.glob("*/coverage_*.dat")})
    if not measured:
        raise CoverageError(f"{run}: no coverage data")
    hits = {test: hit_points(run / test, entries) for test in measured}
    seconds = read_seconds(run, measured, args.times)

    def informational(point):
        return point.startswith("bin ") and not any(
            fnmatch.fnmatchcase(point[4:], pattern) for pattern in patterns)

    owners = {}
    for test, points in hits.items():
        for point in points:
            owners.setdefault(point, set()).add(test)
    kept_points = {point for point in owners if not informational(point)}
    info_points = set(owners) - kept_points

    print(f"{len(measured)} tests measured, {sum(seconds.values()):.0f} s; {len(kept_points)} lines, "
          f"branches and required bins hit, and {len(info_points)} informational bins")
    print(f"{'test':36s} {'cycles':>10s} {'seconds':>8s} {'points':>7s} {'own':>5s}")
    for test in measured:
        own = sum(1 for point in hits[test] if owners[point] == {test})
        cycles, _ = cycles_of(run / test)
        print(f"{test:36s} {cycles:10d} {seconds[test]:8.1f} {len(hits[test]):7d} {own:5d}")

    # Tests the coverage run could take but this run did not measure stay in
    candidates = args.tests if args.tests is not None else measured
    unmeasured = [test for test in candidates if test not in hits]
    counted = {test: hits[test] & kept_points for test in measured if test in candidates}
    lost_to_candidates = sorted(kept_points - set().union(*counted.values()))
    for point in lost_to_candidates:
        print(f"FAIL {point} is hit only by tests outside the candidates")
    forced, optional, exact = cheapest_cover(counted, seconds)
    proposal = forced | optional
    total = sum(seconds[test] for test in proposal)
    print(f"tests that alone hit a point: {len(forced)}, {sum(seconds[t] for t in forced):.0f} s")
    print(f"proposed set: {len(proposal)} tests, {total:.0f} of {sum(seconds[t] for t in counted):.0f} s"
          + ("" if exact else f" (search stopped at {SEARCH_LIMIT} nodes: not shown to be cheapest)"))
    print("  " + " ".join(test for test in candidates if test in proposal))
    if unmeasured:
        print("not measured, kept: " + " ".join(unmeasured))
    lost_info = sorted(point for point in info_points
                       if not owners[point] & proposal)
    print(f"informational bins the proposed set loses: {len(lost_info)}")
    for point in lost_info:
        print(f"  {point[4:]} (hit by {' '.join(sorted(owners[point]))})")

    status = 1 if lost_to_candidates else 0
    if args.set is not None:
        current = set(args.set)
        left_unmeasured = [test for test in candidates if test not in hits and test not in current]
        lost = sorted(point for point in kept_points if not owners[point] & current)
        lost_info = [point for point in info_points if not owners[point] & current]
        spent = sum(seconds[test] for test in current if test in seconds)
        for test in left_unmeasured:
            print(f"FAIL {test} is left out of the coverage run but has no data in this run")
        for point in lost:
            print(f"LOST {point} (hit only by {' '.join(sorted(owners[point]))})")
        print(f"coverage run: {len(current)} tests, {spent:.0f} s of this run, {len(lost)} points lost, "
              f"{len(lost_info)} informational bins lost")
        if lost or left_unmeasured:
            status = 1
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError) as error:
        print(f"FAIL {error}")
        sys.exit(1)
